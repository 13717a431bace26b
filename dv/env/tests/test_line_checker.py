"""Line checker and write-buffer rules against ideal and faulty ports"""

import os
import sys
from types import SimpleNamespace

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from env.address import FIXED, INCR, WRAP, map_line, unmap  # noqa: E402
from env.params import RESET_PART  # noqa: E402
from env.scoreboard import LineChecker  # noqa: E402
from env.write_buffer import WriteBuffer  # noqa: E402

PORT = 0
MASK = RESET_PART[PORT]
BANK = 4 * (PORT % 4)
PARAMS = SimpleNamespace(tphy_wrlat=14, tphy_wrdata=2, trddata_en=19, tphy_rdlat=8)


class FakeEnv:
    def __init__(self):
        self.part = list(RESET_PART)
        self.params = PARAMS
        self.in_reset = False
        self.axi_listeners = []
        self.commands = []
        self.due = None
        self.checker = SimpleNamespace(init_phase="running")

    def add_listener(self, listener):
        self.commands.append(listener)

    def next_refresh_due(self):
        return self.due


def make():
    env = FakeEnv()
    return env, LineChecker(env, ports=[PORT])


def act(checker, cycle, bank, row):
    checker.on_command(cycle, 0, {"cmd": "ACT", "bank": bank, "row": row})


def column(checker, cycle, name, addr):
    bank, row, col_burst = map_line(MASK, addr)
    checker.on_command(cycle, 0, {"cmd": name, "bank": bank, "col": col_burst << 3})


def read_completion(clock):
    return (clock + PARAMS.trddata_en + PARAMS.tphy_rdlat + 3) // 4


def write_completion(clock):
    return (clock + PARAMS.tphy_wrlat + PARAMS.tphy_wrdata + 3) // 4


def test_read_in_time_passes():
    env, checker = make()
    addr = unmap(MASK, BANK, 3, 5)
    checker.on_axi(PORT, "ar", 10, [1, addr, 4, 4, INCR])
    act(checker, 12, BANK, 3)
    column(checker, 15, "RD", addr)
    done = read_completion(60)
    for beat in range(4):
        checker.on_axi(PORT, "r", done + 4 + beat, [1, 0, 0, beat == 3])
    assert checker.finish(100) == 0, checker.report()


def test_early_rd_and_early_r_are_flagged():
    env, checker = make()
    addr = unmap(MASK, BANK, 3, 5)
    checker.on_axi(PORT, "ar", 10, [1, addr, 4, 4, INCR])
    act(checker, 11, BANK, 3)
    column(checker, 14, "RD", addr)
    checker.on_axi(PORT, "r", read_completion(56) + 3, [1, 0, 0, 0])
    assert checker.error_count == 2, checker.report()


def test_wrap_lines_in_first_touch_order():
    env, checker = make()
    base = unmap(MASK, BANK, 3, 4)
    start = base + 0x90
    checker.on_axi(PORT, "ar", 10, [1, start, 16, 4, WRAP])
    act(checker, 11, BANK, 3)
    for index, line in enumerate((base + 0x80, base + 0xC0, base, base + 0x40)):
        column(checker, 20 + index, "RD", line)
    assert checker.error_count == 0, checker.report()

    env, checker = make()
    checker.on_axi(PORT, "ar", 10, [1, start, 16, 4, WRAP])
    act(checker, 11, BANK, 3)
    column(checker, 20, "RD", base)
    assert checker.error_count == 1


def test_wrap_write_waits_for_revisited_first_line():
    env, checker = make()
    base = unmap(MASK, BANK, 3, 4)
    checker.on_axi(PORT, "aw", 10, [1, base + 0x20, 16, 4, WRAP])
    for beat in range(15):
        checker.on_axi(PORT, "w", 11 + beat, [0, 0xFFFF, 0])
    act(checker, 12, BANK, 3)
    column(checker, 27, "WR", base)
    assert checker.error_count == 1, checker.report()


def test_b_before_write_completes_is_flagged():
    env, checker = make()
    addr = unmap(MASK, BANK, 3, 5)
    checker.on_axi(PORT, "aw", 10, [1, addr, 4, 4, INCR])
    for beat in range(4):
        checker.on_axi(PORT, "w", 11 + beat, [0, 0xFFFF, beat == 3])
    act(checker, 12, BANK, 3)
    column(checker, 19, "WR", addr)
    checker.on_axi(PORT, "b", write_completion(76), [1, 0])
    assert checker.error_count == 1, checker.report()


def test_no_access_answers():
    env, checker = make()
    addr = unmap(MASK, BANK, 3, 5)
    checker.on_axi(PORT, "ar", 10, [1, addr, 2, 4, FIXED])
    checker.on_axi(PORT, "r", 11, [1, 0, 2, 0])
    checker.on_axi(PORT, "r", 12, [1, 0, 2, 1])
    assert checker.error_count == 1
    assert checker.finish(20) == 1


def test_return_buffer_limit():
    env, checker = make()
    lines = [unmap(MASK, BANK, 3, index) for index in range(9)]
    for index, addr in enumerate(lines):
        checker.on_axi(PORT, "ar", 10 + index, [index, addr, 4, 4, INCR])
    act(checker, 12, BANK, 3)
    for index, addr in enumerate(lines):
        column(checker, 30 + 2 * index, "RD", addr)
    assert checker.error_count == 1, checker.report()


def test_wrong_row_is_flagged():
    env, checker = make()
    addr = unmap(MASK, BANK, 3, 5)
    checker.on_axi(PORT, "aw", 10, [1, addr, 4, 4, INCR])
    for beat in range(4):
        checker.on_axi(PORT, "w", 11 + beat, [0, 0xFFFF, beat == 3])
    act(checker, 12, BANK, 4)
    column(checker, 20, "WR", addr)
    assert checker.error_count == 1


def test_error_beat_accepted_into_full_buffer():
    buffer = WriteBuffer(PORT, MASK, 16)
    cycle = 10
    for index in range(8):
        buffer.aw(cycle - 1, unmap(MASK, BANK, 3, index), 4, 4, INCR)
    for _ in range(32):
        buffer.check(cycle, 1, 1)
        buffer.w(cycle)
        cycle += 1
    buffer.aw(cycle, unmap(MASK, BANK, 3, 9), 2, 4, FIXED)
    cycle += 1
    buffer.check(cycle, 1, 0)
    assert buffer.error_count == 0 and buffer.stats["none_beats_full"] == 1
    buffer.check(cycle + 1, 1, 1)
    assert buffer.error_count == 1


def test_hold_admits_only_accesses_started_before_due():
    print("a RD and a WR in a hold, each of an access that can have started before the due cycle")
    read = unmap(MASK, BANK, 3, 5)
    write = unmap(MASK, BANK, 3, 9)
    env, checker = make()
    env.due = 40
    checker.on_axi(PORT, "ar", 36, [1, read, 4, 4, INCR])
    act(checker, 12, BANK, 3)
    column(checker, 41, "RD", read)
    assert checker.error_count == 0, checker.report()
    env, checker = make()
    env.due = 40
    checker.on_axi(PORT, "aw", 30, [2, write, 4, 4, INCR])
    for beat in range(4):
        checker.on_axi(PORT, "w", 33 + beat, [0, 0xFFFF, beat == 3])
    act(checker, 12, BANK, 3)
    column(checker, 43, "WR", write)
    assert checker.error_count == 0, checker.report()
    assert checker.stats["hold_rdwr"] == 1

    print("a RD whose AR came 2 cycles before the due cycle, and a WR whose data completed 3 cycles before it")
    env, checker = make()
    env.due = 40
    checker.on_axi(PORT, "ar", 38, [1, read, 4, 4, INCR])
    checker.on_axi(PORT, "aw", 30, [2, write, 4, 4, INCR])
    for beat in range(4):
        checker.on_axi(PORT, "w", 34 + beat, [0, 0xFFFF, beat == 3])
    act(checker, 12, BANK, 3)
    column(checker, 43, "RD", read)
    column(checker, 45, "WR", write)
    assert checker.error_count == 2, checker.report()
    assert all("in the hold of the refresh due in cycle 40" in text for text in checker.errors), checker.report()

    print("a second RD of the port in the hold, whose access started at the first one")
    env, checker = make()
    env.due = 40
    checker.on_axi(PORT, "ar", 10, [1, read, 8, 4, INCR])
    act(checker, 12, BANK, 3)
    column(checker, 41, "RD", read)
    column(checker, 43, "RD", read + 64)
    assert checker.error_count == 1, checker.report()
    assert "cannot start before cycle 41" in checker.errors[0], checker.report()
