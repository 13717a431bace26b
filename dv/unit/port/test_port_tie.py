"""Stream entry of bfy_axi_port when its window reopens on a tie."""

import random

import cocotb
from cocotb.triggers import ClockCycles

import port_model as model
from port_env import PortEnv, RawMaster, watchdog

READ_ADDR = 0x0000
WRITE_ADDR = 0x1000
READ_LINES = 4


class HeldPortEnv(PortEnv):
    """Scheduler side that holds acc_ready low until a chosen cycle.

    The write line's first W beat, in cycle k, fixes the cycle in which the
    window reopens: k + 4 + offset, so that offset 0 reopens it in the cycle
    in which the write line becomes ready (last beat in k + 3).
    """

    def __init__(self, dut, offset, **kwargs):
        super().__init__(dut, **kwargs)
        self.offset = offset
        self.first_w = None
        self.open_at = None

    def observe(self, s):
        super().observe(s)
        if self.first_w is None and s["wvalid"] and s["wready"]:
            self.first_w = self.cycle
            self.open_at = self.cycle + 4 + self.offset
            self.dut._log.info("first W beat in cycle %d, window reopens in cycle %d", self.cycle, self.open_at)

    def respond(self, s):
        super().respond(s)
        opened = self.open_at is not None and self.cycle + 1 >= self.open_at
        self.dut.sched_port_acc_ready.value = int(opened)


def expected_order(offset):
    """Kinds of the accesses handed over from the reopening cycle on, one per cycle."""
    # Two reads wait in the stream and mapper stages, and a third read line is ready long before.
    if offset >= 0:
        return ["R", "R", "W", "R", "R"]
    return ["R", "R", "R", "W", "R"]


async def run_tie(dut, offset, seed):
    cocotb.start_soon(watchdog(dut, 20000, f"window reopening, offset {offset}"))
    env = HeldPortEnv(dut, offset, mask=0x0003, timing=True, seed=seed)
    raw = RawMaster(env)
    rng = random.Random(seed)
    await env.start()

    # fill the stream and mapper stages with reads while the window is shut
    ar_cycle = await raw.ar(READ_ADDR, 4 * READ_LINES, 4, model.INCR)
    await ClockCycles(dut.clk, READ_LINES + 4)
    aw_cycle = await raw.aw(WRITE_ADDR, 4, 4, model.INCR)
    beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
    w_cycles = await raw.w(beats)
    dut._log.info("offset %d: AR in cycle %d, AW in cycle %d, W beats in cycles %s", offset, ar_cycle, aw_cycle,
                  w_cycles)
    await ClockCycles(dut.clk, 400)

    # check that the case was built as intended
    problems = []
    opened = env.open_at
    write_ready = w_cycles[-1] + 1
    if w_cycles != list(range(w_cycles[0], w_cycles[0] + 4)) or env.first_w != w_cycles[0]:
        problems.append(f"W beats in cycles {w_cycles}, not back to back from the first one")
    if write_ready - opened != -offset:
        problems.append(f"write line ready in cycle {write_ready}, window reopened in cycle {opened}")
    early = [item for item in env.observed if item[1] < opened]
    if early:
        problems.append(f"accesses handed over while the window was shut: {early}")

    # Both kinds ready when the window reopens: the write enters first.
    order = expected_order(offset)
    seen = env.observed[:len(order)]
    wanted = [(kind, opened + index) for index, kind in enumerate(order)]
    dut._log.info("offset %d: handed over %s, expected %s", offset, seen, wanted)
    if seen != wanted:
        problems.append(f"handed over {seen}, stream rules give {wanted}")

    env.check_drained()
    dut._log.info("%s", env.summary())
    problems += env.errors
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_window_reopens_on_tie(dut):
    """The window reopens in the cycle in which the write line becomes
    ready, with a read line waiting: the write enters first."""
    await run_tie(dut, 0, 31)


@cocotb.test()
async def test_window_reopens_after_write_ready(dut):
    """The write line has been ready for a cycle when the window reopens:
    the write enters first."""
    await run_tie(dut, 1, 32)


@cocotb.test()
async def test_window_reopens_before_write_ready(dut):
    """The window reopens one cycle before the write line is ready: the
    waiting read enters, and the write follows in the next cycle."""
    await run_tie(dut, -1, 33)
