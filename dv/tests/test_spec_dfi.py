"""DFI side of the specification"""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles

from env import params as param_sets
from env import regs
from env.address import burst_lines, map_line, owned_banks, owner_of, unmap
from env.scoreboard import LineChecker
from env.top_env import Env
from model.bound_calc import BoundCalculator
from tb_common import LINE, SEED, CommandLog, bound_table, pattern, run_traffic, setup, wait_until
from test_reset import dfi_not_reset

ROWS = 48


class GeneratorModel:
    """Command generation of every requestor under the open-row policy, one access at a time in stream order.

    Only RD and WR lines of a port that enter its stream in AR or AW order
    may be registered here, which holds while a port has bursts of one kind
    outstanding at a time.
    """

    def __init__(self, env):
        self.env = env
        self.queue = {port: deque() for port in range(8)}
        self.rows = [None] * 16
        self.done = {port: 0 for port in range(8)}
        self.first = set()
        self.met = {"hit": 0, "conflict": 0, "idle": 0}
        self.opened = set()
        self.problems = []
        env.add_listener(self.feed)
        env.axi_listeners.append(self.on_axi)

    def _fail(self, text):
        if len(self.problems) < 20:
            self.problems.append(text)

    def on_axi(self, port, channel, cycle, fields):
        if channel not in ("ar", "aw"):
            return
        _, addr, beats, size, burst = fields
        mask = self.env.part[port]
        for line in burst_lines(addr, beats, size, burst):
            location = map_line(mask, line)
            if location is not None:
                self.queue[port].append(("RD" if channel == "ar" else "WR",) + location)

    def feed(self, cycle, phase, command):
        name = command["cmd"]
        clock = 4 * cycle + phase
        if name == "PREA":
            self.rows = [None] * 16
            return
        if name not in ("ACT", "PRE", "RD", "WR"):
            return
        bank = command["bank"]
        port = owner_of(self.env.part, bank)
        queue = self.queue.get(port)
        if not queue:
            self._fail(f"clock {clock}: {name} to bank {bank} of requestor {port}, which has no access waiting")
            return
        kind, want_bank, row, col_burst = queue[0]
        where = f"clock {clock}: requestor {port} {name} to bank {bank}"
        access = f"its access {kind} bank {want_bank} row {row} column burst {col_burst}"
        if bank != want_bank:
            self._fail(f"{where}, but {access} is next")
            return

        # Classify the access by the state its first command met
        key = (port, self.done[port])
        if key not in self.first:
            self.first.add(key)
            self.met["hit" if name in ("RD", "WR") else "conflict" if name == "PRE" else "idle"] += 1

        if name == "ACT":
            if command["row"] != row:
                self._fail(f"{where} opens row {command['row']}, {access}")
            if self.rows[bank] is not None:
                self._fail(f"{where}, which holds row {self.rows[bank]}")
            self.rows[bank] = command["row"]
            self.opened.add(bank)
        elif name == "PRE":
            if self.rows[bank] == row:
                self._fail(f"{where} closes row {row}, which {access} needs")
            self.rows[bank] = None
        else:
            if name != kind or command["col"] != col_burst << 3 or self.rows[bank] != row:
                self._fail(f"{where} column {command['col']} with row {self.rows[bank]} open, {access}")
            queue.popleft()
            self.done[port] += 1

    def left(self):
        return {port: len(queue) for port, queue in self.queue.items() if queue}


async def batches(env, port, rng, count, miss_rate):
    """Bursts of one kind at a time: up to four reads or four writes in flight, then the next batch"""
    mask = env.part[port]
    banks = owned_banks(mask)
    rows = {bank: rng.randrange(ROWS) for bank in banks}
    master = env.axi[port]
    for _ in range(count):
        write = rng.random() < 0.4
        tasks = []
        for _ in range(rng.choice((1, 2, 3, 4))):
            bank = rng.choice(banks)
            if rng.random() < miss_rate:
                rows[bank] = (rows[bank] + 1 + rng.randrange(ROWS - 1)) % ROWS
            lines = rng.choice((1, 1, 2))
            addr = unmap(mask, bank, rows[bank], rng.randrange(128 - lines + 1))
            if write:
                tasks.append(cocotb.start_soon(master.write(addr, pattern(rng, lines * LINE))))
            else:
                tasks.append(cocotb.start_soon(master.read(addr, lines * LINE)))
        for task in tasks:
            await task


async def finish(env, problems, ref_max=True, **kwargs):
    # Compare REF_MAX with the delays on DFI while no refresh is near
    if ref_max:
        await env.refresh_quiet()
        value = await env.read_reg("REF_MAX")
        largest = env.checker.stats["ref_delay_max"]
        env.log.info("REF_MAX %d, largest due-to-REF delay on DFI %s cycles", value, largest)
        if value != (largest or 0):
            problems.append(f"REF_MAX reads {value}, the largest due-to-REF delay on DFI is {largest} cycles")
    try:
        await env.final_checks(**kwargs)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "\n".join(problems[:30])


@cocotb.test()
@cocotb.parametrize(set_name=[param_sets.SetName.short, param_sets.SetName.jedec])
async def test_open_row_commands(dut, set_name):
    """Every port's commands follow its accesses under the open-row policy, through refreshes."""
    env = await setup(dut, set_name, max_cycles=60_000)
    model = GeneratorModel(env)
    rng = random.Random(801)
    refs = env.checker.refs_done
    count = 30 if set_name == param_sets.SetName.short else 80
    tasks = [cocotb.start_soon(batches(env, port, random.Random(rng.getrandbits(32)), count, 0.35)) for port in range(8)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk, 40)

    problems = list(model.problems)
    env.log.info("accesses by the bank state met: %s, refreshes %d, checker placement checks %d, %d of them against "
                 "a candidate of known age", model.met, env.checker.refs_done - refs, env.checker.stats["late_phase_checks"],
                 env.checker.stats["age_order_checks"])
    if model.left():
        problems.append(f"accesses without their RD or WR on DFI: {model.left()}")
    if min(model.met.values()) < 20:
        problems.append(f"stimulus: too few accesses of some bank state {model.met}")
    if env.checker.refs_done - refs < (2 if set_name == param_sets.SetName.short else 1):
        problems.append(f"stimulus: {env.checker.refs_done - refs} refreshes under the traffic")
    await finish(env, problems)


# Bank masks: 8, 4, 2, 1 and 1 banks and three requestors without banks, or all 16 banks to requestor 2
PARTITIONS = {
    "mixed": [0x00FF, 0x0F00, 0x3000, 0x4000, 0x8000, 0, 0, 0],
    "single": [0, 0, 0xFFFF, 0, 0, 0, 0, 0],
}


@cocotb.test()
@cocotb.parametrize(partition=list(PARTITIONS))
async def test_open_row_partitions(dut, partition):
    """The open-row commands of every owned bank count from 1 to 16, through refreshes."""
    params = param_sets.load("short_timing").copy(part=PARTITIONS[partition], name=f"short_{partition}")
    env = Env(dut, params, seed=SEED, max_cycles=60_000)
    await env.start()
    await env.bring_up(bounds=bound_table(params))
    model = GeneratorModel(env)
    rng = random.Random(851)
    refs = env.checker.refs_done
    ports = [port for port in range(8) if params.part[port]]
    tasks = [cocotb.start_soon(batches(env, port, random.Random(rng.getrandbits(32)), 240 // len(ports), 0.35))
             for port in ports]
    for task in tasks:
        await task
    await ClockCycles(dut.clk, 40)

    problems = list(model.problems)
    owned = {bank for mask in params.part for bank in owned_banks(mask)}
    env.log.info("accesses by the bank state met: %s, refreshes %d, ACTs by requestor %s", model.met,
                 env.checker.refs_done - refs, env.checker.stats["act_by_req"])
    if model.left():
        problems.append(f"accesses without their RD or WR on DFI: {model.left()}")
    if min(model.met.values()) < 10 or env.checker.refs_done - refs < 2:
        problems.append(f"stimulus: bank states {model.met} and {env.checker.refs_done - refs} refreshes")
    if model.opened != owned:
        problems.append(f"stimulus: ACTs to banks {sorted(model.opened)}, owned banks {sorted(owned)}")
    await finish(env, problems)


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_refresh_eight_ports(dut, set_name):
    """Refreshes under traffic of all eight ports: drain, PREA, REF, the start of every drained access, the pending time P and REF_MAX."""
    env = await setup(dut, set_name, max_cycles=80_000)
    lines = LineChecker(env)
    p = env.params
    limit = BoundCalculator(p, env.part).refresh_pending_cycles()
    env.checker.pending_limit_cyc = limit
    env.log.info("largest pending time P of %s: %d cycles", p.name, limit)

    refreshes = 8 if set_name == param_sets.SetName.short else 2
    refs = env.checker.refs_done
    stop = []

    async def keep_busy(port, seed):
        rng = random.Random(seed)
        while not stop:
            await run_traffic(env, [port], 6, seed=rng.getrandbits(32), limit_cycles=20_000,
                              hit_rate=0.6, write_rate=0.4, lines=(1, 1, 2, 4), workers=4)

    tasks = [cocotb.start_soon(keep_busy(port, 900 + port)) for port in range(8)]
    await wait_until(env, lambda: env.checker.refs_done - refs >= refreshes, (refreshes + 1) * p.tREFI // 4 + 500,
                     f"{refreshes} refreshes under traffic")
    stop.append(True)
    for task in tasks:
        await task
    await ClockCycles(dut.clk, 20)

    problems = []
    stats = env.checker.stats
    env.log.info("%d refreshes, largest due-to-REF delay %s cycles, longest pending time %s of %d cycles, "
                 "most drain RD or WR in one hold %d", stats["refreshes"], stats["ref_delay_max"],
                 stats["pending_max"], limit, stats["hold_rdwr_max"])
    if stats["hold_rdwr_max"] < 2:
        problems.append(f"stimulus: no refresh drained more than {stats['hold_rdwr_max']} RD or WR")

    # Require every drained RD or WR to serve an access that can have started before its due cycle
    lines.finish(env.cycle)
    env.log.info(lines.report())
    if lines.error_count:
        problems.append(lines.report())
    await finish(env, problems)


@cocotb.test()
async def test_ref_limit_and_late(dut):
    """ERR.REF_LATE against REF_LIMIT on idle refreshes, whose delay the specification fixes."""
    env = await setup(dut, "short_timing", max_cycles=30_000)
    p = env.params
    delay = 2 + -(-p.tRP // 4)
    env.log.info("an idle refresh places PREA at D + 2 and REF %d cycles later, a delay of %d", -(-p.tRP // 4), delay)
    problems = []

    async def next_refreshes(count):
        done = env.checker.refs_done
        await wait_until(env, lambda: env.checker.refs_done >= done + count, (count + 1) * p.tREFI // 4, "refresh")
        await ClockCycles(dut.clk, 8)

    await env.refresh_quiet()
    await env.write_reg("REF_LIMIT", delay)
    await next_refreshes(2)
    err = await env.read_reg("ERR")
    ref_max = await env.read_reg("REF_MAX")
    env.log.info("REF_LIMIT %d: ERR 0x%x, REF_MAX %d", delay, err, ref_max)
    if err:
        problems.append(f"ERR reads 0x{err:x} with every delay at REF_LIMIT {delay}")
    if ref_max != delay:
        problems.append(f"REF_MAX reads {ref_max}, every refresh was idle with delay {delay}")

    await env.refresh_quiet()
    await env.write_reg("REF_LIMIT", delay - 1)
    await next_refreshes(1)
    err = await env.read_reg("ERR")
    irq = int(dut.irq.value)
    env.log.info("REF_LIMIT %d: ERR 0x%x, irq %d", delay - 1, err, irq)
    if err != 1 << regs.ERR_REF_LATE or not irq:
        problems.append(f"ERR reads 0x{err:x} and irq {irq} after a delay of {delay} over REF_LIMIT {delay - 1}")

    await env.write_reg("ERR", 1 << regs.ERR_REF_LATE)
    await env.write_reg("REF_LIMIT", 0xFFFF)
    await ClockCycles(dut.clk, 4)
    if int(dut.irq.value):
        problems.append("irq high after ERR.REF_LATE was cleared")
    if env.checker.stats["ref_delay_max"] != delay:
        problems.append(f"stimulus: a refresh was not idle, largest delay {env.checker.stats['ref_delay_max']}")
    await finish(env, problems)


@cocotb.test()
async def test_reconfiguration_replay(dut):
    """MRS replay after a mode register write, none after a partition write, no PREA after other timing writes, MR6 only without training."""
    env = await setup(dut, "short_timing", max_cycles=40_000)
    log = CommandLog(env)
    checker = env.checker
    problems = []

    async def reconfigure(what, writes, mrs, params=None, armed=True):
        await env.drain()
        for name, value in writes:
            await env.write_drain_only(name, value)
        if params is not None:
            env.params = params
            checker.set_params(params)
        if armed:
            checker.arm_reconfig(mrs)
        since = 4 * env.cycle
        sequences = checker.stats["reconfig_sequences"]
        await env.undrain()
        await ClockCycles(dut.clk, 20)
        mrs_seen = [command["mr"] for _, command in log.of("MRS", since=since)]
        prea = len(log.of("PREA", since=since)) - len(log.of("REF", since=since))
        env.log.info("%s: %d PREA outside refresh, MRS to %s", what, prea, mrs_seen)
        if prea != int(armed):
            problems.append(f"{what}: {prea} PREA outside refresh, expected {int(armed)}")
        expected = [m for m in (3, 6, 5, 4, 2, 1, 0) if not (m == 6 and env.train_en)] if mrs else []
        if mrs_seen != expected:
            problems.append(f"{what}: MRS to {mrs_seen}, expected {expected}")
        if checker.stats["reconfig_sequences"] != sequences + bool(mrs):
            problems.append(f"{what}: the checker saw {checker.stats['reconfig_sequences'] - sequences} MRS sequences")
        await run_traffic(env, range(8), 6, seed=len(problems) + 7 * sequences, limit_cycles=20_000)

    # Replay with a changed MR1, the new value expected
    new = env.params.copy(mr=[value ^ 0x0002 if m == 1 else value for m, value in enumerate(env.params.mr)])
    await reconfigure("MR[1] write", [("MR[1]", new.mr[1])], True, params=new)

    await reconfigure("PART[0] write with its own mask", [("PART[0]", env.part[0])], False)

    # Check that timing registers other than CL and CWL arm no reconfiguration
    await reconfigure("tRCD and tRAS writes with their own values", [("tRCD", env.params.tRCD), ("tRAS", env.params.tRAS)],
                      False, armed=False)
    await reconfigure("CWL write with its own value", [("CWL", env.params.CWL)], True)

    # Without training MR6 is written as well
    env.train_en = False
    checker.set_train_en(False)
    await reconfigure("MR[6] write, training off", [("MR[6]", env.params.mr[6])], True)
    await finish(env, problems)


class ReadyWatch:
    """First cycle of every initialization in which AWREADY of port 0 is high"""

    def __init__(self, env):
        self.env = env
        self.open_cycles = []
        self.waiting = False
        env.add_event_listener(self.on_event)
        env.cycle_listeners.append(self.on_cycle)

    def on_event(self, cycle, name, phase):
        if name == "init_start":
            self.waiting = True

    def on_cycle(self, cycle):
        if self.waiting and int(self.env.dut.axi0_awready.value):
            self.waiting = False
            self.open_cycles.append(cycle)


@cocotb.test()
async def test_init_without_training(dut):
    """Initialization with CTRL.TRAIN_EN clear and tDLLK past tZQinit, then a second one with training and a new MR1."""
    params = param_sets.load("short_timing")
    params = params.copy(tDLLK=params.tZQinit + 160, name="short_long_dllk")
    env = Env(dut, params, seed=SEED, train_en=False, max_cycles=40_000)
    await env.start()
    ready = ReadyWatch(env)
    events = []
    env.add_event_listener(lambda cycle, name, phase: events.append((cycle, name)))
    await env.bring_up(bounds=bound_table(params))
    problems = []
    t0 = [env.checker.t0_low]
    if env.checker.stats["init_sequences"] != 1:
        problems.append(f"{env.checker.stats['init_sequences']} initializations seen without training")
    refs = env.checker.refs_done
    await run_traffic(env, range(8), 20, seed=811, limit_cycles=30_000)
    await wait_until(env, lambda: env.checker.refs_done >= refs + 2, 3 * params.tREFI // 4, "two refreshes")

    env.log.info("drain, write MR1, then initialize again with training")
    await env.drain()
    first = len(events)
    new = params.copy(mr=[value ^ 0x0002 if m == 1 else value for m, value in enumerate(params.mr)])
    await env.write_drain_only("MR[1]", new.mr[1])
    env.params = new
    env.checker.set_params(new)
    env.train_en = True
    env.checker.set_train_en(True)
    await env.write_reg("CTRL", env.ctrl_value(init_start=True, drain=True))
    env.adopt_dram_contents()
    await env.wait_status(regs.STATUS_INIT_DONE, value=0, limit=2000)
    await env.wait_status(regs.STATUS_INIT_DONE, limit=20_000)
    t0.append(env.checker.t0_low)
    await env.undrain()
    names = [name for _, name in events[first:]]
    env.log.info("pin events of the second initialization: %s", names)
    for name in ("init_start", "init_start_fall", "init_complete", "reset_n_fall", "cke_fall", "reset_n_rise",
                 "cke_rise", "train_start", "train_done", "train_start_fall"):
        if name not in names:
            problems.append(f"no {name} in the second initialization")
    if env.checker.stats["init_sequences"] != 2:
        problems.append(f"{env.checker.stats['init_sequences']} initializations seen, expected 2")

    # The ports open in T0, and the second initialization holds them closed while drained
    env.log.info("T0 of the two initializations %s, AWREADY of port 0 first high in cycles %s", t0, ready.open_cycles)
    if not ready.open_cycles or ready.open_cycles[0] != t0[0]:
        problems.append(f"AWREADY first high in cycle {ready.open_cycles[:1]}, T0 is cycle {t0[0]}")

    refs = env.checker.refs_done
    await run_traffic(env, range(8), 20, seed=812, limit_cycles=30_000)
    await wait_until(env, lambda: env.checker.refs_done >= refs + 1, 2 * params.tREFI // 4, "a refresh")
    await finish(env, problems)


@cocotb.test()
async def test_zero_waits(dut):
    """Initialization with T_RESET_CYC, T_CKE_CYC, tXPR, tMRD and tMOD at 0, each wait then one cycle."""
    params = param_sets.load("short_timing").copy(T_RESET_CYC=0, T_CKE_CYC=0, tXPR=0, tMRD=0, tMOD=0,
                                                  name="short_zero_waits")
    env = Env(dut, params, seed=SEED, max_cycles=20_000)
    await env.start()
    log = CommandLog(env)
    events = {}
    env.add_event_listener(lambda cycle, name, phase: events.setdefault(name, cycle))
    await env.bring_up()
    problems = []
    mrs = [clock for clock, _ in log.of("MRS")]
    zqcl = [clock for clock, _ in log.of("ZQCL")]
    env.log.info("I %s, reset rise %s, CKE rise %s, MRS clocks %s, ZQCL %s", events.get("init_complete"),
                 events.get("reset_n_rise"), events.get("cke_rise"), mrs, zqcl)
    expected = [4 * (events["cke_rise"] + 1 + index) for index in range(7)]
    if mrs != expected or zqcl != [expected[-1] + 4]:
        problems.append(f"MRS at {mrs} and ZQCL at {zqcl}, expected MRS at {expected} and ZQCL at {expected[-1] + 4}")
    refs = env.checker.refs_done
    await run_traffic(env, range(8), 10, seed=821, limit_cycles=20_000)
    await wait_until(env, lambda: env.checker.refs_done > refs, params.tREFI // 4 + 200, "a refresh")
    await finish(env, problems)


@cocotb.test()
async def test_refresh_due_while_pending(dut):
    """A tREFI just above the idle refresh time, so that a drain makes the next refresh fall due while one is pending."""
    base = param_sets.load("short_timing")

    # An idle refresh is pending from D to REF + tRFC, with PREA at D + 2 and REF tRP later.
    idle = 2 + -(-base.tRP // 4) + -(-base.tRFC // 4)
    params = base.copy(tREFI=4 * (idle + 5), name="short_trefi")
    env = Env(dut, params, seed=SEED, max_cycles=30_000)
    await env.start()
    await env.bring_up()
    env.log.info("an idle refresh is pending for %d cycles, tREFI is %d cycles", idle, params.tREFI // 4)
    refs = env.checker.refs_done
    await run_traffic(env, range(8), 12, seed=831, limit_cycles=25_000, hit_rate=0.8, write_rate=0.4, workers=2)
    problems = []
    stats = env.checker.stats
    env.log.info("%d refreshes, %d fell due while the one before was pending, largest due-to-REF delay %s",
                 env.checker.refs_done - refs, stats["queued_refreshes"], stats["ref_delay_max"])
    if not stats["queued_refreshes"]:
        problems.append("stimulus: no refresh fell due while the one before was pending")

    # Refreshes come every few cycles here, so REF_MAX is not compared, because no quiet moment exists to read it.
    await finish(env, problems, ref_max=False)


@cocotb.test()
async def test_reconfiguration_near_refresh(dut):
    """MRS replays whose drain release is swept across a due cycle, so that each waits for the other in turn."""
    env = await setup(dut, "short_timing", max_cycles=40_000)
    p = env.params
    checker = env.checker
    log = CommandLog(env)
    problems = []
    offsets = range(-24, 12, 3)
    first = {"refresh": 0, "reconfiguration": 0}
    for offset in offsets:
        await env.refresh_quiet()
        await env.drain()
        await env.write_drain_only("MR[1]", p.mr[1])
        checker.arm_reconfig(True)
        due = env.next_refresh_due()
        await env.wait_for_cycle(due + offset)
        since = 4 * env.cycle
        await env.write_reg("CTRL", env.ctrl_value())
        await env.wait_status(regs.STATUS_RESEQ_BUSY, value=0)
        await wait_until(env, lambda: log.of("REF", since=4 * due), p.tREFI // 4, "the refresh")

        # Order the refresh and the replay by their REF and first MRS
        mrs = [clock // 4 for clock, _ in log.of("MRS", since=since)]
        ref = log.of("REF", since=4 * due)[0][0] // 4
        which = "reconfiguration" if mrs and mrs[0] < ref else "refresh"
        first[which] += 1
        env.log.info("release %+d cycles from due cycle %d: MRS in cycles %s to %s, REF %d, %s first",
                     offset, due, mrs[0] if mrs else None, mrs[-1] if mrs else None, ref, which)
        await run_traffic(env, range(8), 3, seed=840 + offset, limit_cycles=10_000)

    env.log.info("order over the sweep %s, %d refreshes waited for a reconfiguration, their PREA up to %s cycles "
                 "after its end", first, checker.stats["refreshes_after_reconfig"], checker.stats.get("reconfig_wait_extra"))
    if not checker.stats["refreshes_after_reconfig"] or not first["refresh"]:
        problems.append(f"stimulus: the sweep did not place each before the other ({first})")
    if checker.stats["reconfig_sequences"] != len(offsets):
        problems.append(f"{checker.stats['reconfig_sequences']} MRS replays for {len(offsets)} releases")
    await finish(env, problems)


# Pin event of the first initialization after which the core reset is asserted
RESET_POINTS = {"handshake": "init_start", "dram_reset": "init_complete", "mrs": "cke_rise", "training": "train_start"}


@cocotb.test()
@cocotb.parametrize(point=list(RESET_POINTS))
async def test_core_reset_during_initialization(dut, point):
    """A core reset at each step of initialization, the DFI reset state, then a full initialization and traffic."""
    params = param_sets.load("short_timing")
    env = Env(dut, params, seed=SEED, max_cycles=40_000)
    await env.start()
    events = []
    env.add_event_listener(lambda cycle, name, phase: events.append(name))
    await env.program()
    await env.write_reg("CTRL", env.ctrl_value(init_start=True))
    await wait_until(env, lambda: RESET_POINTS[point] in events, 20_000, RESET_POINTS[point])
    await ClockCycles(dut.clk, 3)

    # Hold the core in reset and sample the DFI outputs
    problems = []
    env.log.info("core reset after %s, cycle %d", RESET_POINTS[point], env.cycle)
    dut.rst_n.value = 0
    env.in_reset = True
    for _ in range(8):
        await ClockCycles(dut.clk, 1)
        problems += [f"cycle {env.cycle}: {name} out of its reset state" for name in dfi_not_reset(dut)]
    dut.rst_n.value = 1
    env.in_reset = False
    await ClockCycles(dut.clk, 16)

    await env.bring_up(bounds=bound_table(params))
    if env.checker.stats["init_sequences"] != 1:
        problems.append(f"{env.checker.stats['init_sequences']} initializations completed, expected the second only")
    refs = env.checker.refs_done
    await run_traffic(env, range(8), 10, seed=861, limit_cycles=10_000)
    await wait_until(env, lambda: env.checker.refs_done > refs, params.tREFI // 4 + 200, "a refresh")
    await finish(env, problems)
