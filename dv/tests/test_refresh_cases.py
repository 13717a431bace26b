"""Directed refresh, reset and write-data cases"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from env import params as param_sets
from env import regs
from env.address import map_line, owned_banks, owner_of
from env.top_env import Env
from model.bound_calc import bounds as calculator_bounds
from tb_common import SEED, CommandLog, TrafficPort, bound_table, line_addr, pattern, run_traffic, setup, wait_until
from test_reset import dfi_not_reset

ROW_COMMANDS = ("ACT", "PRE")
COLUMN_COMMANDS = ("RD", "WR")

# The first trial measures how long a read takes from launch to ACT; the others aim its ACT at these cycles from D.
FIRST_LEAD = 12
ACT_TARGETS = (-1, -2, -3, 0)


class AxiLog:
    """AR handshakes per port, with cycle and address"""

    def __init__(self, env):
        self.ar = {port: [] for port in range(8)}
        env.axi_listeners.append(self.feed)

    def feed(self, port, channel, cycle, fields):
        if channel == "ar":
            self.ar[port].append((cycle, fields[1]))


class Schedule:
    """Refresh due cycles, pinned on an idle first refresh.

    STATUS.INIT_DONE is not visible on DFI, so T0 is known only to within the
    checker's window. With no command in flight the first PREA is placed at
    D + 2, which gives the due cycle exactly; REF_MAX must then read REF - D.
    """

    def __init__(self, env, t0):
        self.env = env
        self.t0 = t0

    def due(self, k):
        return -(-(4 * self.t0 + k * self.env.params.tREFI) // 4)

    def next_due(self, after):
        k = 1
        while self.due(k) <= after:
            k += 1
        return k, self.due(k)

    def due_before(self, cycle):
        """Latest due cycle at or before cycle"""
        k, _ = self.next_due(cycle)
        return self.due(k - 1)


async def pin_schedule(env, log):
    p = env.params
    checker = env.checker
    assert p.tREFI % 4 == 0, f"{p.name}: tREFI {p.tREFI} is not a whole number of cycles"
    await wait_until(env, lambda: log.of("REF"), p.tREFI // 4 + 200, "first refresh")
    ref_clock = log.of("REF")[0][0]
    prea_clock = log.of("PREA")[0][0]
    busy = [command["cmd"] for clock, command in log.commands if clock < prea_clock and command["cmd"] not in ("MRS", "ZQCL")]
    assert not busy, f"first refresh not idle, {busy} before its PREA"
    assert prea_clock % 4 == 0, f"PREA at clock {prea_clock}, not phase 0"

    due = prea_clock // 4 - 2
    low = checker._due_cycle(checker.t0_low, 1)
    high = checker._due_cycle(checker.t0_high, 1)
    assert low <= due <= high, f"idle PREA in cycle {prea_clock // 4} puts the first due cycle at {due}, outside {low} to {high}"
    await ClockCycles(env.dut.clk, 4)
    ref_max = await env.read_reg("REF_MAX")
    assert ref_max == ref_clock // 4 - due, f"REF_MAX reads {ref_max}, REF in cycle {ref_clock // 4} and due cycle {due}"
    env.log.info("refresh 1 due in cycle %d, PREA %d, REF %d, REF_MAX %d", due, prea_clock // 4, ref_clock // 4, ref_max)
    return Schedule(env, due - p.tREFI // 4)


async def final_checks(env, problems):
    """Environment checks and the test's own problems, reported together"""
    try:
        await env.final_checks()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "\n".join(problems[:30])


def refresh_windows(env, log, schedule, since):
    """(due cycle, PREA clock, REF clock, end of pending cycle) for every REF on DFI from since"""
    p = env.params
    windows = []
    for ref_clock, _ in log.of("REF", since=since):
        due = schedule.due_before(ref_clock // 4)
        prea = [clock for clock, _ in log.of("PREA", since=4 * due) if clock < ref_clock]
        end = -(-(ref_clock + p.tRFC) // 4)
        windows.append((due, prea[-1] if prea else None, ref_clock, end))
    return windows


def earliest_prea(env, log, due, last_column, prea_clock):
    """First cycle at or after max(D + 2, L + 2) at which every bank allows a PRE"""
    p = env.params
    ready = 4 * max(due + 2, last_column + 2)
    for clock, command in log.commands:
        if clock >= prea_clock:
            break
        name = command["cmd"]
        if name == "ACT":
            ready = max(ready, clock + p.tRAS)
        elif name == "RD":
            ready = max(ready, clock + p.tRTP)
        elif name == "WR":
            ready = max(ready, clock + p.CWL + 4 + p.tWR)
    return -(-ready // 4)


def first_of(log, name, bank, since):
    for clock, command in log.commands:
        if clock >= since and command["cmd"] == name and command.get("bank") == bank:
            return clock
    return None


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_drain_row_hit_after_due(dut, set_name):
    """Requestor 0's ACT just before the due cycle, requestor 1's row-hit read starting after it."""
    env = await setup(dut, set_name, max_cycles=60_000)
    p = env.params
    log = CommandLog(env)
    axi = AxiLog(env)
    rng = random.Random(301)
    schedule = await pin_schedule(env, log)
    port_a, port_b = 0, 1
    banks_a = owned_banks(env.part[port_a])
    bank_b = owned_banks(env.part[port_b])[0]
    row_b = 9

    trials = len(ACT_TARGETS) + 1
    lines_a = [line_addr(env, port_a, trial % 2, row=40 + trial, col=trial) for trial in range(trials)]
    lines_b = [line_addr(env, port_b, 0, row=row_b, col=trial + 1) for trial in range(trials)]

    # Write every line of the trials now, so the next refresh closes their rows
    for addr in lines_a:
        await env.axi[port_a].write(addr, pattern(rng, 64))
    for addr in lines_b:
        await env.axi[port_b].write(addr, pattern(rng, 64))
    _, first_due = schedule.next_due(env.cycle)
    await env.wait_for_cycle(first_due + 1)

    # Use requestor 0's two banks in turn, so that its bank is idle since the last refresh
    problems = []
    cases = 0
    overtakes = 0
    delay = None
    for trial in range(trials):
        _, due = schedule.next_due(env.cycle + 150)
        lead = FIRST_LEAD if delay is None else delay - ACT_TARGETS[trial - 1]
        bank_a = banks_a[trial % 2]
        addr_a = lines_a[trial]
        addr_b = lines_b[trial]

        # Open requestor 1's row ahead of the due cycle
        await env.wait_for_cycle(due - 60)
        await env.axi[port_b].read(line_addr(env, port_b, 0, row=row_b, col=0), 64)
        assert env.cycle < due - lead - 2, f"trial {trial}: preparation ran into the due cycle"

        # Launch requestor 0's closed read, then requestor 1's row-hit read
        await env.wait_for_cycle(due - lead)
        read_a = cocotb.start_soon(env.axi[port_a].read(addr_a, 64))
        await env.wait_for_cycle(due - 4)
        read_b = cocotb.start_soon(env.axi[port_b].read(addr_b, 64))
        await wait_until(env, lambda: read_a.done() and read_b.done(), p.tREFI // 4, f"trial {trial}: both reads")
        await ClockCycles(dut.clk, 10)

        ar_a = axi.ar[port_a][-1][0]
        ar_b = axi.ar[port_b][-1][0]
        start_b = ar_b + 3
        ref = [clock for clock, _ in log.of("REF", since=4 * due)][0]
        prea = [clock for clock, _ in log.of("PREA", since=4 * due)][0]
        act_a = first_of(log, "ACT", bank_a, 4 * ar_a)
        rd_a = first_of(log, "RD", bank_a, 4 * ar_a)
        act_b = first_of(log, "ACT", bank_b, 4 * ar_b)
        rd_b = first_of(log, "RD", bank_b, 4 * ar_b)
        entry_a = max(act_a + p.tRCD, 4 * (act_a // 4 + 2))
        hit = act_a // 4 < due and entry_a // 4 > due
        ahead = hit and 4 * (start_b + 2) < entry_a
        cases += hit
        overtakes += ahead
        if delay is None:
            delay = act_a // 4 - (due - lead)
            env.log.info("requestor 0's ACT is on DFI %d cycles after its read is launched", delay)
        env.log.info("trial %d: due %d, A AR %d ACT %d RD %d, B AR %d start %d ACT %s RD %d, PREA %d REF %d%s%s",
                     trial, due, ar_a, act_a // 4, rd_a // 4, ar_b, start_b, act_b // 4 if act_b else None,
                     rd_b // 4, prea // 4, ref // 4, ", A's RD enters after the due cycle" if hit else "",
                     ", B's RD would be older than A's" if ahead else "")

        # Check requestor 1 against the hold and the idle banks after REF
        where = f"trial {trial} (due {due})"
        if start_b < due:
            problems.append(f"{where}: requestor 1's read started in cycle {start_b}, before the due cycle")
        if rd_b < ref:
            problems.append(f"{where}: requestor 1's RD at clock {rd_b}, before the REF at {ref}")
        if act_b is None or act_b < ref + p.tRFC or act_b > rd_b:
            problems.append(f"{where}: requestor 1 needs an ACT at or after REF + tRFC ({ref + p.tRFC}) before its RD, saw {act_b}")

        # Check requestor 0: a pre-due access with its row open issues in the drain
        if act_a // 4 < due and rd_a > prea:
            problems.append(f"{where}: requestor 0's ACT at clock {act_a} was before the due cycle, but its RD came at {rd_a}, after PREA {prea}")

        # Check the hold from the due cycle to REF
        for clock, command in log.commands:
            if 4 * due <= clock < ref:
                if command["cmd"] in ROW_COMMANDS:
                    problems.append(f"{where}: {command['cmd']} at clock {clock}, in the hold from due cycle {due} to REF {ref}")
                elif command["cmd"] in COLUMN_COMMANDS and clock != rd_a:
                    problems.append(f"{where}: {command['cmd']} at clock {clock} in the hold is not requestor 0's pre-due RD")

        # Check the PREA placement
        last_column = rd_a // 4 if rd_a < prea else due
        expected = earliest_prea(env, log, due, last_column, prea)
        if prea != 4 * expected:
            problems.append(f"{where}: PREA at clock {prea}, expected phase 0 of cycle {expected}")

    env.log.info("%d of %d trials placed requestor 0's ACT before the due cycle with its RD entry after it, "
                 "in %d of them requestor 1's RD could have entered first", cases, trials, overtakes)
    if cases == 0:
        problems.append("no trial placed requestor 0's ACT before the due cycle with its RD entry after it")

    # Requestor 1's RD can be the older one only where tRCD reaches past 4 (D + 3) from an ACT before D.
    if p.tRCD > 13 and overtakes == 0:
        problems.append("no trial gave requestor 1's RD an entry clock ahead of requestor 0's RD")
    await final_checks(env, problems)


def stream_accesses(env, log, axi, since):
    """Every single-line read of every port with its start, completion and RD, as the specification defines them"""
    p = env.params
    accesses = []
    for port in range(8):
        rds = [(clock, command) for clock, command in log.of("RD", since=since)
               if owner_of(env.part, command["bank"]) == port]
        ars = [(cycle, addr) for cycle, addr in axi.ar[port] if 4 * cycle >= since]
        assert len(rds) == len(ars), f"port {port}: {len(ars)} ARs and {len(rds)} RDs"
        previous_rd = None
        for (ar_cycle, addr), (rd_clock, command) in zip(ars, rds):
            bank, row, col_burst = map_line(env.part[port], addr)
            assert (command["bank"], command["col"]) == (bank, col_burst << 3), \
                f"port {port}: RD at clock {rd_clock} to bank {command['bank']} col {command['col']}, expected line 0x{addr:x}"
            entry = ar_cycle + 3
            start = entry if previous_rd is None else max(entry, previous_rd // 4)
            completion = (rd_clock + p.trddata_en + p.tphy_rdlat + 3) // 4
            accesses.append({"port": port, "bank": bank, "row": row, "start": start, "rd": rd_clock,
                             "latency": completion - start})
            previous_rd = rd_clock
    return accesses


def open_row_at(log, bank, clock):
    """Row held by a bank after every command on DFI before clock"""
    row = None
    for when, command in log.commands:
        if when >= clock:
            break
        name = command["cmd"]
        if name == "ACT" and command["bank"] == bank:
            row = command["row"]
        elif (name == "PRE" and command["bank"] == bank) or name == "PREA":
            row = None
    return row


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_row_hit_streams_across_refresh(dut, set_name):
    """Row-hit reads on every port across two refreshes, each latency against its class bound."""
    env = await setup(dut, set_name, max_cycles=60_000)
    p = env.params
    table = calculator_bounds(p, env.part)
    log = CommandLog(env)
    axi = AxiLog(env)
    schedule = await pin_schedule(env, log)
    since = 4 * env.cycle
    refs_before = len(log.of("REF"))
    rng = random.Random(401)
    stop = []

    async def stream(port, row):
        # Keep three reads in flight, so the stream enters its generator 3 cycles after each AR.
        master = env.axi[port]
        while not stop:
            await master.read(line_addr(env, port, 0, row=row, col=rng.randrange(128)), 64)

    workers = [cocotb.start_soon(stream(port, 20 + port)) for port in range(8) for _ in range(3)]
    await wait_until(env, lambda: len(log.of("REF")) >= refs_before + 2, p.tREFI // 2 + 400, "two refreshes under the streams")
    await ClockCycles(dut.clk, 40)
    stop.append(True)
    for worker in workers:
        await worker
    await ClockCycles(dut.clk, 40)

    windows = refresh_windows(env, log, schedule, since)
    accesses = stream_accesses(env, log, axi, since)
    problems = []
    maxima = [[0, 0] for _ in range(8)]
    reclassified = {}
    for access in accesses:
        start = access["start"]
        window = next((index for index, (due, _, _, end) in enumerate(windows) if due <= start < end), None)
        if window is not None:
            klass = regs.CLASS_CLOSED_RD
            key = (access["port"], window)
            reclassified[key] = reclassified.get(key, 0) + 1
        else:
            hit = open_row_at(log, access["bank"], 4 * start) == access["row"]
            klass = regs.CLASS_OPEN_RD if hit else regs.CLASS_CLOSED_RD
        access["class"] = klass
        maxima[access["port"]][klass] = max(maxima[access["port"]][klass], access["latency"])
        if access["latency"] > table[access["port"]][klass]:
            problems.append(f"port {access['port']} read started in cycle {start}, class {klass}: latency "
                            f"{access['latency']} over its bound {table[access['port']][klass]}")

    closed = sum(1 for access in accesses if access["class"] == regs.CLASS_CLOSED_RD)
    env.log.info("largest latency / bound per port, open read and closed read: %s",
                 ", ".join(f"{maxima[r][0]}/{table[r][0]} {maxima[r][1]}/{table[r][1]}" for r in range(8)))
    env.log.info("%d reads, %d closed, %d started inside a refresh window; refreshes %s", len(accesses), closed,
                 sum(reclassified.values()), [(due, ref // 4, end) for due, _, ref, end in windows])
    for (port, window), count in sorted(reclassified.items()):
        if count > 1:
            problems.append(f"port {port}: {count} reads started inside refresh window {window}, at most one can")
    if len(reclassified) < 4:
        problems.append(f"only {len(reclassified)} requestor-refresh pairs had a read start inside the window")

    # Compare the monitor's maxima with the latencies computed from the ports and DFI
    for port in range(8):
        for klass in range(4):
            seen = await env.read_reg(f"MAXLAT[{port}][{klass}]")
            expected = maxima[port][klass] if klass < 2 else 0
            if seen != expected:
                problems.append(f"MAXLAT[{port}][{klass}] reads {seen}, the reads give {expected}")
    await final_checks(env, problems)


class ApbProbe:
    """APB transfers driven by hand, so that one can start in a chosen pclk cycle"""

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        # Leave pwrite low, because the cocotbext-apb master drives it only for writes.
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(self.dut, f"apb_{name}").value = 0

    def setup(self, address, write, value):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = value if write else 0
        dut.apb_pstrb.value = 0xF if write else 0

    async def finish(self, limit=200):
        """Setup and access phases; returns (pslverr, prdata, pclk cycles taken)"""
        dut = self.dut
        await RisingEdge(dut.pclk)
        dut.apb_penable.value = 1
        for taken in range(2, limit):
            await FallingEdge(dut.pclk)
            if int(dut.apb_pready.value):
                error = int(dut.apb_pslverr.value)
                data = int(dut.apb_prdata.value)
                await RisingEdge(dut.pclk)
                self.idle()
                return error, data, taken
            await RisingEdge(dut.pclk)
        raise AssertionError(f"apb_pready not seen within {limit} pclk cycles")


READY_OUTPUTS = ("awready", "wready", "arready")

# The specification gives the PSLVERR window after a core reset as about two pclk cycles. The probe reads
# that as PSLVERR for a transfer started in the first cycle and OKAY for one started 4 or more cycles later.
PROBE_OFFSETS = 6


async def hold_core_reset(env, cycles=12):
    env.log.info("core reset asserted at cycle %d", env.cycle)
    env.in_reset = True
    env.dut.rst_n.value = 0
    await ClockCycles(env.dut.clk, cycles)
    for sb in env.sb:
        sb.reset()
    env.adopt_dram_contents()


async def release_core(env):
    """Release the core reset just after a falling edge of clk; returns the cycle of the release"""
    await FallingEdge(env.dut.clk)
    await Timer(1, unit="ps")
    env.dut.rst_n.value = 1
    env.in_reset = False
    return env.cycle


@cocotb.test()
async def test_first_cycle_after_core_reset(dut):
    """An APB transfer and AXI requests presented in the first cycle after a core reset release."""
    env = await setup(dut, "short_timing", max_cycles=40_000)
    axi = AxiLog(env)
    rng = random.Random(501)
    await run_traffic(env, range(8), 4, seed=502, limit_cycles=10_000)

    probe = ApbProbe(dut)
    problems = []

    # Probe the PSLVERR window with one write per core reset, started a few pclk cycles after the release
    window = []
    for offset in range(PROBE_OFFSETS):
        await hold_core_reset(env)
        await release_core(env)
        if offset:
            await ClockCycles(dut.pclk, offset)
        name = f"BOUND[1][{offset % 4}]" if offset < 4 else f"BOUND[2][{offset % 4}]"
        probe.setup(regs.offset(name), True, 0x0200 + offset)
        error, _, _ = await probe.finish()
        stored = await env.read_reg(name)
        window.append(error)
        env.log.info("APB write started %d pclk cycles after the release: %s, %s reads 0x%x",
                     offset, "PSLVERR" if error else "OKAY", name, stored)
        if stored != (regs.RESET[name] if error else 0x0200 + offset):
            problems.append(f"{name} reads 0x{stored:x} after a write {offset} pclk cycles after the release "
                            f"that ended {'PSLVERR' if error else 'OKAY'}")
    if not window[0] or any(later and not earlier for earlier, later in zip(window, window[1:])) or any(window[4:]):
        problems.append(f"PSLVERR by start offset after the release {window}, expected PSLVERR first and OKAY from offset 4 on")

    # Release once more and present an APB transfer and AXI requests in the first cycle
    await hold_core_reset(env)
    release = await release_core(env)
    probe.setup(regs.offset("BOUND[0][0]"), True, 0x0101)
    data = pattern(rng, 64)
    read_addr = line_addr(env, 2, 0, row=6, col=1)
    early_read = cocotb.start_soon(env.axi[2].read(read_addr, 64))
    early_write = cocotb.start_soon(env.axi[3].write(line_addr(env, 3, 0, row=6, col=1), data))
    env.log.info("core reset released in cycle %d", release)
    ready_seen = []

    async def watch_ready():
        # Sample every AXI ready output until INIT_DONE, and the request valids of the first cycle
        first = True
        while not env.checker.t0_low:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if first:
                first = False
                valids = [int(dut.axi2_arvalid.value), int(dut.axi3_awvalid.value)]
                if env.cycle != release + 1 or valids != [1, 1]:
                    problems.append(f"stimulus: ARVALID and AWVALID {valids} in cycle {env.cycle}, "
                                    f"expected both high in cycle {release + 1}, the first after the release")
            for port in range(8):
                for name in READY_OUTPUTS:
                    if int(getattr(dut, f"axi{port}_{name}").value):
                        ready_seen.append(f"axi{port}_{name} high in cycle {env.cycle}")

    watcher = cocotb.start_soon(watch_ready())

    # Run APB transfers back to back from the first pclk cycle
    outcomes = []
    steps = [("BOUND[0][0]", True, 0x0101), ("ID", False, 0), ("BOUND[0][1]", True, 0x0102), ("ID", False, 0),
             ("BOUND[0][2]", True, 0x0103), ("ID", False, 0), ("BOUND[0][3]", True, 0x0104), ("ID", False, 0)]
    pclk_cycle = 0
    for index, (name, write, value) in enumerate(steps):
        if index:
            probe.setup(regs.offset(name), write, value)
        started = pclk_cycle
        error, read_value, taken = await probe.finish()
        pclk_cycle = started + taken
        outcomes.append((started, name, write, value, error, read_value))
        env.log.info("APB %s %s started in pclk cycle %d after the release: %s, prdata 0x%x",
                     "write" if write else "read", name, started, "PSLVERR" if error else "OKAY", read_value)

    # Check PSLVERR first, then normal completion, and that refused writes left nothing
    errors = [outcome[4] for outcome in outcomes]
    if not errors[0]:
        problems.append("the transfer started in the first pclk cycle after the release completed without PSLVERR")
    if any(later and not earlier for earlier, later in zip(errors, errors[1:])):
        problems.append(f"PSLVERR returned after a normal completion: {errors}")
    for started, name, write, value, error, read_value in outcomes:
        if not write:
            expected = 0 if error else regs.ID_VALUE
            if read_value != expected:
                problems.append(f"ID read from pclk cycle {started} returned 0x{read_value:x} with PSLVERR {error}")
            continue
        stored = await env.read_reg(name)
        expected = regs.RESET[name] if error else value
        if stored != expected:
            problems.append(f"{name} reads 0x{stored:x} after a write that ended {'PSLVERR' if error else 'OKAY'}")

    # Bring the controller up again and let the waiting requests through
    await env.bring_up(bounds=bound_table(env.params))
    await watcher
    if ready_seen:
        problems.append(f"{len(ready_seen)} ready outputs high before T0, first {ready_seen[:4]}")
    response = await early_write
    if response.resp != 0:
        problems.append(f"early write ended with response {response.resp}")
    response = await early_read
    if response.resp != 0:
        problems.append(f"early read ended with response {response.resp}")
    ar_cycle = next((cycle for cycle, _ in axi.ar[2] if cycle > release), None)
    env.log.info("the early AR was accepted in cycle %s, T0 from cycle %d", ar_cycle, env.checker.t0_low)
    if ar_cycle is None or ar_cycle < env.checker.t0_low:
        problems.append(f"the early AR was accepted in cycle {ar_cycle}, before T0 ({env.checker.t0_low})")
    await run_traffic(env, range(8), 10, seed=503, limit_cycles=20_000)
    await final_checks(env, problems)


class WriteDataWatch:
    """Checks dfi_wrdata and dfi_wrdata_mask on every DRAM clock that carries no write data"""

    def __init__(self, env):
        self.env = env
        self.data_clocks = set()
        self.checked = 0
        self.data_seen = 0
        self.problems = []
        env.add_listener(self.feed)

    def feed(self, cycle, phase, command):
        if command["cmd"] == "WR":
            p = self.env.params
            first = 4 * cycle + phase + p.tphy_wrlat + p.tphy_wrdata
            self.data_clocks.update(range(first, first + 4))

    def _fail(self, text):
        if len(self.problems) < 20:
            self.problems.append(text)

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.env.in_reset:
                continue
            cycle = self.env.cycle
            data = dut.dfi_wrdata.value
            mask = dut.dfi_wrdata_mask.value
            if not (data.is_resolvable and mask.is_resolvable):
                self._fail(f"cycle {cycle}: dfi_wrdata or dfi_wrdata_mask not 0 or 1 on every bit")
                continue
            data = int(data)
            mask = int(mask)
            for phase in range(4):
                clock = 4 * cycle + phase
                if clock in self.data_clocks:
                    self.data_seen += 1
                    self.data_clocks.discard(clock)
                    continue
                self.checked += 1
                word = (data >> (128 * phase)) & ((1 << 128) - 1)
                bytes_masked = (mask >> (16 * phase)) & 0xFFFF
                if word or bytes_masked:
                    self._fail(f"clock {clock}: dfi_wrdata 0x{word:x} mask 0x{bytes_masked:x} without write data")


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_wrdata_zero_without_data(dut, set_name):
    """Random traffic with many writes, dfi_wrdata and its mask zero on every clock that carries no write data."""
    params = param_sets.load(set_name)
    env = Env(dut, params, seed=SEED, max_cycles=60_000)
    await env.start()
    watch = WriteDataWatch(env)
    cocotb.start_soon(watch.run())
    await env.bring_up(bounds=bound_table(params))
    await run_traffic(env, range(8), 30, seed=601, limit_cycles=40_000, hit_rate=0.5, write_rate=0.5, lines=(1, 2, 4))
    await ClockCycles(dut.clk, 40)
    env.log.info("%d clocks without write data checked, %d data clocks, %d WR", watch.checked, watch.data_seen,
                 env.rank.stats["writes"])
    problems = list(watch.problems)
    if not env.rank.stats["writes"] or watch.data_seen != 4 * env.rank.stats["writes"]:
        problems.append(f"{watch.data_seen} data clocks seen for {env.rank.stats['writes']} WR")
    await final_checks(env, problems)


# Point of the pending refresh at which the core reset is asserted
RESET_POINTS = {
    "ddr4_2933_jedec": "drain",
    "ddr4_2933_cl22": "trfc",
    "short_timing": "prea",
}


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_core_reset_refresh_pending(dut, set_name):
    """A core reset alone while a refresh is pending under traffic, then initialization and traffic again."""
    env = await setup(dut, set_name, max_cycles=60_000)
    p = env.params
    log = CommandLog(env)
    schedule = await pin_schedule(env, log)
    point = RESET_POINTS[set_name.value]

    _, due = schedule.next_due(env.cycle + 300)
    traffic = [TrafficPort(env, port, random.Random(700 + port), 400, write_rate=0.3).start() for port in range(8)]

    # Wait for the chosen point of the pending refresh
    await env.wait_for_cycle(due + 1)
    if point == "prea":
        await wait_until(env, lambda: log.of("PREA", since=4 * due), 400, "PREA of the pending refresh")
    elif point == "trfc":
        await wait_until(env, lambda: log.of("REF", since=4 * due), 400, "REF of the pending refresh")
        await ClockCycles(dut.clk, p.tRFC // 8)
    for port in traffic:
        port.cancel()
    reset_cycle = env.cycle + 1
    refs = log.of("REF", since=4 * due)
    pending = not refs or refs[0][0] + p.tRFC > 4 * reset_cycle
    busy = sum(not sb.idle() for sb in env.sb)
    env.log.info("core reset at cycle %d (%s), due %d, REF %s, %d ports busy", reset_cycle, point, due,
                 refs[0][0] // 4 if refs else None, busy)
    assert pending, f"stimulus: reset in cycle {reset_cycle} came after the refresh due in {due} had ended"

    # Hold the core in reset and watch the DFI outputs
    problems = []
    env.in_reset = True
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    for _ in range(16):
        problems += [f"cycle {env.cycle}: {name} out of its reset state" for name in dfi_not_reset(dut)]
        await FallingEdge(dut.clk)
    for sb in env.sb:
        sb.reset()
    env.adopt_dram_contents()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    env.in_reset = False
    await ClockCycles(dut.clk, 16)

    # Check that the pending refresh left nothing behind
    status = await env.read_reg("STATUS")
    if status != 0:
        problems.append(f"STATUS reads 0x{status:x} after the core reset")
    ref_max = await env.read_reg("REF_MAX")
    if ref_max != 0:
        problems.append(f"REF_MAX reads {ref_max} after the core reset")
    late = [clock for clock, command in log.commands if 4 * reset_cycle + 8 <= clock]
    if late:
        problems.append(f"{len(late)} commands on DFI after the reset, first at clock {late[0]}")

    # Initialize again and run traffic through a refresh
    await env.bring_up(bounds=bound_table(p))
    refs_done = env.checker.refs_done
    await run_traffic(env, range(8), 20, seed=702, limit_cycles=30_000)
    await wait_until(env, lambda: env.checker.refs_done > refs_done, p.tREFI // 4 + 400, "a refresh after the new initialization")
    if env.checker.stats["init_sequences"] != 2:
        problems.append(f"{env.checker.stats['init_sequences']} initialization sequences seen, expected 2")
    await final_checks(env, problems)
