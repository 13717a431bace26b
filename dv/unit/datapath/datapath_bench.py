"""Shared packing, clocking and checking helpers for the data path unit tests.

Field layouts follow the packed structs of bfy_pkg, most significant field
first, and phase 0 in the low bits of every phase array.
"""

import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

NUM_PHASE = 4
NUM_REQ = 8
NUM_CLASS = 4
LINE_BYTES = 64
CHUNK_BITS = 128
CHUNK_BYTES = 16
LAT_W = 16

CMD_NOP = 0
CMD_ACT = 1
CMD_RD = 2
CMD_WR = 3

ISSUE_W = 1 + 4 + 3 + 4 + 16 + 7 + 3 + 14
WLINE_W = 512 + 64
RLINE_W = 1 + 3 + 3 + 1 + 512

CLOCK_NS = 10


def pack_issue(valid=0, cmd=CMD_NOP, req=0, bank=0, row=0, col=0, buf_idx=0, mr_value=0):
    """One bfy_issue_t: valid, cmd, req, bank, row, col, buf_idx, mr_value."""
    word = valid
    for value, width in ((cmd, 4), (req, 3), (bank, 4), (row, 16), (col, 7), (buf_idx, 3), (mr_value, 14)):
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def pack_phases(words, width):
    value = 0
    for phase, word in enumerate(words):
        value |= word << (phase * width)
    return value


def unpack_phases(value, width, count=NUM_PHASE):
    mask = (1 << width) - 1
    return [(value >> (i * width)) & mask for i in range(count)]


def pack_dfi_timing(wrlat, wrdata, rddata_en, rdlat):
    """bfy_dfi_timing_t: tphy_wrlat 6, tphy_wrdata 4, trddata_en 6, tphy_rdlat 6."""
    return (wrlat << 16) | (wrdata << 12) | (rddata_en << 6) | rdlat


def pack_wline(data, mask):
    """bfy_wline_t: data 512, mask 64."""
    return (data << 64) | mask


def unpack_rline(value):
    return {
        "valid": (value >> 519) & 1,
        "req": (value >> 516) & 7,
        "buf_idx": (value >> 513) & 7,
        "err": (value >> 512) & 1,
        "data": value & ((1 << 512) - 1),
    }


def line_chunk(line, index, bits=CHUNK_BITS):
    """Chunk i of a line is its bytes 16i to 16i + 15, lowest byte in the low bits."""
    return (line >> (index * bits)) & ((1 << bits) - 1)


def get(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def issue_bus(commands):
    """Build sched_issue from {phase: dict of bfy_issue_t fields}."""
    words = [0] * NUM_PHASE
    for phase, fields in commands.items():
        words[phase] = pack_issue(valid=1, **fields)
    return pack_phases(words, ISSUE_W)


async def start_and_reset(dut, drive_idle, clock_running=False):
    """Start the clock, hold reset for five cycles and release it mid-cycle."""
    if clock_running:
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
    dut.rst_n.value = 0
    drive_idle()
    if not clock_running:
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
    await ClockCycles(dut.clk, 5)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1


async def cycle_watchdog(dut, limit, name):
    """Fail the test when it runs past its cycle budget."""
    await ClockCycles(dut.clk, limit)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def run_cycles(dut, count, drive, sample):
    """Drive inputs just after each rising edge and sample at the falling edge.

    Cycle 0 is the cycle in which reset was released, and the call must
    start in it.
    """
    for cycle in range(count):
        if cycle > 0:
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
        drive(cycle)
        await FallingEdge(dut.clk)
        sample(cycle)


def spaced_clocks(rng, count, first, gaps=(4, 4, 4, 5, 6, 7, 9, 13, 20)):
    """Command clocks at least four apart, mostly back to back."""
    clocks = []
    clock = first
    for _ in range(count):
        clocks.append(clock)
        clock += rng.choice(gaps)
    return clocks


class Checker:
    """Collects mismatches so a test reports all of them, then fails."""

    def __init__(self, log, name):
        self.log = log
        self.name = name
        self.errors = []
        self.checks = 0

    def equal(self, got, expected, what):
        self.checks += 1
        if got != expected:
            self.errors.append(f"{what}: got {got!r}, expected {expected!r}")
            if len(self.errors) <= 10:
                self.log.error("%s: %s: got %r, expected %r", self.name, what, got, expected)

    def finish(self):
        self.log.info("%s: %d checks, %d mismatches", self.name, self.checks, len(self.errors))
        assert self.checks > 0, f"{self.name}: nothing was checked"
        assert not self.errors, f"{self.name}: {len(self.errors)} mismatches, first: {self.errors[0]}"


def new_rng(seed):
    return random.Random(seed)

