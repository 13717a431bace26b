"""PHY and rank model driven by a scripted controller"""

import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from env import params as param_sets  # noqa: E402
from env import regs  # noqa: E402
from env.phy_model import DramRank, PhyModel, background_line, mr0_cl, mr0_with_cl, mr2_cwl, mr2_with_cwl  # noqa: E402

SETS = param_sets.ALL_SETS


class ScriptedController:
    """Drives commands and write data the way the specification places them"""

    def __init__(self, p, rank, write_shift=0, wrdata_en_shift=0):
        self.p = p
        self.rank = rank
        self.commands = {}
        self.wrdata = {}
        self.wrdata_en = set()
        self.rddata_en = set()
        self.write_shift = write_shift
        self.wrdata_en_shift = wrdata_en_shift
        self.returned = {}
        self.cycle = 0

    def act(self, clock, bank, row):
        self.commands[clock] = {"cmd": "ACT", "bank": bank, "row": row}

    def rd(self, clock, bank, col_burst):
        self.commands[clock] = {"cmd": "RD", "bank": bank, "col": col_burst << 3}
        for k in range(4):
            self.rddata_en.add(clock + self.p.trddata_en + k)

    def wr(self, clock, bank, col_burst, line, mask=0):
        self.commands[clock] = {"cmd": "WR", "bank": bank, "col": col_burst << 3}
        first = clock + self.p.tphy_wrlat + self.p.tphy_wrdata + self.write_shift
        for k in range(4):
            self.wrdata_en.add(clock + self.p.tphy_wrlat + self.wrdata_en_shift + k)
            self.wrdata[first + k] = (int.from_bytes(line[16 * k:16 * k + 16], "little"), (mask >> (16 * k)) & 0xFFFF)

    def mrs(self, clock, mr, value):
        self.commands[clock] = {"cmd": "MRS", "mr": mr, "value": value}

    def run(self, cycles):
        for cycle in range(self.cycle, self.cycle + cycles):
            self.cycle = cycle + 1
            for phase in range(4):
                clock = 4 * cycle + phase
                if clock in self.commands:
                    self.rank.command(clock, self.commands[clock])
            wrdata_en = sum(1 << ph for ph in range(4) if 4 * cycle + ph in self.wrdata_en)
            rddata_en = sum(1 << ph for ph in range(4) if 4 * cycle + ph in self.rddata_en)

            def get_wrdata(phase, cycle=cycle):
                return self.wrdata.get(4 * cycle + phase, (0, 0xFFFF))

            data, valid = self.rank.data_cycle(cycle, wrdata_en, rddata_en, get_wrdata)
            for phase in range(4):
                if (valid >> phase) & 1:
                    self.returned[4 * cycle + phase] = data[phase]

    def line_at(self, clock):
        words = [self.returned.get(clock + k) for k in range(4)]
        if None in words:
            return None
        return b"".join(word.to_bytes(16, "little") for word in words)


def pattern(seed):
    return bytes((seed * 37 + i * 11) & 0xFF for i in range(64))


def test_mode_register_codes():
    assert mr0_cl(0x0F74) == 21
    assert mr2_cwl(0x0028) == 16
    for cl in (9, 10, 17, 21, 22, 24, 32):
        assert mr0_cl(mr0_with_cl(0x0F74, cl)) == cl
    for cwl in (9, 12, 16, 18, 20):
        assert mr2_cwl(mr2_with_cwl(0x0028, cwl)) == cwl
    for set_name in SETS:
        p = param_sets.load(set_name)
        assert mr0_cl(p.mr[0]) == p.CL, set_name
        assert mr2_cwl(p.mr[2]) == p.CWL, set_name


@pytest.mark.parametrize("set_name", SETS)
def test_write_then_read(set_name):
    p = param_sets.load(set_name)
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank)
    ctrl.act(0, 5, 100)
    ctrl.wr(p.tRCD, 5, 3, pattern(1), mask=0xFF)
    read_clock = p.tRCD + p.CWL + 4 + p.tWTR_L + 8
    ctrl.rd(read_clock, 5, 3)
    ctrl.rd(read_clock + 8, 5, 4)
    ctrl.run(read_clock // 4 + 40)
    rank.assert_clean()

    expected = bytearray(pattern(1))
    expected[0:8] = background_line(5, 100, 3)[0:8]
    first = read_clock + p.trddata_en + p.tphy_rdlat
    print(f"{set_name}: read data at clock {first}, RD at {read_clock}")
    assert ctrl.line_at(first) == bytes(expected)
    assert ctrl.line_at(first + 8) == background_line(5, 100, 4)
    assert (first - 1) not in ctrl.returned and (first + 4) not in ctrl.returned
    assert rank.stats["reads"] == 2 and rank.stats["writes"] == 1


def test_write_data_ignoring_tphy_wrdata_is_caught():
    p = param_sets.load("ddr4_2933_jedec")
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank, write_shift=-p.tphy_wrdata)
    ctrl.act(0, 0, 1)
    ctrl.wr(p.tRCD, 0, 0, pattern(2))
    ctrl.run(40)
    assert rank.line(0, 1, 0) != pattern(2)

    rank = DramRank(p)
    ctrl = ScriptedController(p, rank, wrdata_en_shift=1)
    ctrl.act(0, 0, 1)
    ctrl.wr(p.tRCD, 0, 0, pattern(2))
    ctrl.run(40)
    assert any("dfi_wrdata_en" in text for text in rank.errors), rank.report()


def test_read_enable_checked():
    p = param_sets.load("short_timing")
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank)
    ctrl.act(0, 0, 1)
    ctrl.rd(p.tRCD, 0, 0)
    ctrl.rddata_en.discard(p.tRCD + p.trddata_en + 2)
    ctrl.run(20)
    assert any("dfi_rddata_en low" in text for text in rank.errors), rank.report()


def test_cl_follows_mrs():
    p = param_sets.load("ddr4_2933_jedec")
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank)
    ctrl.mrs(0, 0, mr0_with_cl(p.mr[0], 23))
    ctrl.act(100, 0, 1)
    read_clock = 100 + p.tRCD
    ctrl.rd(read_clock, 0, 0)
    ctrl.rddata_en = {read_clock + p.trddata_en + 2 + k for k in range(4)}
    ctrl.run(60)
    rank.assert_clean()
    assert rank.cl == 23
    assert ctrl.line_at(read_clock + p.trddata_en + p.tphy_rdlat) is None
    assert ctrl.line_at(read_clock + p.trddata_en + p.tphy_rdlat + 2) == background_line(0, 1, 0)


def test_drop_and_delay_hooks():
    p = param_sets.load("short_timing")
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank)
    ctrl.act(0, 0, 1)
    for index in range(3):
        ctrl.rd(p.tRCD + 8 * index, 0, index)
    rank.drop_reads(1)
    rank.delay_reads(2, 1)
    ctrl.run(30)
    first = p.tRCD + p.trddata_en + p.tphy_rdlat
    assert ctrl.line_at(first) is None
    assert ctrl.line_at(first + 8) is None
    assert ctrl.line_at(first + 10) == background_line(0, 1, 1)
    assert ctrl.line_at(first + 16) == background_line(0, 1, 2)
    assert rank.stats["dropped"] == 1 and rank.stats["delayed"] == 1


def test_bank_state_errors():
    p = param_sets.load("short_timing")
    rank = DramRank(p)
    rank.command(0, {"cmd": "RD", "bank": 3, "col": 0})
    rank.command(8, {"cmd": "ACT", "bank": 3, "row": 1})
    rank.command(16, {"cmd": "ACT", "bank": 3, "row": 2})
    rank.command(24, {"cmd": "REF"})
    assert rank.error_count == 3, rank.report()


def test_handshakes():
    p = param_sets.load("short_timing")
    rank = DramRank(p, init_delay=3, train_delay=2)
    seen = [rank.handshake(1, 0)[0] for _ in range(5)]
    assert seen == [0, 0, 1, 1, 1]
    assert rank.handshake(0, 0)[0] == 1
    assert rank.handshake(1, 0)[0] == 0
    trained = [rank.handshake(0, 1)[1] for _ in range(3)]
    assert trained == [0, 1, 1]
    assert rank.handshake(0, 0)[1] == 0


def test_utilization_counts_data_clocks():
    p = param_sets.load("short_timing")
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank)
    ctrl.act(0, 0, 1)
    for index in range(8):
        ctrl.rd(p.tRCD + 4 * index, 0, index)
    ctrl.run(3)
    rank.mark()
    ctrl.run(30)
    rank.assert_clean()
    assert rank.busy_clocks == 32
    assert rank.utilization() == pytest.approx(32 / (4 * 30))


def test_write_data_at_dfi_latency_with_cwl_above_mr2():
    # Build the field maxima here, because no parameter set breaks the rule that MR2 encodes CWL
    p = param_sets.load("write_latency_max").copy(CWL=78, tphy_wrlat=63, tphy_wrdata=15)
    assert p.CWL == p.tphy_wrlat + p.tphy_wrdata and mr2_cwl(p.mr[2]) < p.CWL
    rank = DramRank(p)
    ctrl = ScriptedController(p, rank)
    ctrl.act(0, 2, 40)
    ctrl.wr(p.tRCD, 2, 6, pattern(3))
    ctrl.run((p.tRCD + p.CWL) // 4 + 8)
    rank.assert_clean()
    assert rank.line(2, 40, 6) == pattern(3)


class PinValue(int):
    is_resolvable = True


class Pin:
    def __init__(self, value=0):
        self.value = PinValue(value)

    def set(self, value):
        self.value = PinValue(value)


class PinDut:
    """DFI pins of the controller as plain values, for PhyModel.step without a simulator"""

    OUTPUTS = ("dfi_reset_n", "dfi_cke", "dfi_init_start", "dfi_train_start", "dfi_act_n", "dfi_address", "dfi_bg",
               "dfi_bank", "dfi_wrdata_en", "dfi_rddata_en", "dfi_wrdata", "dfi_wrdata_mask", "dfi_odt")
    INPUTS = ("dfi_rddata", "dfi_rddata_valid", "dfi_init_complete", "dfi_train_done")

    def __init__(self):
        for name in self.OUTPUTS + self.INPUTS:
            setattr(self, name, Pin())
        self.dfi_cs_n = Pin(0xF)
        self.rst_n = Pin(1)


def test_pin_events_and_odt():
    p = param_sets.load("short_timing")
    dut = PinDut()
    rank = DramRank(p, init_delay=2)
    phy = PhyModel(dut, rank, None)
    events = []
    phy.event_listeners.append(lambda cycle, name, phase: events.append((cycle, name)))

    def step(**pins):
        for name, value in pins.items():
            getattr(dut, name if name == "rst_n" else "dfi_" + name).set(value)
        phy.step()

    print("rises and falls of every handshake and DRAM pin")
    step()
    step(init_start=1)
    step()
    step()
    step(init_start=0, reset_n=0xF)
    step(cke=0xF)
    step(train_start=1)
    step(train_start=0)
    step(cke=0, reset_n=0)
    names = [name for _, name in events]
    assert names == ["watch_levels", "init_start", "init_complete", "reset_n_rise", "init_start_fall", "cke_rise",
                     "train_start", "train_start_fall", "reset_n_fall", "cke_fall"], names
    assert rank.error_count == 0, rank.report()

    print("core reset reported ahead of the pin falls it causes")
    events.clear()
    step(reset_n=0xF, cke=0xF)
    step(rst_n=0, reset_n=0, cke=0)
    assert [name for _, name in events] == ["reset_n_rise", "cke_rise", "core_reset", "reset_n_fall", "cke_fall"], events
    step(rst_n=1)

    print("dfi_odt high on one phase")
    step(odt=0b0100)
    assert any("dfi_odt" in text for text in rank.errors), rank.report()

    print("dfi_cke and dfi_reset_n rising on some phases only")
    step(odt=0)
    for name, bits in (("reset_n", 0b1100), ("cke", 0b0001)):
        count = rank.error_count
        step(**{name: bits})
        assert rank.error_count == count + 1, rank.report()
        assert f"dfi_{name} is 0b{bits:04b}" in rank.errors[-1], rank.errors[-1]
        step(**{name: 0xF})
        assert rank.error_count == count + 1, rank.report()


# New DFI latencies of the reset set, with tphy_wrlat + tphy_wrdata kept at or below CWL
REWRITES = {
    "TPHY_WRLAT": {"tphy_wrlat": 11},
    "TPHY_WRDATA": {"tphy_wrdata": 0},
    "TRDDATA_EN": {"trddata_en": 23},
    "TPHY_RDLAT": {"tphy_rdlat": 3},
    "TRDDATA_EN and TPHY_RDLAT": {"trddata_en": 12, "tphy_rdlat": 14},
}


def rewritten(p, changes):
    rank = DramRank(p)
    for name, value in changes.items():
        register = param_sets.DFI_REGS[param_sets.DFI_NAMES.index(name)]
        rank.register_write(regs.offset(register) | 2, value)
    return rank


def write_and_read(p, rank):
    """One WR and one RD to another line, driven at the latencies of p; returns the controller"""
    ctrl = ScriptedController(p, rank)
    ctrl.act(0, 1, 7)
    ctrl.wr(p.tRCD, 1, 3, pattern(4))
    ctrl.rd(p.tRCD + 16, 1, 5)
    ctrl.run(60)
    return ctrl


@pytest.mark.parametrize("rewrite", REWRITES)
def test_latency_rewrite_followed(rewrite):
    p = param_sets.load("ddr4_2933_jedec")
    changes = REWRITES[rewrite]
    new = p.copy(**changes)
    read_clock = p.tRCD + 16

    print(f"{rewrite}: a stream at the new latencies {changes}")
    rank = rewritten(p, changes)
    assert all(rank.latency(name) == getattr(new, name) for name in param_sets.DFI_NAMES)
    ctrl = write_and_read(new, rank)
    rank.assert_clean()
    assert rank.line(1, 7, 3) == pattern(4)
    assert ctrl.line_at(read_clock + new.trddata_en + new.tphy_rdlat) == background_line(1, 7, 5)

    print(f"{rewrite}: the same stream at the old latencies")
    rank = rewritten(p, changes)
    ctrl = write_and_read(p, rank)
    caught = []
    if any("dfi_wrdata_en" in text for text in rank.errors):
        caught.append("write enable")
    if rank.line(1, 7, 3) != pattern(4):
        caught.append("write data")
    if any("dfi_rddata_en" in text for text in rank.errors):
        caught.append("read enable")
    if ctrl.line_at(read_clock + p.trddata_en + p.tphy_rdlat) != background_line(1, 7, 5):
        caught.append("read data")
    print(f"{rewrite}: caught by {caught}")
    expected = {
        "tphy_wrlat": {"write enable", "write data"},
        "tphy_wrdata": {"write data"},
        "trddata_en": {"read enable", "read data"},
        "tphy_rdlat": {"read data"},
    }
    assert set(caught) == set().union(*(expected[name] for name in changes)), rank.report()


def test_register_reset_and_other_offsets():
    p = param_sets.load("ddr4_2933_cl22")
    rank = DramRank(p)
    assert [rank.latency(name) for name in param_sets.DFI_NAMES] == [15, 3, 20, 8]

    print("writes to other registers change nothing")
    for name in ("BOUND[0][0]", "TIMING[0]", "MR[1]", "PART[0]"):
        rank.register_write(regs.offset(name), 0x3F)
    assert [rank.latency(name) for name in param_sets.DFI_NAMES] == [15, 3, 20, 8]
    assert rank.programmed(0) == p.mr[0] and rank.programmed(2) == p.mr[2]
    assert rank.register_writes == 0

    print("a core reset returns the latencies and mode registers to their reset values")
    rank.controller_reset()
    assert [rank.latency(name) for name in param_sets.DFI_NAMES] == param_sets.DFI_RESET
    assert rank.programmed(0) == param_sets.MR_RESET[0] and rank.programmed(2) == param_sets.MR_RESET[2]


def test_programmed_cl_moves_with_mr0_write():
    p = param_sets.load("ddr4_2933_jedec")
    new = p.copy(CL=p.CL + 1, trddata_en=p.trddata_en + 1, mr=[mr0_with_cl(p.mr[0], p.CL + 1)] + p.mr[1:])

    print("MR[0] and TRDDATA_EN written, MR0 replayed: data at the new TRDDATA_EN")
    rank = DramRank(p)
    rank.register_write(regs.offset("MR[0]"), new.mr[0])
    rank.register_write(regs.offset("TRDDATA_EN"), new.trddata_en)
    ctrl = ScriptedController(new, rank)
    ctrl.mrs(0, 0, new.mr[0])
    ctrl.act(100, 0, 1)
    ctrl.rd(100 + p.tRCD, 0, 0)
    ctrl.run(60)
    rank.assert_clean()
    assert ctrl.line_at(100 + p.tRCD + new.trddata_en + new.tphy_rdlat) == background_line(0, 1, 0)

    print("the same writes without the MR0 replay: the DRAM keeps the old CL")
    rank = DramRank(p)
    rank.register_write(regs.offset("MR[0]"), new.mr[0])
    rank.register_write(regs.offset("TRDDATA_EN"), new.trddata_en)
    ctrl = ScriptedController(new, rank)
    ctrl.act(100, 0, 1)
    ctrl.rd(100 + p.tRCD, 0, 0)
    ctrl.run(60)
    assert any("dfi_rddata_en" in text for text in rank.errors), rank.report()
    assert ctrl.line_at(100 + p.tRCD + new.trddata_en + new.tphy_rdlat) is None
