"""Write data path tests against a model of the Data transfer section."""

import cocotb

from datapath_bench import (
    CHUNK_BITS,
    CMD_WR,
    NUM_PHASE,
    NUM_REQ,
    WSTAGE_W,
    Checker,
    cycle_watchdog,
    get,
    issue_bus,
    line_chunk,
    new_rng,
    pack_dfi_timing,
    pack_phases,
    pack_wstage,
    run_cycles,
    spaced_clocks,
    start_and_reset,
    unpack_phases,
)

MASK_BITS = 16


class WritePortModel:
    """Every requestor keeps a staged line and moves to a fresh one after a take."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = [self.new_line() for _ in range(NUM_REQ)]

    def new_line(self):
        return (self.rng.getrandbits(512), self.rng.getrandbits(64))

    def bus(self):
        return pack_phases([pack_wstage(1, data, mask) for data, mask in self.lines], WSTAGE_W)

    def advance(self, req):
        self.lines[req] = self.new_line()


class WriteModel:
    """Expected pins from the Data transfer section, per DFI clock."""

    def __init__(self, wrlat, wrdata):
        self.wrlat = wrlat
        self.wrdata = wrdata
        self.en = {}
        self.data = {}
        self.mask = {}
        self.done = {}
        self.busy = []

    def write(self, clock, req, line, mask):
        for i in range(NUM_PHASE):
            self.en[clock + self.wrlat + i] = 1
            data_clock = clock + self.wrlat + self.wrdata + i
            self.data[data_clock] = line_chunk(line, i, CHUNK_BITS)
            self.mask[data_clock] = line_chunk(mask, i, MASK_BITS)
        last = clock + self.wrlat + self.wrdata + NUM_PHASE - 1
        done_cycle = last // NUM_PHASE
        self.done[done_cycle] = self.done.get(done_cycle, 0) | (1 << req)
        self.busy.append((clock // NUM_PHASE, done_cycle))

    def is_busy(self, cycle):
        return any(first <= cycle <= last for first, last in self.busy)


async def write_case(dut, name, wrlat, wrdata, seed, count, gaps, clock_running=False):
    rng = new_rng(seed)
    clocks = spaced_clocks(rng, count, first=NUM_PHASE + rng.randrange(NUM_PHASE), gaps=gaps)
    issues = {clock // NUM_PHASE: (clock % NUM_PHASE, rng.randrange(NUM_REQ), clock) for clock in clocks}
    total = clocks[-1] // NUM_PHASE + (wrlat + wrdata) // NUM_PHASE + 12
    dut._log.info("%s: tphy_wrlat %d, tphy_wrdata %d, %d WRs over %d cycles", name, wrlat, wrdata, count, total)

    ports = WritePortModel(rng)
    model = WriteModel(wrlat, wrdata)
    check = Checker(dut._log, name)
    timing = pack_dfi_timing(wrlat, wrdata, 19, 8)
    expect_take = {}

    def drive_idle():
        dut.cfg_dfi_timing.value = timing
        dut.sched_issue.value = 0
        dut.port_wdp_wstage.value = ports.bus()

    await start_and_reset(dut, drive_idle, clock_running)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, total + 50, name))

    def drive(cycle):
        dut.port_wdp_wstage.value = ports.bus()
        if cycle in issues:
            phase, req, clock = issues[cycle]
            data, mask = ports.lines[req]
            dut.sched_issue.value = issue_bus({phase: {"cmd": CMD_WR, "req": req, "buf_idx": rng.randrange(8)}})
            model.write(clock, req, data, mask)
            expect_take[cycle] = 1 << req
        else:
            dut.sched_issue.value = 0

    def sample(cycle):
        take = get(dut.wdp_port_wstage_take)
        check.equal(take, expect_take.get(cycle, 0), f"cycle {cycle} wstage_take")
        for req in range(NUM_REQ):
            if take >> req & 1:
                ports.advance(req)
        en = unpack_phases(get(dut.dfi_wrdata_en), 1)
        data = unpack_phases(get(dut.dfi_wrdata), CHUNK_BITS)
        mask = unpack_phases(get(dut.dfi_wrdata_mask), MASK_BITS)
        for phase in range(NUM_PHASE):
            clock = cycle * NUM_PHASE + phase
            check.equal(en[phase], model.en.get(clock, 0), f"clock {clock} wrdata_en")
            if clock in model.data:
                check.equal(data[phase], model.data[clock], f"clock {clock} wrdata")
                check.equal(mask[phase], model.mask[clock], f"clock {clock} wrdata_mask")
        check.equal(get(dut.wdp_port_wr_done), model.done.get(cycle, 0), f"cycle {cycle} wr_done")
        check.equal(get(dut.wdp_regs_idle), 0 if model.is_busy(cycle) else 1, f"cycle {cycle} idle")

    await run_cycles(dut, total, drive, sample)
    watchdog.cancel()
    check.equal(get(dut.wdp_regs_idle), 1, "idle at end")
    check.finish()


@cocotb.test()
async def write_wrlat8_wrdata0(dut):
    """Smallest write latency with data on the enable clocks."""
    await write_case(dut, "wrlat8_wrdata0", 8, 0, seed=101, count=60, gaps=(4, 4, 5, 6, 7, 9, 13))


@cocotb.test()
async def write_wrlat8_wrdata2(dut):
    """Smallest write latency with data two clocks after the enable."""
    await write_case(dut, "wrlat8_wrdata2", 8, 2, seed=102, count=60, gaps=(4, 4, 5, 6, 7, 9, 13))


@cocotb.test()
async def write_reset_values(dut):
    """Reset DFI timing (tphy_wrlat 14, tphy_wrdata 2)."""
    await write_case(dut, "wrlat14_wrdata2", 14, 2, seed=103, count=80, gaps=(4, 4, 4, 5, 7, 11, 21))


@cocotb.test()
async def write_odd_latencies(dut):
    """Odd latencies put every burst across two cycles."""
    await write_case(dut, "wrlat9_wrdata0", 9, 0, seed=104, count=40, gaps=(4, 5, 6, 7))
    await write_case(dut, "wrlat23_wrdata2", 23, 2, seed=105, count=40, gaps=(4, 5, 6, 7), clock_running=True)


@cocotb.test()
async def write_field_maxima_stream(dut):
    """Back-to-back WRs at the field maxima fill the queue of in-flight lines."""
    await write_case(dut, "wrlat63_wrdata15", 63, 15, seed=106, count=120, gaps=(4,))


@cocotb.test()
async def write_reset_under_traffic(dut):
    """Reset with bursts in flight leaves no burst behind, then a WR right after release works."""
    name = "reset_under_traffic"
    rng = new_rng(107)
    ports = WritePortModel(rng)
    check = Checker(dut._log, name)

    def drive_idle():
        dut.cfg_dfi_timing.value = pack_dfi_timing(20, 3, 19, 8)
        dut.sched_issue.value = 0
        dut.port_wdp_wstage.value = ports.bus()

    await start_and_reset(dut, drive_idle)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, 200, name))
    dut._log.info("%s: streaming WRs, then reset in mid-burst", name)

    def drive(cycle):
        dut.port_wdp_wstage.value = ports.bus()
        if cycle < 24:
            dut.sched_issue.value = issue_bus({1: {"cmd": CMD_WR, "req": cycle % NUM_REQ}})
        else:
            dut.sched_issue.value = 0
        if cycle == 24:
            dut.rst_n.value = 0
        if cycle == 27:
            dut.rst_n.value = 1

    def sample(cycle):
        if cycle < 24:
            return
        check.equal(get(dut.dfi_wrdata_en), 0, f"cycle {cycle} wrdata_en after reset")
        check.equal(get(dut.wdp_port_wr_done), 0, f"cycle {cycle} wr_done after reset")
        check.equal(get(dut.wdp_regs_idle), 1, f"cycle {cycle} idle after reset")

    await run_cycles(dut, 60, drive, sample)
    watchdog.cancel()
    check.finish()
    await write_case(dut, "after_reset", 8, 2, seed=108, count=20, gaps=(4, 5), clock_running=True)
