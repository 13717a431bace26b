"""Read data path tests against a model of the Data transfer section."""

import cocotb

from datapath_bench import (
    CHUNK_BITS,
    CMD_RD,
    NUM_PHASE,
    NUM_REQ,
    Checker,
    cycle_watchdog,
    get,
    issue_bus,
    new_rng,
    pack_dfi_timing,
    pack_phases,
    run_cycles,
    spaced_clocks,
    start_and_reset,
    unpack_phases,
    unpack_rline,
)

# The line reaches the port this many cycles after its completion cycle.
RLINE_DELAY = 2
# A stray clock is reported this many cycles after the cycle that holds it.
STRAY_DELAY = 2


class ReadModel:
    """Expected results from the Data transfer section, given what the PHY drove."""

    def __init__(self, rddata_en, rdlat):
        self.rddata_en = rddata_en
        self.rdlat = rdlat
        self.reads = []
        self.en = {}
        self.expected_clocks = {}

    def read(self, clock, req, buf_idx):
        first = clock + self.rddata_en + self.rdlat
        self.reads.append({"clock": clock, "req": req, "buf_idx": buf_idx, "first": first})
        for i in range(NUM_PHASE):
            self.en[clock + self.rddata_en + i] = 1
            self.expected_clocks[first + i] = len(self.reads) - 1

    def results(self, valid, data, init_done):
        """Completions, lines and error pulses, keyed by cycle."""
        done = {}
        lines = {}
        stray = set()
        for read in self.reads:
            first = read["first"]
            last_cycle = (first + NUM_PHASE - 1) // NUM_PHASE
            done[last_cycle] = done.get(last_cycle, 0) | (1 << read["req"])
            seen = [valid.get(first + i, 0) and init_done(first + i) for i in range(NUM_PHASE)]
            ok = all(seen)
            line = 0
            if ok:
                for i in range(NUM_PHASE):
                    line |= data[first + i] << (i * CHUNK_BITS)
            lines[last_cycle + RLINE_DELAY] = {
                "valid": 1,
                "req": read["req"],
                "buf_idx": read["buf_idx"],
                "err": 0 if ok else 1,
                "data": line,
            }
        for clock, bit in valid.items():
            if bit and init_done(clock) and clock not in self.expected_clocks:
                stray.add(clock // NUM_PHASE + STRAY_DELAY)
        return done, lines, stray


async def read_case(
    dut, name, rddata_en, rdlat, seed, count, gaps, faults=None, init_low=0, noise=0.0, clock_running=False,
    clocks=None,
):
    """Run RDs with a PHY that answers at X unless a fault moves or drops a burst.

    faults maps a RD index to ("drop",), ("late", clocks) or ("hole", chunk).
    Before cycle init_low the init done input is low, and the PHY drives
    random valid clocks with probability noise. clocks, when given, places
    the RDs at those clocks instead of count RDs spaced by gaps.
    """
    faults = faults or {}
    rng = new_rng(seed)
    first_clock = (init_low + 1) * NUM_PHASE + rng.randrange(NUM_PHASE)
    if clocks is None:
        clocks = spaced_clocks(rng, count, first=first_clock, gaps=gaps)
    count = len(clocks)
    model = ReadModel(rddata_en, rdlat)
    issues = {}
    valid = {}
    data = {}
    for index, clock in enumerate(clocks):
        req = rng.randrange(NUM_REQ)
        buf_idx = rng.randrange(8)
        issues[clock // NUM_PHASE] = (clock % NUM_PHASE, req, buf_idx)
        model.read(clock, req, buf_idx)
        first = clock + rddata_en + rdlat
        fault = faults.get(index, ("none",))
        if fault[0] == "drop":
            continue
        if fault[0] == "late":
            first += fault[1]
        for i in range(NUM_PHASE):
            if fault[0] == "hole" and fault[1] == i:
                continue
            valid[first + i] = 1
            data[first + i] = rng.getrandbits(CHUNK_BITS)
    for clock in range(init_low * NUM_PHASE):
        if rng.random() < noise:
            valid[clock] = 1
            data[clock] = rng.getrandbits(CHUNK_BITS)

    def init_done(clock):
        return clock // NUM_PHASE >= init_low

    done, lines, stray = model.results(valid, data, init_done)
    total = max(clocks[-1], max(valid)) // NUM_PHASE + (rddata_en + rdlat) // NUM_PHASE + 12
    dut._log.info(
        "%s: trddata_en %d, tphy_rdlat %d, %d RDs over %d cycles, faults %s",
        name, rddata_en, rdlat, count, total, faults,
    )

    check = Checker(dut._log, name)
    timing = pack_dfi_timing(14, 2, rddata_en, rdlat)

    def drive_idle():
        dut.cfg_dfi_timing.value = timing
        dut.regs_init_done.value = 0
        dut.sched_issue.value = 0
        dut.dfi_rddata.value = 0
        dut.dfi_rddata_valid.value = 0

    await start_and_reset(dut, drive_idle, clock_running)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, total + 50, name))

    def drive(cycle):
        dut.regs_init_done.value = 1 if cycle >= init_low else 0
        if cycle in issues:
            phase, req, buf_idx = issues[cycle]
            dut.sched_issue.value = issue_bus({phase: {"cmd": CMD_RD, "req": req, "buf_idx": buf_idx}})
        else:
            dut.sched_issue.value = 0
        clocks_now = [cycle * NUM_PHASE + phase for phase in range(NUM_PHASE)]
        dut.dfi_rddata_valid.value = pack_phases([valid.get(clock, 0) for clock in clocks_now], 1)
        dut.dfi_rddata.value = pack_phases([data.get(clock, 0) for clock in clocks_now], CHUNK_BITS)

    def sample(cycle):
        en = unpack_phases(get(dut.dfi_rddata_en), 1)
        for phase in range(NUM_PHASE):
            clock = cycle * NUM_PHASE + phase
            check.equal(en[phase], model.en.get(clock, 0), f"clock {clock} rddata_en")
        check.equal(get(dut.rdp_mon_rd_done), done.get(cycle, 0), f"cycle {cycle} rd_done")
        line = unpack_rline(get(dut.rdp_port_rline))
        expected = lines.get(cycle)
        check.equal(line["valid"], 1 if expected else 0, f"cycle {cycle} rline valid")
        if expected and line["valid"]:
            check.equal(line, expected, f"cycle {cycle} rline")
        check.equal(get(dut.rdp_regs_rd_missing), 1 if expected and expected["err"] else 0, f"cycle {cycle} rd_missing")
        check.equal(get(dut.rdp_regs_rd_stray), 1 if cycle in stray else 0, f"cycle {cycle} rd_stray")

    await run_cycles(dut, total, drive, sample)
    watchdog.cancel()
    check.equal(get(dut.rdp_regs_idle), 1, "idle at end")
    check.finish()
    return lines, stray


@cocotb.test()
async def read_back_to_back(dut):
    """Back-to-back bursts at every start phase, with and without straddling."""
    await read_case(dut, "rddata_en8_rdlat0", 8, 0, seed=201, count=60, gaps=(4, 4, 4, 5, 6, 7))
    await read_case(dut, "rddata_en8_rdlat1", 8, 1, seed=202, count=60, gaps=(4, 4, 4, 5, 6, 7), clock_running=True)
    await read_case(dut, "reset_values", 19, 8, seed=203, count=80, gaps=(4, 4, 5, 9, 13), clock_running=True)
    await read_case(dut, "rddata_en10_rdlat3", 10, 3, seed=204, count=60, gaps=(4, 4, 4, 5), clock_running=True)


@cocotb.test()
async def read_field_maxima_stream(dut):
    """Back-to-back RDs at the field maxima fill the tag FIFO."""
    await read_case(dut, "rddata_en63_rdlat63", 63, 63, seed=205, count=120, gaps=(4,))


@cocotb.test()
async def read_dropped_burst(dut):
    """A dropped burst and a burst with one missing clock answer SLVERR and nothing shifts."""
    lines, stray = await read_case(
        dut, "dropped", 19, 8, seed=206, count=24, gaps=(4, 4, 5, 7), faults={5: ("drop",), 11: ("hole", 2)}
    )
    errors = sum(line["err"] for line in lines.values())
    assert errors == 2 and not stray, f"dropped: model expected 2 errored lines and no stray, got {errors}, {stray}"


@cocotb.test()
async def read_hole_every_chunk(dut):
    """A burst missing one clock answers SLVERR, for every chunk at every start phase of X.

    With X at phase 1 to 3 the burst straddles two cycles, and the hole
    falls in either part.
    """
    rddata_en, rdlat = 19, 8
    clocks = []
    faults = {}
    clock = 2 * NUM_PHASE

    # follow each RD with a hole by a clean one
    for x_phase in range(NUM_PHASE):
        for hole in range(NUM_PHASE):
            while (clock + rddata_en + rdlat) % NUM_PHASE != x_phase:
                clock += 1
            faults[len(clocks)] = ("hole", hole)
            clocks.append(clock)
            clocks.append(clock + 5)
            clock += 10

    lines, stray = await read_case(
        dut, "hole_every_chunk", rddata_en, rdlat, seed=211, count=0, gaps=(), faults=faults, clocks=clocks
    )
    errors = sum(line["err"] for line in lines.values())
    expected = NUM_PHASE * NUM_PHASE
    assert errors == expected and not stray, (
        f"hole_every_chunk: model expected {expected} errored lines and no stray, got {errors}, {stray}"
    )


@cocotb.test()
async def read_delayed_burst(dut):
    """A late burst is missing at its expected clocks and stray outside them."""
    lines, stray = await read_case(
        dut,
        "delayed",
        19,
        8,
        seed=207,
        count=24,
        gaps=(12, 13, 14, 15),
        faults={4: ("late", 1), 9: ("late", 6), 15: ("late", 3)},
    )
    errors = sum(line["err"] for line in lines.values())
    assert errors == 3 and len(stray) >= 3, f"delayed: model expected 3 errored lines and stray clocks, got {errors}, {stray}"


@cocotb.test()
async def read_before_init_done(dut):
    """Read data valid while init done is low is ignored, then reads work."""
    await read_case(dut, "before_init", 11, 5, seed=208, count=30, gaps=(4, 5, 6), init_low=80, noise=0.3)


@cocotb.test()
async def read_reset_under_traffic(dut):
    """Reset with RDs in flight, then the PHY answers the lost RDs while init done is low."""
    name = "reset_under_traffic"
    rng = new_rng(209)

    def drive_idle():
        dut.cfg_dfi_timing.value = pack_dfi_timing(14, 2, 19, 8)
        dut.regs_init_done.value = 1
        dut.sched_issue.value = 0
        dut.dfi_rddata.value = 0
        dut.dfi_rddata_valid.value = 0

    await start_and_reset(dut, drive_idle)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, 40, name))
    dut._log.info("%s: streaming RDs before the reset", name)

    def drive(cycle):
        dut.sched_issue.value = issue_bus({2: {"cmd": CMD_RD, "req": rng.randrange(NUM_REQ)}})

    await run_cycles(dut, 20, drive, lambda cycle: None)
    watchdog.cancel()
    await read_case(
        dut, "after_reset", 19, 8, seed=210, count=30, gaps=(4, 5), init_low=12, noise=0.5, clock_running=True
    )
