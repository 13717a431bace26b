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

    def run(self, checker=None, part=None, finish=None, ref_limit=None):
        checker = checker or DfiChecker(self.p, part=part, train_en=self.train_en, ref_limit_cyc=ref_limit)
        items = [(cycle * 4, 0, name, phase) for cycle, name, phase in self.events]
        items += [(clock, 1, cmd, None) for clock, cmd in self.commands]
        for clock, kind, what, phase in sorted(items, key=lambda item: (item[0], item[1])):
            if kind == 0:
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
    prea = 4 * -(-(4 * stream.t0 + p.tREFI) // 4) - stream.base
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
    prea = 4 * due - stream.base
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
    stream = legal(p).add(prea - 8, command("ACT", 0, row=1))
    expect_fault(stream.add(prea + 3 * p.tRRD_S * 4, command("ACT", 4, row=1)).run(), "pending")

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
        prea = phase0(max(4 * (due + 2), clock + p.tRAS))
        stream.commands.append((prea, command("PREA")))
        stream.commands.append((phase0(prea + p.tRP), command("REF")))
        return stream.run(finish=due + 100)

    print(f"{set_name}: {name} at the last clock before the due cycle {due}")
    expect_clean(run(4 * due - 1))
    print(f"{set_name}: {name} at the first and last clock of the due cycle")
    expect_fault(run(4 * due), "pending")
    expect_fault(run(4 * due + 3), "pending")
