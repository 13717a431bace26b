"""Write data path tests against a model of the Write data section."""

import cocotb

from datapath_bench import (
    CHUNK_BITS,
    CMD_WR,
    NUM_PHASE,
    NUM_REQ,
    WLINE_W,
    Checker,
    cycle_watchdog,
    get,
    issue_bus,
    line_chunk,
    new_rng,
    pack_dfi_timing,
    pack_phases,
    pack_wline,
    run_cycles,
    spaced_clocks,
    start_and_reset,
    unpack_phases,
)

MASK_BITS = 16
BUF_LINES = 8
READ_LEAD = 2


class WriteBuffers:
    """Eight lines per port behind a registered read port. A line gets new
    content when a WR takes it and random content again once it is freed,
    so a read outside the line's life returns the wrong data."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = [[self.new_line() for _ in range(BUF_LINES)] for _ in range(NUM_REQ)]
        self.read_q = [self.new_line() for _ in range(NUM_REQ)]
        self.pending = []

    def new_line(self):
        return (self.rng.getrandbits(512), self.rng.getrandbits(64))

    def fill(self, req, idx):
        self.lines[req][idx] = self.new_line()
        return self.lines[req][idx]

    def free(self, req, idx):
        self.lines[req][idx] = self.new_line()

    def request(self, reads, idx):
        self.pending = [(req, idx) for req in range(NUM_REQ) if reads >> req & 1]

    def clock(self):
        for req, idx in self.pending:
            self.read_q[req] = self.lines[req][idx]
        self.pending = []

    def bus(self):
        return pack_phases([pack_wline(data, mask) for data, mask in self.read_q], WLINE_W)


class WriteModel:
    """Expected pins, reads and completions per DFI clock and cycle."""

    def __init__(self, wrlat, wrdata):
        self.wrlat = wrlat
        self.wrdata = wrdata
        self.en = {}
        self.data = {}
        self.mask = {}
        self.done = {}
        self.reads = {}
        self.frees = {}
        self.busy = []
        self.tags = []

    def write(self, clock, req, idx, line, mask):
        first = clock + self.wrlat + self.wrdata
        for i in range(NUM_PHASE):
            self.en[clock + self.wrlat + i] = 1
            self.data[first + i] = line_chunk(line, i, CHUNK_BITS)
            self.mask[first + i] = line_chunk(mask, i, MASK_BITS)
        read_cycle = first // NUM_PHASE - READ_LEAD
        assert read_cycle not in self.reads, "two reads in one cycle"
        self.reads[read_cycle] = (req, idx)
        done_cycle = (first + NUM_PHASE - 1) // NUM_PHASE
        self.done[done_cycle] = self.done.get(done_cycle, 0) | (1 << req)
        self.frees.setdefault(done_cycle, []).append((req, idx))
        self.busy.append((clock // NUM_PHASE, done_cycle))
        self.tags.append((clock // NUM_PHASE, read_cycle))
        return done_cycle

    def is_busy(self, cycle):
        return any(first <= cycle <= last for first, last in self.busy)

    def waiting(self, cycle):
        """Tags queued in a cycle: WRs of earlier cycles whose read is still due."""
        return sum(1 for issued, read in self.tags if issued < cycle <= read)


def plan_issues(rng, clocks, ports=None, wrlat=8, wrdata=0):
    """Requestor and buffer line of each WR clock, lines taken in order per
    port and never more than eight of one port in flight."""
    ports = list(range(NUM_REQ)) if ports is None else ports
    next_idx = {req: 0 for req in ports}
    flight = {req: [] for req in ports}
    issues = {}
    for clock in clocks:
        cycle = clock // NUM_PHASE
        done = (clock + wrlat + wrdata + NUM_PHASE - 1) // NUM_PHASE
        for req in ports:
            flight[req] = [last for last in flight[req] if last >= cycle]
        free = [req for req in ports if len(flight[req]) < BUF_LINES]
        if not free:
            continue
        req = rng.choice(free)
        issues[cycle] = (clock % NUM_PHASE, req, clock, next_idx[req])
        next_idx[req] = (next_idx[req] + 1) % BUF_LINES
        flight[req].append(done)
    return issues


async def write_case(dut, name, wrlat, wrdata, seed, count=0, gaps=(4,), clock_running=False,
                     first_phase=None, ports=None, clocks=None):
    rng = new_rng(seed)
    if clocks is None:
        phase = rng.randrange(NUM_PHASE) if first_phase is None else first_phase
        clocks = spaced_clocks(rng, count, first=NUM_PHASE + phase, gaps=gaps)
    issues = plan_issues(rng, clocks, ports, wrlat, wrdata)
    total = clocks[-1] // NUM_PHASE + (wrlat + wrdata) // NUM_PHASE + 12
    dut._log.info("%s: tphy_wrlat %d, tphy_wrdata %d, %d WRs over %d cycles", name, wrlat, wrdata,
                  len(issues), total)

    buffers = WriteBuffers(rng)
    model = WriteModel(wrlat, wrdata)
    check = Checker(dut._log, name)
    timing = pack_dfi_timing(wrlat, wrdata, 19, 8)
    waiting = []

    def drive_idle():
        dut.cfg_dfi_timing.value = timing
        dut.sched_issue.value = 0
        dut.port_wdp_line.value = buffers.bus()

    await start_and_reset(dut, drive_idle, clock_running)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, total + 50, name))

    def drive(cycle):
        if cycle > 0:
            buffers.clock()
            for req, idx in model.frees.pop(cycle - 1, []):
                buffers.free(req, idx)
        dut.port_wdp_line.value = buffers.bus()
        if cycle in issues:
            phase, req, clock, idx = issues[cycle]
            data, mask = buffers.fill(req, idx)
            bank = 4 * (cycle % 2)
            dut.sched_issue.value = issue_bus({phase: {"cmd": CMD_WR, "req": req, "bank": bank, "buf_idx": idx}})
            model.write(clock, req, idx, data, mask)
        else:
            dut.sched_issue.value = 0

    def sample(cycle):
        reads = get(dut.wdp_port_line_read)
        idx = get(dut.wdp_port_line_idx)
        expected = model.reads.get(cycle)
        check.equal(reads, 0 if expected is None else 1 << expected[0], f"cycle {cycle} line_read")
        if expected is not None:
            check.equal(idx, expected[1], f"cycle {cycle} line_idx")
        buffers.request(reads, idx)
        waiting.append(model.waiting(cycle))
        check.equal(get(dut.u_queue.count), waiting[-1], f"cycle {cycle} tags queued")

        en = unpack_phases(get(dut.dfi_wrdata_en), 1)
        data = unpack_phases(get(dut.dfi_wrdata), CHUNK_BITS)
        mask = unpack_phases(get(dut.dfi_wrdata_mask), MASK_BITS)
        for phase in range(NUM_PHASE):
            clock = cycle * NUM_PHASE + phase
            check.equal(en[phase], model.en.get(clock, 0), f"clock {clock} wrdata_en")
            check.equal(data[phase], model.data.get(clock, 0), f"clock {clock} wrdata")
            check.equal(mask[phase], model.mask.get(clock, 0), f"clock {clock} wrdata_mask")
        check.equal(get(dut.wdp_port_wr_done), model.done.get(cycle, 0), f"cycle {cycle} wr_done")
        check.equal(get(dut.wdp_regs_idle), 0 if model.is_busy(cycle) else 1, f"cycle {cycle} idle")

    await run_cycles(dut, total, drive, sample)
    watchdog.cancel()
    check.equal(get(dut.wdp_regs_idle), 1, "idle at end")
    dut._log.info("%s: at most %d tags queued", name, max(waiting))
    check.finish()
    return max(waiting)


@cocotb.test()
async def write_wrlat8_wrdata0(dut):
    """Smallest write latency with data on the enable clocks, read in the WR's own cycle."""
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
    """One WR per cycle at tphy_wrlat 63 and tphy_wrdata 15 from phase 3, the
    longest wait for a line read, fills the tag queue to its 18 entries."""
    deepest = await write_case(dut, "wrlat63_wrdata15", 63, 15, seed=106, count=120, first_phase=3)
    assert deepest == 18, f"at most {deepest} tags queued, 18 expected"


@cocotb.test()
async def write_wrlat_max_wrdata0(dut):
    """One WR per cycle at tphy_wrlat 63 and tphy_wrdata 0, every start phase."""
    for phase in range(NUM_PHASE):
        await write_case(dut, f"wrlat63_wrdata0_phase{phase}", 63, 0, seed=109 + phase, count=60,
                         first_phase=phase, clock_running=phase > 0)


@cocotb.test()
async def write_one_port_tccd_s(dut):
    """WRs of one port at tCCD_S spacing (one per cycle), alternating bank
    groups, so the port's read register is loaded in every cycle."""
    clocks = [NUM_PHASE + 1 + NUM_PHASE * i for i in range(40)]
    await write_case(dut, "one_port_tccd_s", 14, 2, seed=113, clocks=clocks, ports=[5])


@cocotb.test()
async def write_tail_then_burst(dut):
    """tphy_wrlat 9: WR1 at cycle C phase 0 leaves a tail chunk in C + 3,
    WR2 at C + 3 phase 0. The tail is driven only in its own cycle and every
    other clock carries zero data and mask."""
    c = 3
    await write_case(dut, "tail_then_burst", 9, 0, seed=114, clocks=[4 * c, 4 * (c + 3)])
    await write_case(dut, "tail_then_burst_wrdata3", 9, 3, seed=115, clocks=[4 * c, 4 * (c + 3), 4 * (c + 5) + 2],
                     clock_running=True)


@cocotb.test()
async def write_reset_under_traffic(dut):
    """A core reset while lines wait for their data clocks drops every tag:
    no read request, enable, data or completion follows, then a WR right
    after the release works."""
    name = "reset_under_traffic"
    rng = new_rng(107)
    buffers = WriteBuffers(rng)
    check = Checker(dut._log, name)

    def drive_idle():
        dut.cfg_dfi_timing.value = pack_dfi_timing(40, 9, 19, 8)
        dut.sched_issue.value = 0
        dut.port_wdp_line.value = buffers.bus()

    await start_and_reset(dut, drive_idle)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, 200, name))
    dut._log.info("%s: streaming WRs, then reset while their lines wait", name)
    waiting = []

    def drive(cycle):
        if cycle < 24:
            dut.sched_issue.value = issue_bus({1: {"cmd": CMD_WR, "req": cycle % NUM_REQ, "buf_idx": cycle // NUM_REQ}})
        else:
            dut.sched_issue.value = 0
        if cycle == 24:
            dut.rst_n.value = 0
        if cycle == 27:
            dut.rst_n.value = 1

    def sample(cycle):
        if cycle == 23:
            waiting.append(int(dut.u_queue.count.value))
        if cycle < 24:
            return
        check.equal(get(dut.wdp_port_line_read), 0, f"cycle {cycle} line_read after reset")
        check.equal(get(dut.dfi_wrdata_en), 0, f"cycle {cycle} wrdata_en after reset")
        check.equal(get(dut.dfi_wrdata), 0, f"cycle {cycle} wrdata after reset")
        check.equal(get(dut.dfi_wrdata_mask), 0, f"cycle {cycle} wrdata_mask after reset")
        check.equal(get(dut.wdp_port_wr_done), 0, f"cycle {cycle} wr_done after reset")
        check.equal(get(dut.wdp_regs_idle), 1, f"cycle {cycle} idle after reset")

    await run_cycles(dut, 60, drive, sample)
    watchdog.cancel()
    dut._log.info("%s: %d tags waited at the reset", name, waiting[0])
    check.equal(waiting[0] > 0, True, "tags waiting when the reset came")
    check.finish()
    await write_case(dut, "after_reset", 8, 2, seed=108, count=20, gaps=(4, 5), clock_running=True)
