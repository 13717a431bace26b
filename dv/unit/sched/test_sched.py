"""Scheduler unit tests on bfy_sched."""

import random

import cocotb

from sched_env import NUM_REQ, Access, SchedEnv, load_params

JEDEC = "ddr4_2933_jedec"
CL22 = "ddr4_2933_cl22"
SHORT = "short_timing"


def owned_banks(mask):
    return [bank for bank in range(16) if (mask >> bank) & 1]


def clocks_of(env, req, name):
    return [4 * cycle + phase for cycle, phase, command in env.commands
            if command["cmd"] == name and command.get("req") == req]


def expect_equal(env, what, seen, expected):
    env.log.info(f"sched: {what}: {seen}, expected {expected}")
    if seen != expected:
        env.errors.append(f"{what}: {seen}, expected {expected}")


async def open_rows(env, rows):
    """Open one row per (requestor, bank) with a read, then let every timing run out."""
    start = env.cycle + 2
    for req, bank, row in rows:
        env.add(Access(req, False, bank, row, 0, not_before=start))
    await env.wait_idle(extra=80)


async def initialized_env(dut, params, seed, **options):
    """A testbench on one parameter set, past the DRAM initialization."""
    env = SchedEnv(dut, params, seed=seed, **options)
    await env.start()
    await env.initialize()
    return env


def first_due(env, margin=10):
    """Due cycle of the first refresh, which the setup must end `margin` cycles ahead of."""
    due = env.due_cycle(1)
    if env.cycle > due - margin:
        env.errors.append(f"setup ran into the first due cycle {due}")
    return due


def expect_acts_after_ref(env, reqs, ref):
    for req in reqs:
        act = clocks_of(env, req, "ACT")
        if not act or act[-1] < ref + env.p.tRFC:
            env.errors.append(f"requestor {req} ACT {act}, expected one at or after {ref + env.p.tRFC}")


@cocotb.test()
async def test_r1_row_hit_not_blocked(dut):
    """A waiting WR of requestor 0 (tRCD) must not block the row-hit RD of requestor 1."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=11)
    await open_rows(env, [(1, 4, 0x10)])

    s = env.cycle + 4
    write = env.add(Access(0, True, 0, 0x20, 2, not_before=s))
    read = env.add(Access(1, False, 4, 0x10, 3, not_before=s + 2))
    await env.wait_idle()

    p = params
    act = 4 * (s + 2)
    read_clock = 4 * (s + 4)
    write_clock = max(act + p.tRCD, read_clock + p.tRTW, read_clock + p.tCCD_S, 4 * (s + 4))
    expect_equal(env, "entry cycle of the WR access", write.enter, s)
    expect_equal(env, "requestor 0 ACT", clocks_of(env, 0, "ACT")[-1], act)
    expect_equal(env, "requestor 1 row-hit RD", read.cas_clock, read_clock)
    expect_equal(env, "requestor 0 WR", write.cas_clock, write_clock)
    env.finish()


@cocotb.test()
async def test_faw_four_requestors(dut):
    """Four ACTs of four requestors fill one tFAW window and a fifth waits for it."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=12)
    await env.wait_cycles(20)

    s = env.cycle + 4
    for req in range(5):
        bank = owned_banks(params.part[req])[0]
        env.add(Access(req, False, bank, 0x100 + req, req, not_before=s))
    await env.wait_idle()

    p = params
    acts = [clocks_of(env, req, "ACT")[-1] for req in range(5)]
    for k in range(4):
        expect_equal(env, f"ACT of requestor {k}", acts[k], 4 * (s + 2 + k))
    fifth = max(acts[0] + p.tFAW, acts[3] + p.tRRD_S, acts[0] + p.tRRD_L)
    expect_equal(env, "ACT of requestor 4 after tFAW", acts[4], fifth)
    if acts[3] - acts[0] >= p.tFAW:
        env.errors.append("the four ACTs did not fall inside one tFAW window")
    env.finish()


@cocotb.test()
async def test_turnaround_same_group(dut):
    """RD, WR, RD in bank group 0 from requestors 0 and 4 follow tRTW and tWTR_L."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=13)
    await open_rows(env, [(0, 0, 0x30), (4, 2, 0x40)])

    s = env.cycle + 4
    first = env.add(Access(0, False, 0, 0x30, 5, not_before=s))
    write = env.add(Access(4, True, 2, 0x40, 6, not_before=s))
    second = env.add(Access(0, False, 0, 0x30, 7, not_before=s))
    await env.wait_idle()

    p = params
    read_clock = 4 * (s + 2)
    write_clock = max(read_clock + p.tRTW, read_clock + p.tCCD_L)
    second_clock = max(4 * (s + 2 + 2), write_clock + p.CWL + 4 + p.tWTR_L, write_clock + p.tCCD_L)
    expect_equal(env, "RD of requestor 0", first.cas_clock, read_clock)
    expect_equal(env, "WR of requestor 4 after tRTW", write.cas_clock, write_clock)
    expect_equal(env, "second RD of requestor 0 after tWTR_L", second.cas_clock, second_clock)
    env.finish()


@cocotb.test()
async def test_blocked_oldest_younger_act_pre(dut):
    """An older WR held back by tRTW lets a younger ACT and a younger PRE issue first."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=14)
    await open_rows(env, [(0, 0, 0x50), (3, 12, 0x51), (2, 8, 0x52)])

    s = env.cycle + 4
    read = env.add(Access(3, False, 12, 0x51, 1, not_before=s))
    write = env.add(Access(0, True, 0, 0x50, 2, not_before=s + 1))
    env.add(Access(1, False, 4, 0x53, 3, not_before=s + 2))
    env.add(Access(2, False, 8, 0x54, 4, not_before=s + 2))
    await env.wait_idle()

    p = params
    read_clock = 4 * (s + 2)
    write_clock = max(4 * (s + 3), read_clock + p.tRTW, read_clock + p.tCCD_S)
    act_clock = 4 * (s + 4)
    pre_clock = act_clock + 1
    expect_equal(env, "RD of requestor 3", read.cas_clock, read_clock)
    expect_equal(env, "younger ACT of requestor 1", clocks_of(env, 1, "ACT")[-1], act_clock)
    expect_equal(env, "younger PRE of requestor 2", clocks_of(env, 2, "PRE")[-1], pre_clock)
    expect_equal(env, "older WR of requestor 0", write.cas_clock, write_clock)
    if not (act_clock < write.cas_clock and pre_clock < write.cas_clock):
        env.errors.append("the younger ACT and PRE did not pass the blocked WR")
    env.finish()


@cocotb.test()
async def test_ties_same_entry_clock(dut):
    """Commands with one entry clock go by requestor index, across and within kinds."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=15)
    await open_rows(env, [(1, 4, 0x60), (2, 8, 0x61), (3, 12, 0x62), (4, 2, 0x63)])

    s = env.cycle + 4
    reads = [env.add(Access(req, False, owned_banks(params.part[req])[0], 0x60 + req - 1, req, not_before=s))
             for req in (3, 2, 1)]
    await env.wait_idle(extra=20)
    reads.reverse()
    p = params
    base = 4 * (s + 2)
    for index, access in enumerate(reads):
        expect_equal(env, f"RD of requestor {access.req}", access.cas_clock, base + index * p.tCCD_S)

    s = env.cycle + 4
    read = env.add(Access(4, False, 2, 0x63, 9, not_before=s))
    env.add(Access(5, False, 6, 0x64, 9, not_before=s))
    await env.wait_idle()
    expect_equal(env, "RD of requestor 4 (older by index)", read.cas_clock, 4 * (s + 2))
    expect_equal(env, "ACT of requestor 5 (same entry clock)", clocks_of(env, 5, "ACT")[-1], 4 * (s + 2) + 1)
    env.finish()


@cocotb.test()
async def test_init_and_reseq(dut):
    """Initialization with training, then a mode-register replay while drained."""
    params = load_params(CL22)
    env = await initialized_env(dut, params, seed=16)
    await open_rows(env, [(0, 0, 0x70), (5, 6, 0x71)])

    # replay with a new MR0 value while nothing is held
    changed = params.copy(mr=[params.mr[0] ^ 0x0004] + params.mr[1:])
    mr = 0
    for index in reversed(range(7)):
        mr = (mr << 14) | changed.mr[index]
    env.checker.set_params(changed)
    env.compare_stop = env.cycle
    dut.cfg_mr.value = mr
    await env.wait_cycles(2)
    dut.regs_sched_reseq_mrs.value = 1
    dut.regs_sched_reseq_start.value = 1
    await env.next_cycle()
    dut.regs_sched_reseq_start.value = 0
    await env.wait_cycles(2)
    env.log.info("sched: reconfiguration started")
    while int(dut.sched_regs_reseq_busy.value):
        await env.next_cycle()
    env.log.info(f"sched: reconfiguration done in cycle {env.cycle}")

    # rows are closed after the replay, so the next accesses need ACT
    s = env.cycle + 2
    again = env.add(Access(0, False, 0, 0x70, 1, not_before=s))
    other = env.add(Access(5, True, 6, 0x71, 2, not_before=s))
    await env.wait_idle()
    stats = env.checker.stats
    if stats["reconfig_sequences"] != 1:
        env.errors.append(f"{stats['reconfig_sequences']} reconfiguration MRS sequences seen, expected 1")
    for access in (again, other):
        if access.klass & 1 != 1:
            env.errors.append(f"access {access} after the replay was not classed closed")
    env.finish()


@cocotb.test()
async def test_refresh_closed_write_waits(dut):
    """A refresh falls due while a closed write waits, with a drain read and a reclassified read."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=17, watchdog=4000)
    await open_rows(env, [(0, 0, 0x80), (1, 4, 0x81)])

    due = first_due(env)
    write = env.add(Access(0, True, 0, 0x82, 1, not_before=due - 3))
    drain = env.add(Access(1, False, 4, 0x81, 2, not_before=due - 1))
    late = env.add(Access(1, False, 4, 0x81, 3, not_before=due - 1))
    await env.wait_idle()

    p = params
    ref = env.refs[0] if env.refs else None
    prea = [4 * cycle + phase for cycle, phase, command in env.commands if command["cmd"] == "PREA"]
    env.log.info(f"sched: due cycle {due}, PREA clocks {prea}, REF clocks {env.refs}")
    if ref is None or not prea:
        env.errors.append("no refresh seen")
    else:
        if not (4 * due <= drain.cas_clock < prea[0]):
            env.errors.append(f"drain RD at {drain.cas_clock}, expected after due and before PREA {prea[0]}")
        for name, req in (("WR access ACT", 0), ("reclassified access ACT", 1)):
            act = clocks_of(env, req, "ACT")[-1]
            if act < ref + p.tRFC:
                env.errors.append(f"{name} at {act}, before REF + tRFC {ref + p.tRFC}")
        if late.start != drain.cas_clock // 4:
            env.errors.append(f"late access started in {late.start}, drain RD in cycle {drain.cas_clock // 4}")
    expect_equal(env, "class of the waiting write", write.klass, 3)
    expect_equal(env, "class of the drain read", drain.klass, 0)
    expect_equal(env, "class of the read started after the due cycle", late.klass, 1)
    env.finish()


def random_traffic(env, params, count, seed, hit_rate=0.5, write_rate=0.2, start=0):
    rng = random.Random(seed)
    last_row = {}
    for req in range(NUM_REQ):
        banks = owned_banks(params.part[req])
        at = start + rng.randint(0, 20)
        for index in range(count):
            bank = rng.choice(banks)
            if bank in last_row and rng.random() < hit_rate:
                row = last_row[bank]
            else:
                row = rng.randrange(1 << 16)
            last_row[bank] = row
            env.add(Access(req, rng.random() < write_rate, bank, row, rng.randrange(128),
                           not_before=at, buf_idx=index % 8))
            at += rng.choice([0, 0, 1, 2, 5, 20])


async def run_random(dut, name, seed, count=60, **options):
    params = load_params(name)
    env = await initialized_env(dut, params, seed, watchdog=30000, **options)
    random_traffic(env, params, count, seed, start=env.cycle + 2)
    await env.wait_idle()
    env.log.info(f"sched: {sum(len(done) for done in env.done)} accesses done by cycle {env.cycle}")
    env.finish()


@cocotb.test()
async def test_random_jedec(dut):
    """Random traffic on the DDR4-2933 reset values."""
    await run_random(dut, JEDEC, seed=101)


@cocotb.test()
async def test_random_cl22(dut):
    """Random traffic on DDR4-2933 at CL 22, CWL 18 and tRFC 880."""
    await run_random(dut, CL22, seed=102)


@cocotb.test()
async def test_random_short(dut):
    """Random traffic on the shortened set, many refreshes."""
    await run_random(dut, SHORT, seed=103, count=120)


@cocotb.test()
async def test_random_short_model_refresh(dut):
    """Random traffic on the shortened set, compared with the reference model across refreshes."""
    await run_random(dut, SHORT, seed=105, count=120, model_until_refresh=False)


@cocotb.test()
async def test_row_command_in_due_cycle(dut):
    """A PRE whose entry clock falls in the due cycle is withdrawn, so no PRE is on DFI then."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=18, watchdog=4000)
    await open_rows(env, [(0, 0, 0x90)])

    due = env.due_cycle(1)
    write = env.add(Access(0, True, 0, 0x91, 1, not_before=due - 2))
    await env.wait_idle()

    pres = [clock for clock in clocks_of(env, 0, "PRE") if clock >= 4 * due]
    env.log.info(f"sched: due cycle {due}, PRE clocks of requestor 0 from the due cycle {pres}, "
                 f"REF clocks {env.refs}")
    if pres and env.refs and pres[0] < env.refs[0]:
        env.errors.append(f"PRE on DFI at clock {pres[0]}, in or after due cycle {due} and before REF")
    expect_equal(env, "class of the write", write.klass, 3)
    env.finish()


def commands_named(env, names, first_cycle, last_cycle):
    return [(cycle, phase, command["cmd"], command.get("req")) for cycle, phase, command in env.commands
            if first_cycle <= cycle <= last_cycle and command["cmd"] in names]


def check_refresh_placement(env, due):
    """PREA, REF and the first ACTs of the first refresh against the refresh rules.

    No PRE or ACT is on DFI from the due cycle D until the REF. PREA is at phase 0
    of the first cycle c >= max(D + 2, L + 2) at which tRAS, tRTP and write
    recovery allow a PRE to every bank, L being the cycle of the last RD or WR
    before it. REF is at the first phase-0 clock at or after PREA + tRP, and every
    later ACT is at or after REF + tRFC and enters no earlier than 4 (R + 2).
    """
    p = env.p
    prea = [(cycle, phase) for cycle, phase, command in env.commands
            if command["cmd"] == "PREA" and cycle >= due]
    if not prea or not env.refs:
        env.errors.append(f"no PREA or REF after due cycle {due}")
        return None
    prea_cycle, prea_phase = prea[0]
    ref = env.refs[0]
    ref_cycle = ref // 4

    rows = commands_named(env, ("ACT", "PRE"), due, ref_cycle)
    env.log.info(f"sched: PRE and ACT on DFI from due cycle {due} to REF cycle {ref_cycle}: {rows}")
    if rows:
        env.errors.append(f"PRE or ACT on DFI between due cycle {due} and REF cycle {ref_cycle}: {rows}")

    columns = commands_named(env, ("RD", "WR"), due, prea_cycle - 1)
    last_column = max((cycle for cycle, _, _, _ in columns), default=None)
    first = due + 2 if last_column is None else max(due + 2, last_column + 2)
    earliest = 0
    for cycle, phase, command in env.commands:
        if cycle >= prea_cycle:
            break
        clock = 4 * cycle + phase
        if command["cmd"] == "ACT":
            earliest = max(earliest, clock + p.tRAS)
        elif command["cmd"] == "RD":
            earliest = max(earliest, clock + p.tRTP)
        elif command["cmd"] == "WR":
            earliest = max(earliest, clock + p.CWL + 4 + p.tWR)
    expect_prea = max(first, -(-earliest // 4))
    expect_equal(env, f"PREA (due {due}, last drain RD or WR in cycle {last_column})",
                 4 * prea_cycle + prea_phase, 4 * expect_prea)
    expect_equal(env, "REF", ref, -(-(4 * prea_cycle + p.tRP) // 4) * 4)

    for cycle, phase, name, req in commands_named(env, ("ACT",), ref_cycle, env.cycle):
        clock = 4 * cycle + phase
        if clock < ref + p.tRFC or cycle < ref_cycle + 2:
            env.errors.append(f"ACT of requestor {req} at clock {clock}, REF at {ref}, tRFC {p.tRFC}")
    return prea_cycle, ref


@cocotb.test()
async def test_no_row_command_from_due_cycle(dut):
    """PRE and ACT around the due cycle D: entered for D - 1 they issue, held or entering for D they go."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=19, watchdog=4000)
    await open_rows(env, [(0, 0, 0xA0), (4, 2, 0xA4), (1, 4, 0xA1)])

    due = first_due(env)

    # Requestors 0 and 4 have PREs and 5 and 6 ACTs with entry clocks in cycle D - 1.
    # One of each kind issues there, the other waits into D - 1 and is withdrawn.
    # Requestor 1 has a PRE whose entry clock falls in cycle D, so it never enters.
    env.add(Access(0, True, 0, 0xB0, 1, not_before=due - 3))
    env.add(Access(4, False, 2, 0xB4, 2, not_before=due - 3))
    drain = env.add(Access(5, False, 6, 0xB5, 3, not_before=due - 3))
    env.add(Access(6, False, 10, 0xB6, 4, not_before=due - 3))
    env.add(Access(1, False, 4, 0xB1, 5, not_before=due - 2))
    await env.wait_idle(extra=20)

    expect_equal(env, "PRE of requestor 0", clocks_of(env, 0, "PRE"), [4 * (due - 1)])
    expect_equal(env, "ACT of requestor 5", clocks_of(env, 5, "ACT"), [4 * (due - 1) + 1])
    expect_equal(env, "PREs of requestor 4 (withdrawn, bank idle after the refresh)",
                 clocks_of(env, 4, "PRE"), [])
    expect_equal(env, "PREs of requestor 1 (never entered)", clocks_of(env, 1, "PRE"), [])
    expect_equal(env, "drain RD of requestor 5", drain.cas_clock, 4 * (due + 1))
    placement = check_refresh_placement(env, due)
    if placement is not None:
        prea_cycle, ref = placement
        expect_equal(env, "PREA cycle", prea_cycle, due + 3)
        expect_acts_after_ref(env, (0, 4, 6, 1), ref)
    env.finish()


@cocotb.test()
async def test_due_meets_entry(dut):
    """Entries in the cycle before the due cycle and in it: row command dropped, RD kept, start decides."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=20, watchdog=4000)
    await open_rows(env, [(0, 0, 0xC0), (1, 4, 0xC1), (2, 8, 0xC2), (3, 12, 0xC3)])

    due = first_due(env)

    # Requestors 0 and 1 start in D - 2, so their first commands enter in D - 1,
    # the cycle of the early due pulse. Requestor 2 starts in D - 1 and
    # requestor 3 in D, on either side of the due cycle.
    missed = env.add(Access(0, False, 0, 0xD0, 1, not_before=due - 2))
    hit = env.add(Access(1, False, 4, 0xC1, 2, not_before=due - 2))
    before = env.add(Access(2, False, 8, 0xC2, 3, not_before=due - 1))
    after = env.add(Access(3, False, 12, 0xC3, 4, not_before=due))
    await env.wait_idle(extra=20)

    expect_equal(env, "PREs of requestor 0 (entry dropped, bank idle after the refresh)",
                 clocks_of(env, 0, "PRE"), [])
    expect_equal(env, "RD of requestor 1 entered in D - 1", hit.cas_clock, 4 * due)
    expect_equal(env, "RD of requestor 2 started in D - 1", before.cas_clock, 4 * (due + 1))
    expect_equal(env, "start of requestor 2", before.start, due - 1)
    expect_equal(env, "start of requestor 3", after.start, due)
    expect_equal(env, "class of requestor 0", missed.klass, 1)
    expect_equal(env, "class of requestor 1", hit.klass, 0)
    expect_equal(env, "class of requestor 2", before.klass, 0)
    expect_equal(env, "class of requestor 3 (started in the due cycle)", after.klass, 1)
    placement = check_refresh_placement(env, due)
    if placement is not None:
        prea_cycle, ref = placement
        expect_equal(env, "PREA cycle", prea_cycle, due + 3)
        expect_acts_after_ref(env, (3,), ref)
    env.finish()


@cocotb.test()
async def test_back_to_back_writes(dut):
    """The second of two row-hit writes of one requestor enters two cycles after the first WR."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=21)
    await open_rows(env, [(0, 0, 0xE0)])

    s = env.cycle + 4
    first = env.add(Access(0, True, 0, 0xE0, 1, not_before=s, buf_idx=1))
    second = env.add(Access(0, True, 0, 0xE0, 2, not_before=s, buf_idx=2))
    await env.wait_idle()

    # The first WR is on DFI in cycle W = s + 2, and the second enters at
    # 4 (W + 2), which also meets tCCD_L.
    w = s + 2
    expect_equal(env, "first WR", first.cas_clock, 4 * w)
    expect_equal(env, "second WR", second.cas_clock, 4 * (w + 2))
    env.finish()


@cocotb.test()
async def test_acts_entering_for_due_cycle(dut):
    """Two ACTs to idle banks enter in D - 1 with entry clocks in D and wait for the REF."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=22, watchdog=4000)

    due = first_due(env)

    # Both accesses start in D - 2, so both ACTs enter in D - 1, when the early
    # due notice withdraws them, and neither reaches DFI in the due cycle.
    first = env.add(Access(0, False, 0, 0x120, 1, not_before=due - 2))
    second = env.add(Access(1, False, 4, 0x124, 2, not_before=due - 2))
    await env.wait_idle(extra=20)

    p = params
    expect_equal(env, "start of requestor 0", first.start, due - 2)
    expect_equal(env, "start of requestor 1", second.start, due - 2)
    placement = check_refresh_placement(env, due)
    if placement is not None:
        prea_cycle, ref = placement
        expect_equal(env, "PREA cycle", prea_cycle, due + 2)
        entry = max(4 * (ref // 4 + 2), ref + p.tRFC)
        expect_equal(env, "ACTs of requestor 0", clocks_of(env, 0, "ACT"), [entry])
        expect_equal(env, "ACTs of requestor 1", clocks_of(env, 1, "ACT"), [entry + p.tRRD_S])
    env.finish()


@cocotb.test()
async def test_queued_refresh_waits_rfc(dut):
    """With tREFI short, refresh 2 falls due between PREA and REF of refresh 1 and its PREA waits tRFC."""
    # tRP of 40 holds each REF 10 cycles after its PREA, and tREFI of 36 puts
    # the second due 9 cycles after the first, inside that wait. The backlog
    # grows by 3 cycles a refresh, so no second refresh is held before the
    # fourth falls due, after this test ends.
    params = load_params(SHORT).copy(tREFI=36, tRP=40, tRFC=8)
    env = SchedEnv(dut, params, seed=23, watchdog=4000)

    # Every refresh is late by design here, so the due-to-REF delay is checked
    # against the REF_LIMIT reset value instead of tREFI / 4.
    env.checker.ref_limit_cyc = 0xFFFF
    await env.start()
    await env.initialize()

    p = params
    first_due = env.due_cycle(1)
    second_due = env.due_cycle(2)
    while len(env.refs) < 2 and env.cycle < first_due + 40:
        await env.next_cycle()
    await env.wait_cycles(4)

    prea = [4 * cycle + phase for cycle, phase, command in env.commands if command["cmd"] == "PREA"]
    env.log.info(f"sched: due cycles {first_due} and {second_due}, PREA clocks {prea}, REF clocks {env.refs}")
    if len(prea) < 2 or len(env.refs) < 2:
        env.errors.append(f"expected two refreshes, PREA clocks {prea}, REF clocks {env.refs}")
    else:
        first_ref = env.refs[0]
        expect_equal(env, "first PREA", prea[0], 4 * (first_due + 2))
        expect_equal(env, "first REF", first_ref, 4 * (first_due + 2) + 4 * -(-p.tRP // 4))
        if not prea[0] < 4 * second_due <= first_ref - 4:
            env.errors.append(f"second due cycle {second_due} not between the first PREA {prea[0]} "
                              f"and the first REF {first_ref}")
        if prea[1] < first_ref + p.tRFC or prea[1] < 4 * (second_due + 2):
            env.errors.append(f"second PREA at {prea[1]}, before the first REF + tRFC {first_ref + p.tRFC} "
                              f"or its due cycle + 2 ({second_due + 2})")
        second_prea = max(4 * (second_due + 2), 4 * -(-(first_ref + p.tRFC) // 4))
        expect_equal(env, "second PREA", prea[1], second_prea)
        expect_equal(env, "second REF", env.refs[1], second_prea + 4 * -(-p.tRP // 4))
        inside = [(cycle, phase, command["cmd"]) for cycle, phase, command in env.commands
                  if first_ref < 4 * cycle + phase < first_ref + p.tRFC]
        expect_equal(env, "commands within tRFC of the first REF", inside, [])
    env.finish()


@cocotb.test()
async def test_row_hit_stream_across_refresh(dut):
    """A stream of row-hit reads meets a refresh: only pre-due reads drain, later ones reopen the row."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=24, watchdog=4000)
    await open_rows(env, [(0, 0, 0x130)])

    due = first_due(env, margin=20)

    # Each read starts in the cycle of the previous RD, so the stream has a read
    # in flight whenever the refresh falls due.
    reads = [env.add(Access(0, False, 0, 0x130, index, not_before=due - 12)) for index in range(12)]
    await env.wait_idle(extra=20)

    p = params
    placement = check_refresh_placement(env, due)
    if placement is not None:
        prea_cycle, ref = placement
        drained = [access for access in reads if 4 * due <= access.cas_clock < ref]
        env.log.info(f"sched: reads on DFI from the due cycle to the REF: {drained}")
        late = [access for access in drained if access.start >= due]
        expect_equal(env, "reads on DFI before the REF that started from the due cycle on", late, [])
        after = [access for access in reads if access.start >= due]
        if not after:
            env.errors.append("no read of the stream started from the due cycle on")
        else:
            acts = [clock for clock in clocks_of(env, 0, "ACT") if clock > ref]
            expect_equal(env, "ACTs after the REF", acts, [ref + p.tRFC])
            for access in after:
                if 4 * access.start < ref + p.tRFC and access.klass & 1 != 1:
                    env.errors.append(f"access {access} started while the refresh was pending, not closed")
                if not acts or access.cas_clock < acts[0] + p.tRCD:
                    env.errors.append(f"access {access} read before its row was opened again after REF {ref}")
    env.finish()


@cocotb.test()
async def test_wtr_l_across_other_group_write(dut):
    """A WR to the other group between a WR and a RD of one group does not hide tWTR_L."""
    params = load_params(JEDEC)
    env = await initialized_env(dut, params, seed=25)
    await open_rows(env, [(0, 0, 0x140), (1, 4, 0x141), (4, 2, 0x142)])

    # Equal entry clocks order the three by requestor index: WR to group 0, WR to
    # group 1 one cycle later, then the RD to group 0.
    s = env.cycle + 4
    write = env.add(Access(0, True, 0, 0x140, 1, not_before=s))
    other = env.add(Access(1, True, 4, 0x141, 2, not_before=s))
    read = env.add(Access(4, False, 2, 0x142, 3, not_before=s))
    await env.wait_idle()

    p = params
    w = 4 * (s + 2)
    read_clock = max(w + p.CWL + 4 + p.tWTR_L, w + 4 + p.CWL + 4 + p.tWTR_S, w + p.tCCD_L, w + 4 + p.tCCD_S)
    expect_equal(env, "WR of requestor 0 to group 0", write.cas_clock, w)
    expect_equal(env, "WR of requestor 1 to group 1", other.cas_clock, w + 4)
    expect_equal(env, "RD of requestor 4 to group 0 after tWTR_L", read.cas_clock, read_clock)
    if read.cas_clock is not None and read.cas_clock < w + p.CWL + 4 + p.tWTR_L:
        env.errors.append(f"RD at {read.cas_clock} inside tWTR_L of the WR at {w}")
    env.finish()


@cocotb.test()
async def test_pre_at_entry_phase(dut):
    """A PRE whose entry clock is phase 2 of its cycle issues at that phase, not earlier."""
    params = load_params(SHORT)
    env = await initialized_env(dut, params, seed=26)
    await open_rows(env, [(0, 0, 0x150), (1, 4, 0x151)])

    # The RD of requestor 1 holds the WR of requestor 0 to phase 3 by tRTW. Write
    # recovery then puts the PRE of the next access, a row miss, at phase 2.
    s = env.cycle + 4
    read = env.add(Access(1, False, 4, 0x151, 1, not_before=s))
    write = env.add(Access(0, True, 0, 0x150, 2, not_before=s + 1))
    miss = env.add(Access(0, False, 0, 0x152, 3, not_before=s + 1))
    await env.wait_idle()

    p = params
    read_clock = 4 * (s + 2)
    write_clock = max(4 * (s + 3), read_clock + p.tRTW, read_clock + p.tCCD_S)
    pre_clock = max(4 * (write_clock // 4 + 2), write_clock + p.CWL + 4 + p.tWR)
    expect_equal(env, "RD of requestor 1", read.cas_clock, read_clock)
    expect_equal(env, "WR of requestor 0", write.cas_clock, write_clock)
    expect_equal(env, "phases of the WR and the PRE", (write_clock % 4, pre_clock % 4), (3, 2))
    expect_equal(env, "PRE of requestor 0", clocks_of(env, 0, "PRE"), [pre_clock])
    expect_equal(env, "start of the row miss", miss.start, write_clock // 4)
    env.finish()
