"""DFI checker against legal and deliberately faulty command streams"""

import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from env import params as param_sets  # noqa: E402
from env.dfi import decode, encode  # noqa: E402
from env.dfi_checker import DfiChecker  # noqa: E402

SETS = param_sets.ALL_SETS
INIT_DELAY = 5
TRAIN_DELAY = 40


def phase0(clock):
    return -(-clock // 4) * 4


def command(name, bank=0, row=0, col=0, mr=0, value=0, req=None):
    fields = {"cmd": name, "bank": bank, "row": row, "col": col, "mr": mr, "value": value}
    decoded = decode(*encode(fields))
    if req is not None:
        decoded["req"] = req
    return decoded


class Stream:
    """Legal initialization followed by a list of commands at chosen clocks"""

    def __init__(self, p, start=10, train_en=True):
        self.p = p
        self.train_en = train_en
        self.events = []
        self.commands = []
        self.init_start = start
        self.init_complete = start + INIT_DELAY
        self.reset_rise = self.init_complete + 1 + p.T_RESET_CYC
        self.cke_rise = self.reset_rise + p.T_CKE_CYC
        self.mrs_clocks = []
        clock = phase0(4 * self.cke_rise + p.tXPR)
        for m in (3, 6, 5, 4, 2, 1, 0):
            self.mrs_clocks.append((clock, m))
            clock = phase0(clock + p.tMRD)
        self.zqcl = phase0(self.mrs_clocks[-1][0] + p.tMOD)
        ready = max(self.zqcl + p.tZQinit, self.mrs_clocks[-1][0] + p.tDLLK)
        self.train_start = -(-ready // 4)
        self.train_done = self.train_start + TRAIN_DELAY
        self.t0 = self.train_done + 1 if train_en else self.train_start
        self.base = 4 * (self.t0 + 2)

    def build_init(self, mr_order=None, mr_values=None, reset_rise=None, cke_rise=None, mrs_shift=None, zq_shift=0, train_start=None):
        p = self.p
        self.events = [
            (self.init_start, "init_start", 0),
            (self.init_complete, "init_complete", 0),
            (reset_rise if reset_rise is not None else self.reset_rise, "reset_n_rise", 0),
            (cke_rise if cke_rise is not None else self.cke_rise, "cke_rise", 0),
        ]
        if self.train_en:
            self.events += [
                (train_start if train_start is not None else self.train_start, "train_start", 0),
                (self.train_done, "train_done", 0),
            ]
        order = mr_order or [m for _, m in self.mrs_clocks]
        values = dict(enumerate(p.mr))
        values.update(mr_values or {})
        commands = []
        for index, ((clock, _), m) in enumerate(zip(self.mrs_clocks, order)):
            if mrs_shift and index == mrs_shift[0]:
                clock += mrs_shift[1]
            commands.append((clock, command("MRS", mr=m, value=values[m])))
        commands.append((self.zqcl + zq_shift, command("ZQCL")))
        self.commands = commands
        return self

    def add(self, offset, cmd):
        self.commands.append((self.base + offset, cmd))
        return self

    def event(self, cycle, name):
        self.events.append((cycle, name, 0))
        return self

    def run(self, checker=None, part=None, finish=None, ref_limit=None, arbitration=False):
        # Most streams here place commands at arbitrary clocks, so the arbiter's rules are off unless asked for.
        checker = checker or DfiChecker(self.p, part=part, train_en=self.train_en, ref_limit_cyc=ref_limit,
                                        check_arbitration=arbitration)
        items = [(cycle * 4, 0, name, phase) for cycle, name, phase in self.events]
        items += [(clock, 1, cmd, None) for clock, cmd in self.commands]
        for clock, kind, what, phase in sorted(items, key=lambda item: (item[0], item[1])):
            if kind == 0 and callable(what):
                what(checker)
            elif kind == 0:
                checker.event(clock // 4, what, phase)
            else:
                checker.feed(clock // 4, clock % 4, what)
        if finish is not None:
            checker.finish(finish)
        return checker


def legal(p):
    return Stream(p).build_init()


def expect_clean(checker):
    assert checker.error_count == 0, checker.report()


def expect_fault(checker, keyword):
    assert checker.error_count > 0, f"fault not caught, expected '{keyword}'"
    assert any(keyword in text for text in checker.errors), checker.report()


# Scenarios: name -> function(p, shift) returning a stream, and the keyword of the fault.
# shift 0 places the last command exactly at its limit, shift -1 one clock early.


def s_trcd(p, shift):
    return legal(p).add(0, command("ACT", 0, row=7)).add(p.tRCD + shift, command("RD", 0, col=8))


def s_trp(p, shift):
    return (legal(p).add(0, command("ACT", 0, row=7)).add(p.tRAS, command("PRE", 0))
            .add(max(p.tRAS + p.tRP, p.tRC) + shift, command("ACT", 0, row=8)))


def s_tras(p, shift):
    return legal(p).add(0, command("ACT", 0, row=7)).add(p.tRAS + shift, command("PRE", 0))


def s_trc(p, shift):
    return (legal(p).add(0, command("ACT", 0, row=7)).add(p.tRAS, command("PRE", 0))
            .add(p.tRC + shift, command("ACT", 0, row=8)))


def s_trrd_s(p, shift):
    return legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_S + shift, command("ACT", 4, row=1))


def s_trrd_l(p, shift):
    return legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_L + shift, command("ACT", 1, row=1))


def s_tfaw(p, shift):
    stream = legal(p)
    gap = p.tRRD_S
    for index, bank in enumerate((0, 4, 8, 12)):
        stream.add(index * gap, command("ACT", bank, row=3))
    return stream.add(max(p.tFAW, 3 * gap + p.tRRD_S, p.tRRD_L) + shift, command("ACT", 1, row=3))


def s_tccd_s(p, shift):
    t = p.tRRD_S + p.tRCD
    return (legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_S, command("ACT", 4, row=1))
            .add(t, command("RD", 0)).add(t + p.tCCD_S + shift, command("RD", 4)))


def s_tccd_l(p, shift):
    t = p.tRRD_L + p.tRCD
    return (legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_L, command("ACT", 1, row=1))
            .add(t, command("RD", 0)).add(t + p.tCCD_L + shift, command("RD", 1)))


def s_twtr_s(p, shift):
    t = p.tRRD_S + p.tRCD
    return (legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_S, command("ACT", 4, row=1))
            .add(t, command("WR", 0)).add(t + p.CWL + 4 + p.tWTR_S + shift, command("RD", 4)))


def s_twtr_l(p, shift):
    t = p.tRRD_L + p.tRCD
    return (legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_L, command("ACT", 1, row=1))
            .add(t, command("WR", 0)).add(t + p.CWL + 4 + p.tWTR_L + shift, command("RD", 1)))


def s_trtw(p, shift):
    t = p.tRRD_S + p.tRCD
    return (legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_S, command("ACT", 4, row=1))
            .add(t, command("RD", 0)).add(t + max(p.tRTW, p.tCCD_S) + shift, command("WR", 4)))


def s_trtp(p, shift):
    rd = max(p.tRCD, p.tRAS - p.tRTP + 5)
    return (legal(p).add(0, command("ACT", 0, row=1)).add(rd, command("RD", 0))
            .add(rd + p.tRTP + shift, command("PRE", 0)))


def s_twr(p, shift):
    return (legal(p).add(0, command("ACT", 0, row=1)).add(p.tRCD, command("WR", 0))
            .add(p.tRCD + p.CWL + 4 + p.tWR + shift, command("PRE", 0)))


def s_trfc(p, shift):
    stream = legal(p)
    prea = 4 * (-(-(4 * stream.t0 + p.tREFI) // 4) + 2) - stream.base
    ref = phase0(stream.base + prea + p.tRP) - stream.base
    return stream.add(prea, command("PREA")).add(ref, command("REF")).add(ref + p.tRFC + shift, command("ACT", 0, row=1))


SCENARIOS = {
    "tRCD": (s_trcd, "tRCD"),
    "tRP": (s_trp, "tRP"),
    "tRAS": (s_tras, "tRAS"),
    "tRRD_S": (s_trrd_s, "tRRD_S"),
    "tRRD_L": (s_trrd_l, "tRRD_L"),
    "tFAW": (s_tfaw, "tFAW"),
    "tCCD_S": (s_tccd_s, "tCCD_S"),
    "tCCD_L": (s_tccd_l, "tCCD_L"),
    "tWTR_S": (s_twtr_s, "tWTR_S"),
    "tWTR_L": (s_twtr_l, "tWTR_L"),
    "tRTW": (s_trtw, "tRTW"),
    "tRTP": (s_trtp, "tRTP"),
    "tWR": (s_twr, "tWR"),
    "tRFC": (s_trfc, "tRFC"),
}


@pytest.mark.parametrize("set_name", SETS)
def test_legal_init_is_clean(set_name):
    p = param_sets.load(set_name)
    checker = legal(p).run()
    expect_clean(checker)
    assert checker.stats["init_sequences"] == 1
    print(checker.report())


@pytest.mark.parametrize("set_name", SETS)
@pytest.mark.parametrize("rule", sorted(SCENARIOS))
def test_timing_rule(set_name, rule):
    p = param_sets.load(set_name)
    build, keyword = SCENARIOS[rule]
    print(f"{set_name} {rule}: at the limit")
    expect_clean(build(p, 0).run())
    print(f"{set_name} {rule}: one clock early")
    expect_fault(build(p, -1).run(), keyword)


@pytest.mark.parametrize("set_name", SETS)
def test_trc_alone(set_name):
    p = param_sets.load(set_name)
    p = p.copy(tRC=p.tRAS + p.tRP + 5)
    expect_clean(s_trc(p, 0).run())
    expect_fault(s_trc(p, -1).run(), "tRC")


def test_one_command_per_clock():
    p = param_sets.load("short_timing")
    expect_fault(legal(p).add(0, command("ACT", 0, row=1)).add(0, command("ACT", 4, row=1)).run(), "second command")


def test_unowned_bank_and_wrong_requestor():
    p = param_sets.load("short_timing")
    part = list(p.part)
    part[7] = 0
    expect_fault(legal(p).add(0, command("ACT", 15, row=1)).run(part=part), "no requestor")
    expect_fault(legal(p).add(0, command("ACT", 0, row=1, req=1)).run(), "owner is 0")
    expect_clean(legal(p).add(0, command("ACT", 0, row=1, req=0)).run())


def test_overlapping_partition_is_flagged():
    p = param_sets.load("short_timing")
    part = list(p.part)
    part[1] |= 0x1
    expect_fault(legal(p).add(0, command("ACT", 0, row=1)).run(part=part), "several requestors")


def test_bank_state_faults():
    p = param_sets.load("short_timing")
    expect_fault(legal(p).add(0, command("RD", 0)).run(), "idle bank")
    expect_fault(legal(p).add(0, command("ACT", 0, row=1)).add(p.tRC + 4, command("ACT", 0, row=2)).run(), "holds row")
    expect_fault(legal(p).add(0, command("PRE", 3)).run(), "PRE to idle bank")


def test_bad_encoding():
    p = param_sets.load("short_timing")
    rd = command("RD", 0)
    rd["error"] = "A10 (auto precharge) set"
    expect_fault(legal(p).add(0, command("ACT", 0, row=1)).add(p.tRCD, rd).run(), "bad encoding")
    assert decode(1, (0b101 << 14) | (1 << 10) | (1 << 12), 0, 0)["error"]
    assert decode(1, 0b111 << 14, 0, 0)["cmd"] == "BAD"


@pytest.mark.parametrize("set_name", SETS)
def test_init_faults(set_name):
    p = param_sets.load(set_name)
    base = Stream(p)
    expect_fault(Stream(p).build_init(reset_rise=base.reset_rise - 1).run(), "dfi_reset_n rose")
    expect_fault(Stream(p).build_init(cke_rise=base.cke_rise + 1, reset_rise=base.reset_rise).run(), "dfi_cke rose")
    expect_fault(Stream(p).build_init(mr_order=[3, 5, 6, 4, 2, 1, 0]).run(), "expected MR6")
    expect_fault(Stream(p).build_init(mr_values={1: p.mr[1] ^ 0x2}).run(), "MR1 value")
    expect_fault(Stream(p).build_init(mrs_shift=(0, -4)).run(), "initialization MRS")
    expect_fault(Stream(p).build_init(mrs_shift=(3, -4)).run(), "initialization MRS")
    expect_fault(Stream(p).build_init(zq_shift=-4).run(), "initialization ZQCL")
    expect_fault(Stream(p).build_init(train_start=base.train_start - 1).run(), "tZQinit")


def test_tdllk_before_first_read():
    p = param_sets.load("short_timing")
    slow = p.copy(tDLLK=p.tZQinit + 400)
    print("initialization timed for the longer tDLLK")
    stream = Stream(slow).build_init().add(0, command("ACT", 0, row=1)).add(slow.tRCD, command("RD", 0))
    expect_clean(stream.run())
    print("initialization timed for the shorter tDLLK")
    stream = Stream(p).build_init().add(0, command("ACT", 0, row=1)).add(p.tRCD, command("RD", 0))
    checker = stream.run(checker=DfiChecker(slow))
    expect_fault(checker, "tDLLK")
    assert any("RD bank 0 after DLL reset + tDLLK" in text for text in checker.errors), checker.report()


def test_command_before_init_and_off_phase_maintenance():
    p = param_sets.load("short_timing")
    checker = DfiChecker(p)
    checker.feed(5, 0, command("ACT", 0, row=1))
    assert any("before the CKE rise" in text for text in checker.errors)
    expect_fault(legal(p).add(1, command("PREA")).run(), "not at phase 0")


def test_refresh_schedule():
    p = param_sets.load("short_timing")
    stream = legal(p)
    due = -(-(4 * stream.t0 + p.tREFI) // 4)
    prea = 4 * (due + 2) - stream.base
    ref = phase0(stream.base + prea + p.tRP) - stream.base

    print("refresh at its due cycle")
    checker = legal(p).add(prea, command("PREA")).add(ref, command("REF")).run(finish=due + 100)
    expect_clean(checker)
    assert checker.stats["refreshes"] == 1

    print("refresh never issued")
    expect_fault(legal(p).run(finish=due + p.tREFI // 4 + 10), "not issued")

    print("refresh ahead of its due cycle")
    expect_fault(legal(p).add(prea - 40, command("PREA")).add(ref - 40, command("REF")).run(), "before its due cycle")

    print("refresh beyond the due-to-REF limit")
    expect_fault(legal(p).add(prea + 200, command("PREA")).add(ref + 200, command("REF")).run(ref_limit=20), "limit")

    print("ACT while the refresh is pending")
    stream = legal(p).add(prea - 16, command("ACT", 0, row=1))
    expect_fault(stream.add(prea - 8 + 3 * p.tRRD_S * 4, command("ACT", 4, row=1)).run(), "pending")

    print("REF not tRP after PREA")
    expect_fault(legal(p).add(prea, command("PREA")).add(ref + 4, command("REF")).run(), "PREA + tRP")


def test_reconfiguration_sequence():
    p = param_sets.load("short_timing")
    order = (3, 5, 4, 2, 1, 0)

    def run(values):
        stream = legal(p).add(0, command("PREA"))
        clock = phase0(p.tRP)
        for m in order:
            stream.add(clock, command("MRS", mr=m, value=values.get(m, p.mr[m])))
            clock = phase0(clock + p.tMRD)
        return stream.run()

    expect_clean(run({0: p.mr[0] & ~0x100}))
    expect_fault(run({}), "reconfiguration MRS MR0")
    expect_fault(legal(p).add(0, command("MRS", mr=1, value=p.mr[1])).run(), "starts with PREA")
    expect_fault(legal(p).add(0, command("ZQCL")).run(), "ZQCL outside")


@pytest.mark.parametrize("set_name", SETS)
def test_init_without_training(set_name):
    p = param_sets.load(set_name)
    print(f"{set_name}: initialization without training, T0 at the end of the tZQinit and tDLLK waits")
    checker = Stream(p, train_en=False).build_init().run()
    expect_clean(checker)
    assert checker.stats["init_sequences"] == 1
    assert checker.t0_low == checker.t0_high == Stream(p, train_en=False).t0

    print(f"{set_name}: STATUS.INIT_DONE reported at T0 and one cycle late")
    stream = Stream(p, train_en=False).build_init()
    expect_clean(stream.event(stream.t0, "init_done").run())
    stream = Stream(p, train_en=False).build_init()
    expect_fault(stream.event(stream.t0 + 1, "init_done").run(), "T0 is cycle")

    print(f"{set_name}: a command in the cycle before T0")
    stream = Stream(p, train_en=False).build_init()
    stream.commands.append((4 * stream.t0 - 4, command("ACT", 0, row=1)))
    expect_fault(stream.run(), "before initialization was done")

    print(f"{set_name}: a second ZQCL after T0")
    expect_fault(Stream(p, train_en=False).build_init().add(0, command("ZQCL")).run(), "ZQCL outside")


@pytest.mark.parametrize("set_name", SETS)
def test_t0_after_training(set_name):
    p = param_sets.load(set_name)
    stream = legal(p)
    checker = stream.run()
    assert checker.t0_low == checker.t0_high == stream.train_done + 1

    print(f"{set_name}: STATUS.INIT_DONE reported one cycle after T0")
    stream = legal(p)
    expect_fault(stream.event(stream.t0 + 1, "init_done").run(), "T0 is cycle")


@pytest.mark.parametrize("set_name", SETS)
@pytest.mark.parametrize("train_en", [True, False])
@pytest.mark.parametrize("name", ["PRE", "ACT"])
def test_row_command_in_due_cycle(set_name, train_en, name):
    p = param_sets.load(set_name)
    due = -(-(4 * Stream(p, train_en=train_en).t0 + p.tREFI) // 4)

    def run(clock):
        stream = Stream(p, train_en=train_en).build_init()
        stream.commands.append((stream.base, command("ACT", 0, row=1)))
        if name == "PRE":
            stream.commands.append((clock, command("PRE", 0)))
        else:
            stream.commands.append((clock, command("ACT", 4, row=1)))
        prea = phase0(max(4 * (due + 2), clock + p.tRAS if name == "ACT" else 0))
        stream.commands.append((prea, command("PREA")))
        stream.commands.append((phase0(prea + p.tRP), command("REF")))
        return stream.run(finish=due + 100)

    print(f"{set_name}: {name} at the last clock before the due cycle {due}")
    expect_clean(run(4 * due - 1))
    print(f"{set_name}: {name} at the first and last clock of the due cycle")
    expect_fault(run(4 * due), "pending")
    expect_fault(run(4 * due + 3), "pending")


# Rules of phase placement, drain, refresh PREA, reconfiguration, open rows and pin levels


def due_of(stream, k=1):
    return -(-(4 * stream.t0 + k * stream.p.tREFI) // 4)


@pytest.mark.parametrize("set_name", SETS)
def test_earliest_free_phase(set_name):
    p = param_sets.load(set_name)
    act = 4 * 3
    rd = phase0(act + p.tRCD)

    print(f"{set_name}: RD at the first phase after tRCD, then one phase later with that phase free")
    expect_clean(legal(p).add(act, command("ACT", 0, row=1)).add(rd, command("RD", 0)).run(arbitration=True))
    checker = legal(p).add(act, command("ACT", 0, row=1)).add(rd + 1, command("RD", 0)).run(arbitration=True)
    expect_fault(checker, "legal at the free phase 0")

    print(f"{set_name}: the same late RD with phase 0 taken by an ACT of another bank group")
    stream = legal(p).add(act, command("ACT", 0, row=1)).add(rd, command("ACT", 4, row=1)).add(rd + 1, command("RD", 0))
    expect_clean(stream.run(arbitration=True))

    print(f"{set_name}: a RD held to a later phase by tCCD_L is placed there, and one phase after it")
    first = max(rd, phase0(act + p.tRRD_L + p.tRCD))
    second = first + p.tCCD_L

    def pair(clock):
        stream = (legal(p).add(act, command("ACT", 0, row=1)).add(act + p.tRRD_L, command("ACT", 2, row=1))
                  .add(first, command("RD", 0)).add(clock, command("RD", 2)))
        return stream.run(arbitration=True)

    expect_clean(pair(second))
    if second % 4 == 3:
        expect_fault(pair(second + 4), "legal at the free phase")
    else:
        expect_fault(pair(second + 1), "legal at the free phase")


def test_one_pre_per_cycle():
    p = param_sets.load("ddr4_2933_jedec")
    stream = legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_S, command("ACT", 4, row=1))
    pre = phase0(p.tRRD_S + p.tRAS)
    expect_clean(stream.add(pre, command("PRE", 0)).add(pre + 4, command("PRE", 4)).run())
    stream = legal(p).add(0, command("ACT", 0, row=1)).add(p.tRRD_S, command("ACT", 4, row=1))
    expect_fault(stream.add(pre, command("PRE", 0)).add(pre + 1, command("PRE", 4)).run(), "second PRE in one cycle")


@pytest.mark.parametrize("set_name", SETS)
def test_refresh_prea_placement(set_name):
    p = param_sets.load(set_name)
    stream = legal(p)
    due = due_of(stream)
    base = stream.base

    def refresh(prea_clock, extra=()):
        built = legal(p)
        for clock, cmd in extra:
            built.commands.append((clock, cmd))
        built.commands.append((prea_clock, command("PREA")))
        built.commands.append((phase0(prea_clock + p.tRP), command("REF")))
        return built.run(finish=due + 200)

    print(f"{set_name}: idle banks, PREA at D + 2 and one cycle later")
    expect_clean(refresh(4 * (due + 2)))
    expect_fault(refresh(4 * (due + 3)), "PREA at clock")
    expect_fault(refresh(4 * (due + 1)), "PREA at clock")

    print(f"{set_name}: an ACT just before D holds the PREA to its tRAS")
    act = [(4 * due - 1, command("ACT", 0, row=1))]
    ready = phase0(max(4 * (due + 2), 4 * due - 1 + p.tRAS))
    expect_clean(refresh(ready, act))
    expect_fault(refresh(ready + 4, act), "PREA at clock")

    print(f"{set_name}: a drain RD after D moves the PREA to L + 2 at the earliest")
    act_clock = 4 * due - 1 - p.tRCD - 8
    rd_clock = 4 * (due + 3) + 1
    extra = [(act_clock, command("ACT", 0, row=1)), (rd_clock, command("RD", 0))]
    ready = phase0(max(4 * (rd_clock // 4 + 2), act_clock + p.tRAS, rd_clock + p.tRTP))
    expect_clean(refresh(ready, extra))
    expect_fault(refresh(ready + 4, extra), "PREA at clock")
    assert base < act_clock


@pytest.mark.parametrize("set_name", SETS)
def test_one_drain_access_per_requestor(set_name):
    p = param_sets.load(set_name)
    stream = legal(p)
    due = due_of(stream)
    act = 4 * due - 4 * 40

    def run(second_bank):
        built = legal(p)
        built.commands.append((act, command("ACT", 0, row=1)))
        built.commands.append((act + 4 * 4, command("ACT", second_bank, row=1)))
        first = 4 * due
        second = first + 4 * 4
        built.commands.append((first, command("RD", 0)))
        built.commands.append((second, command("RD", second_bank)))
        prea = phase0(max(4 * (second // 4 + 2), second + p.tRTP, act + 4 * 4 + p.tRAS))
        built.commands.append((prea, command("PREA")))
        built.commands.append((phase0(prea + p.tRP), command("REF")))
        return built.run(finish=due + 200)

    print(f"{set_name}: drain RDs of requestors 0 and 1")
    checker = run(4)
    expect_clean(checker)
    assert checker.stats["hold_rdwr_max"] == 2
    print(f"{set_name}: two drain RDs of requestor 0")
    expect_fault(run(1), "second RD of requestor 0")


@pytest.mark.parametrize("set_name", SETS)
def test_pending_limit(set_name):
    p = param_sets.load(set_name)
    stream = legal(p)
    due = due_of(stream)
    prea = 4 * (due + 2)
    ref = phase0(prea + p.tRP)
    pending = -(-(ref + p.tRFC) // 4) - due
    built = legal(p)
    built.commands += [(prea, command("PREA")), (ref, command("REF"))]
    checker = DfiChecker(p, pending_limit_cyc=pending, check_arbitration=False)
    expect_clean(built.run(checker=checker))
    assert checker.stats["pending_max"] == pending
    built = legal(p)
    built.commands += [(prea, command("PREA")), (ref, command("REF"))]
    expect_fault(built.run(checker=DfiChecker(p, pending_limit_cyc=pending - 1, check_arbitration=False)), "largest pending time")


def reconfig_stream(p, order, start=0, shifts=None, values=None, arm=None, tail=None):
    stream = legal(p).add(start, command("PREA"))
    clock = phase0(start + p.tRP)
    for index, m in enumerate(order):
        clock += (shifts or {}).get(index, 0)
        value = (values or {}).get(m, p.mr[m] & ~0x100 if m == 0 else p.mr[m])
        stream.add(clock, command("MRS", mr=m, value=value))
        clock = phase0(clock + p.tMRD)
    if tail is not None:
        stream.add(tail, command("ACT", 0, row=1))
    checker = DfiChecker(p, check_arbitration=False)
    if arm is not None:
        stream.event(stream.t0 + 1, lambda target: target.arm_reconfig(arm))
    return stream, checker


def test_reconfiguration_mrs_timing():
    p = param_sets.load("ddr4_2933_jedec")
    order = (3, 5, 4, 2, 1, 0)
    stream, checker = reconfig_stream(p, order, arm=True)
    expect_clean(stream.run(checker=checker, finish=stream.t0 + 400))
    assert checker.stats["reconfig_sequences"] == 1

    print("first MRS one cycle after PREA + tRP")
    stream, checker = reconfig_stream(p, order, shifts={0: 4})
    expect_fault(stream.run(checker=checker), "tRP after PREA")
    print("fourth MRS one cycle after the tMRD of the third")
    stream, checker = reconfig_stream(p, order, shifts={3: 4})
    expect_fault(stream.run(checker=checker), "tMRD after the MRS before")


def test_reconfiguration_arming():
    p = param_sets.load("short_timing")
    order = (3, 5, 4, 2, 1, 0)
    late = 4 * 400

    print("armed for an MRS replay, PREA alone, then an ACT")
    stream, checker = reconfig_stream(p, (), arm=True, tail=late)
    expect_fault(stream.run(checker=checker), "before the replay was complete")
    print("armed for an MRS replay, PREA alone at the end of the run")
    stream, checker = reconfig_stream(p, (), arm=True)
    expect_fault(stream.run(checker=checker, finish=stream.t0 + 200), "unfinished")
    print("replay cut short after three MRS")
    stream, checker = reconfig_stream(p, order[:3], tail=late)
    expect_fault(stream.run(checker=checker), "before the replay was complete")
    print("armed without MRS, PREA alone then an ACT")
    stream, checker = reconfig_stream(p, (), arm=False, tail=late)
    expect_clean(stream.run(checker=checker, finish=stream.t0 + 600))
    print("armed without MRS, but MRS follow")
    stream, checker = reconfig_stream(p, order, arm=False)
    expect_fault(stream.run(checker=checker), "changed no mode register")
    print("armed, and no PREA by the end of the run")
    stream = legal(p)
    stream.event(stream.t0 + 1, lambda target: target.arm_reconfig(True))
    expect_fault(stream.run(finish=stream.t0 + 100), "placed no PREA")


def test_open_row_policy():
    p = param_sets.load("short_timing")
    act2 = phase0(p.tRAS) + phase0(p.tRP) + 8

    def run(row):
        return (legal(p).add(0, command("ACT", 0, row=5)).add(phase0(p.tRAS), command("PRE", 0))
                .add(act2, command("ACT", 0, row=row)).run())

    expect_clean(run(6))
    expect_fault(run(5), "open-row policy")


@pytest.mark.parametrize("set_name", SETS)
def test_init_handshake_levels(set_name):
    p = param_sets.load(set_name)

    def run(extra, **kwargs):
        stream = Stream(p).build_init(**kwargs)
        stream.events = [(0, "watch_levels", 0)] + stream.events + extra
        return stream.run()

    base = Stream(p)
    good = [(base.init_complete + 1, "init_start_fall", 0), (base.train_done + 1, "train_start_fall", 0)]
    print(f"{set_name}: handshakes released in the cycle after I and after train done")
    expect_clean(run(good))
    print(f"{set_name}: dfi_init_start held one cycle longer")
    expect_fault(run([(base.init_complete + 2, "init_start_fall", 0)]), "dfi_init_start fell")
    print(f"{set_name}: dfi_init_start dropped before dfi_init_complete")
    expect_fault(run([(base.init_complete - 1, "init_start_fall", 0)]), "before dfi_init_complete")
    print(f"{set_name}: dfi_train_start held one cycle longer, and dropped early")
    expect_fault(run([(base.train_done + 2, "train_start_fall", 0)]), "dfi_train_start fell")
    expect_fault(run([(base.train_done - 1, "train_start_fall", 0)]), "before dfi_train_done")
    print(f"{set_name}: dfi_train_start one cycle after the waits end")
    expect_fault(run(good, train_start=base.train_start + 1), "dfi_train_start rose")
    print(f"{set_name}: dfi_cke drops after T0 with dfi_reset_n high")
    expect_fault(run(good + [(base.t0 + 10, "cke_fall", 0)]), "dfi_cke fell")
    print(f"{set_name}: core reset, both pins fall in one cycle")
    expect_clean(run(good + [(base.t0 + 10, "reset_n_fall", 0), (base.t0 + 10, "cke_fall", 0)]))
    print(f"{set_name}: dfi_reset_n falls with dfi_cke left high")
    expect_fault(run(good + [(base.t0 + 10, "reset_n_fall", 0), (base.t0 + 12, "cke_fall", 0)]), "dfi_cke stayed high")


def test_reset_level_at_init_complete():
    p = param_sets.load("short_timing")
    first = Stream(p)
    second_start = first.t0 + 50
    again = Stream(p, start=second_start)
    events = [(0, "watch_levels", 0)] + Stream(p).build_init().events
    events += [(first.init_complete + 1, "init_start_fall", 0), (first.train_done + 1, "train_start_fall", 0)]
    commands = Stream(p).build_init().commands
    checker = DfiChecker(p, check_arbitration=False)
    items = [(4 * cycle, 0, name) for cycle, name, _ in events] + [(clock, 1, cmd) for clock, cmd in commands]

    print("second initialization with dfi_reset_n and dfi_cke left high at I")
    items += [(4 * again.init_start, 0, "init_start"), (4 * again.init_complete, 0, "init_complete")]
    for clock, kind, what in sorted(items, key=lambda item: (item[0], item[1])):
        if kind == 0:
            checker.event(clock // 4, what)
        else:
            checker.feed(clock // 4, clock % 4, what)
    expect_fault(checker, "high when dfi_init_complete was seen")


def test_zero_power_up_waits():
    p = param_sets.load("short_timing").copy(T_RESET_CYC=0, T_CKE_CYC=0)
    stream = Stream(p)
    print("a wait of 0 cycles acts as 1")
    checker = DfiChecker(p, check_arbitration=False)
    checker.event(10, "init_start")
    checker.event(15, "init_complete")
    checker.event(17, "reset_n_rise")
    checker.event(18, "cke_rise")
    expect_clean(checker)
    checker = DfiChecker(p, check_arbitration=False)
    checker.event(10, "init_start")
    checker.event(15, "init_complete")
    checker.event(16, "reset_n_rise")
    checker.event(16, "cke_rise")
    expect_fault(checker, "dfi_reset_n rose")
    expect_fault(checker, "dfi_cke rose")
    assert stream.p.T_RESET_CYC == 0


def test_initialization_mrs_with_short_waits():
    p = param_sets.load("short_timing").copy(tMRD=1, tXPR=1)
    checker = DfiChecker(p, check_arbitration=False)
    checker.event(10, "init_start")
    checker.event(15, "init_complete")
    checker.event(16 + p.T_RESET_CYC, "reset_n_rise")
    cke = 16 + p.T_RESET_CYC + p.T_CKE_CYC
    checker.event(cke, "cke_rise")
    print("MRS one cycle after the CKE rise and one cycle apart with tXPR and tMRD of 1")
    for index, m in enumerate(INIT_ORDER):
        checker.feed(cke + 1 + index, 0, command("MRS", mr=m, value=p.mr[m]))
    expect_clean(checker)


INIT_ORDER = (3, 6, 5, 4, 2, 1, 0)


@pytest.mark.parametrize("set_name", SETS)
def test_requestor_command_gap(set_name):
    p = param_sets.load(set_name)
    act = 4 * 3
    rd = phase0(max(act + p.tRCD, act + 8))
    print(f"{set_name}: ACT and RD of requestor 0 two cycles apart and one cycle apart")
    expect_clean(legal(p).add(act, command("ACT", 0, row=1)).add(rd, command("RD", 0)).run(arbitration=True))
    short = p.copy(tRCD=4)
    checker = legal(short).add(act, command("ACT", 0, row=1)).add(act + 4, command("RD", 0)).run(arbitration=True)
    expect_fault(checker, "its previous command")
    print(f"{set_name}: two RDs of requestor 0 to its two banks one cycle apart")
    second = rd + max(4, p.tCCD_S)
    stream = legal(p).add(act, command("ACT", 0, row=1)).add(act + p.tRRD_L + 4, command("ACT", 1, row=1))
    base_rd = phase0(act + p.tRRD_L + 4 + max(p.tRCD, 8))
    stream.add(base_rd, command("RD", 0)).add(base_rd + max(p.tCCD_L, 4), command("RD", 1))
    checker = stream.run(arbitration=True)
    if max(p.tCCD_L, 4) < 8:
        expect_fault(checker, "its previous command")
    else:
        expect_clean(checker)
    assert second > rd


REPLAY_ORDER = (3, 5, 4, 2, 1, 0)


def wait_end(cycle, wait):
    return max(-(-(4 * cycle + wait) // 4), cycle + 1)


def add_reconfig(stream, prea, mrs):
    """Reconfiguration PREA at clock prea, with or without its MRS replay; returns its end cycle F"""
    p = stream.p
    stream.commands.append((prea, command("PREA")))
    if not mrs:
        return wait_end(prea // 4, p.tRP)
    clock = phase0(prea + p.tRP)
    for m in REPLAY_ORDER:
        stream.commands.append((clock, command("MRS", mr=m, value=p.mr[m] & ~0x100 if m == 0 else p.mr[m])))
        last = clock
        clock = phase0(clock + p.tMRD)
    return wait_end(last // 4, p.tMOD)


def add_refresh(stream, prea):
    """Refresh PREA at clock prea and its REF; returns the pending end U"""
    ref = phase0(prea + stream.p.tRP)
    stream.commands += [(prea, command("PREA")), (ref, command("REF"))]
    return -(-(ref + stream.p.tRFC) // 4)


def add_release(stream, first, done):
    stream.event(first, lambda checker: checker.release_start(first))
    stream.event(done, lambda checker: checker.release_done(done))
    return stream


def watching(p):
    checker = DfiChecker(p, check_arbitration=False)
    checker.watch_releases = True
    return checker


def reconfig_length(p, mrs):
    """Cycles from a reconfiguration PREA to its end cycle F"""
    return add_reconfig(legal(p), 0, mrs)


@pytest.mark.parametrize("set_name", SETS)
@pytest.mark.parametrize("mrs", [True, False])
def test_refresh_after_reconfiguration(set_name, mrs):
    p = param_sets.load(set_name)
    due = due_of(legal(p))
    length = reconfig_length(p, mrs)

    def run(end, refresh_cycle):
        # Place the reconfiguration so that it ends in cycle end, with S known to be 3 cycles before its PREA
        stream = legal(p)
        prea = end - length
        assert add_reconfig(stream, 4 * prea, mrs) == end
        add_release(stream, prea - 4, prea - 3)
        add_refresh(stream, 4 * refresh_cycle)
        return stream.run(checker=watching(p), finish=due + 300)

    print(f"{set_name}, {'MRS' if mrs else 'no MRS'}: F = D, refresh PREA at F + 3, one cycle early and late")
    checker = run(due, due + 3)
    expect_clean(checker)
    assert checker.stats["refreshes_after_reconfig"] == 1 and checker.stats["reconfig_prea_judged"] == 1
    assert checker.stats["reconfig_sequences"] == int(mrs)
    expect_fault(run(due, due + 2), "reconfiguration end cycle")
    expect_fault(run(due, due + 4), "reconfiguration end cycle")

    latest = due + 1 + length
    print(f"{set_name}, {'MRS' if mrs else 'no MRS'}: S = D - 2, F = D + {latest - due}, refresh PREA at F + 3, one cycle early and late")
    expect_clean(run(latest, latest + 3))
    expect_fault(run(latest, latest + 2), "reconfiguration end cycle")
    expect_fault(run(latest, latest + 4), "reconfiguration end cycle")

    print(f"{set_name}, {'MRS' if mrs else 'no MRS'}: F = D - 1, refresh PREA at D + 2 = F + 3, one cycle early and late")
    checker = run(due - 1, due + 2)
    expect_clean(checker)
    assert checker.stats["refreshes_after_reconfig"] == 0
    expect_fault(run(due - 1, due + 1), "PREA at clock")
    expect_fault(run(due - 1, due + 3), "PREA at clock")


@pytest.mark.parametrize("set_name", SETS)
def test_reconfiguration_pending_limit(set_name):
    p = param_sets.load(set_name)
    due = due_of(legal(p))
    length = reconfig_length(p, True)

    def run(plain, waited):
        # Start the replay in D - 2, so that the refresh waits for its end
        stream = legal(p)
        prea = due + 1
        end = add_reconfig(stream, 4 * prea, True)
        assert end == prea + length
        add_release(stream, prea - 4, prea - 3)
        pending = add_refresh(stream, 4 * (end + 3)) - due
        checker = watching(p)
        checker.pending_limit_cyc = plain
        checker.reconfig_pending_limit_cyc = waited
        return stream.run(checker=checker, finish=due + 300), pending

    checker, pending = run(None, None)
    print(f"{set_name}: a refresh held by a replay is pending for {pending} cycles, judged against its own limit")
    expect_clean(checker)
    assert checker.stats["refreshes_after_reconfig"] == 1 and checker.stats["reconfig_pending_max"] == pending
    expect_clean(run(pending - 1, pending)[0])
    expect_fault(run(pending, pending - 1)[0], "largest such pending time")


@pytest.mark.parametrize("set_name", SETS)
@pytest.mark.parametrize("mrs", [True, False])
def test_reconfiguration_after_refresh(set_name, mrs):
    p = param_sets.load(set_name)
    due = due_of(legal(p))

    def run(done, prea_cycle):
        # Release from D - 1, so the refresh goes first and the reconfiguration waits for its pending end
        stream = legal(p)
        pending_end = add_refresh(stream, 4 * (due + 2))
        add_release(stream, due - 2, done(pending_end))
        add_reconfig(stream, 4 * prea_cycle(pending_end), mrs)
        return stream.run(checker=watching(p), finish=due + 400)

    print(f"{set_name}, {'MRS' if mrs else 'no MRS'}: CTRL write done by U, PREA at U + 3, one cycle early and late")
    checker = run(lambda end: end, lambda end: end + 3)
    expect_clean(checker)
    assert checker.stats["reconfig_prea_judged"] == 1
    expect_fault(run(lambda end: end, lambda end: end + 2), "expected")
    expect_fault(run(lambda end: end, lambda end: end + 4), "expected")
    print(f"{set_name}: CTRL write done in U + 1, PREA at U + 3 or U + 4, not U + 5")
    expect_clean(run(lambda end: end + 1, lambda end: end + 4))
    expect_fault(run(lambda end: end + 1, lambda end: end + 5), "outside clocks")


@pytest.mark.parametrize("set_name", SETS)
def test_reconfiguration_prea_window(set_name):
    p = param_sets.load(set_name)
    first = legal(p).t0 + 20

    def run(done, prea_cycle, extra=()):
        stream = add_release(legal(p), first, done)
        stream.commands += list(extra)
        add_reconfig(stream, 4 * prea_cycle, False)
        return stream.run(checker=watching(p), finish=first + 200)

    print(f"{set_name}: CTRL write from cycle {first} to {first + 6}, PREA from its first cycle + 4 to its last + 3")
    expect_clean(run(first + 6, first + 4))
    expect_clean(run(first + 6, first + 9))
    expect_fault(run(first + 6, first + 3), "outside clocks")
    expect_fault(run(first + 6, first + 10), "outside clocks")

    print(f"{set_name}: PREA before the CTRL write has completed")
    expect_clean(run(first + 40, first + 20))

    print(f"{set_name}: an open bank holds the PREA to its tRAS")
    act = 4 * (first + 2) + 1
    ready = phase0(act + p.tRAS)
    extra = [(act, command("ACT", 0, row=1))]
    assert ready > 4 * (first + 4)
    expect_clean(run(first + 1, ready // 4, extra))
    expect_fault(run(first + 1, ready // 4 + 1, extra), "expected")


@pytest.mark.parametrize("set_name", SETS)
def test_reconfiguration_order(set_name):
    p = param_sets.load(set_name)
    due = due_of(legal(p))

    def ahead(first):
        # Reconfiguration PREA at S + 3 for the latest S of the write, ahead of the refresh
        stream = add_release(legal(p), first, first + 1)
        end = add_reconfig(stream, 4 * (first + 4), False)
        add_refresh(stream, 4 * max(due + 2, end + 3))
        return stream.run(checker=watching(p), finish=due + 300)

    def after(first):
        # Refresh first, then the reconfiguration PREA at U + 3
        stream = add_release(legal(p), first, first + 1)
        pending_end = add_refresh(stream, 4 * (due + 2))
        add_reconfig(stream, 4 * (pending_end + 3), False)
        return stream.run(checker=watching(p), finish=due + 400)

    print(f"{set_name}: CTRL write done in D - 2, reconfiguration first, and refresh first")
    expect_clean(ahead(due - 3))
    expect_fault(after(due - 3), "so the reconfiguration started in cycle")
    print(f"{set_name}: CTRL write begun in D - 2, refresh first, and reconfiguration first")
    expect_clean(after(due - 2))
    expect_fault(ahead(due - 2), "so the reconfiguration started in cycle")


def test_reconfiguration_without_release():
    p = param_sets.load("short_timing")
    stream = legal(p)
    add_reconfig(stream, 4 * (stream.t0 + 20), False)
    print("reconfiguration PREA with no CTRL write reported, to a checker that watches them")
    expect_fault(stream.run(checker=watching(p)), "without a CTRL write")
    print("the same PREA to a checker that is not told of CTRL writes")
    checker = stream.run()
    expect_clean(checker)
    assert checker.stats["reconfig_prea_unjudged"] == 1 and checker.stats["reconfig_prea_judged"] == 0


def test_core_reset_in_handshake():
    p = param_sets.load("short_timing")

    def run(events):
        checker = DfiChecker(p, check_arbitration=False)
        for cycle, name in events:
            checker.event(cycle, name)
        return checker

    print("core reset while dfi_init_start is high")
    expect_clean(run([(0, "watch_levels"), (10, "init_start"), (12, "core_reset"), (12, "init_start_fall")]))
    print("dfi_init_start dropped while dfi_init_complete was not seen, without a core reset")
    expect_fault(run([(0, "watch_levels"), (10, "init_start"), (12, "init_start_fall")]), "before dfi_init_complete")


@pytest.mark.parametrize("set_name", SETS)
def test_younger_candidate_takes_no_earlier_phase(set_name):
    p = param_sets.load(set_name)

    # Reopen bank 0 after requestor 0's own PRE, which makes the ACT's entry clock exact
    pre = phase0(p.tRAS)
    act_entry = max(4 * (pre // 4 + 2), pre + p.tRP, p.tRC)

    def stream(rd_entry, act_first):
        # Open bank 4 for requestor 1, so that its RD enters at rd_entry
        act = phase0(rd_entry - p.tRCD)
        rd_entry = max(4 * (act // 4 + 2), act + p.tRCD)
        clock = phase0(max(act_entry, rd_entry, act + p.tRRD_S))
        stream = (legal(p).add(0, command("ACT", 0, row=1)).add(pre, command("PRE", 0)).add(act, command("ACT", 4, row=1)))
        first, second = (command("ACT", 0, row=2), command("RD", 4)) if act_first else (command("RD", 4), command("ACT", 0, row=2))
        return stream.add(clock, first).add(clock + 1, second).run(arbitration=True)

    print(f"{set_name}: ACT entered at clock {act_entry}, RD later, both legal at phase 0, ACT placed first")
    checker = stream(act_entry + 4, act_first=True)
    expect_clean(checker)
    assert checker.stats["age_order_checks"] == 1

    print(f"{set_name}: the same pair with the younger RD at phase 0 and the ACT behind it")
    expect_fault(stream(act_entry + 4, act_first=False), "which the younger RD of requestor 1")

    print(f"{set_name}: a RD that entered earlier than the ACT may take phase 0")
    expect_clean(stream(act_entry - 8, act_first=False))
