"""Write-buffer monitor against ideal and faulty ports"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from env.address import FIXED, INCR, WRAP, unmap  # noqa: E402
from env.params import RESET_PART  # noqa: E402
from env.write_buffer import WriteBuffer, beat_kinds  # noqa: E402

MASK = RESET_PART[0]
DELAY = 16


def line(index):
    return unmap(MASK, 0, 3, index)


def fill(buffer, count, cycle=10):
    """Accept count one-line bursts with back-to-back beats, ending in the returned cycle"""
    for index in range(count):
        buffer.aw(cycle - 1, line(index), 4, 4, INCR)
    for _ in range(4 * count):
        buffer.check(cycle, 1, 1)
        buffer.w(cycle)
        cycle += 1
    return cycle


def offer_one_more(count):
    """Fill count lines, then offer the AW of one more; return the buffer and the cycle after the fill"""
    buffer = WriteBuffer(0, MASK, DELAY)
    cycle = fill(buffer, count)
    buffer.aw(cycle, line(count), 4, 4, INCR)
    return buffer, cycle


def test_beat_kinds():
    assert beat_kinds(MASK, line(0), 8, 4, INCR) == ["new", "same", "same", "same"] * 2
    assert beat_kinds(MASK, line(0), 4, 4, FIXED) == ["none"] * 4
    assert beat_kinds(MASK, line(0), 3, 4, WRAP) == ["none"] * 3
    assert beat_kinds(MASK, 1 << 32, 4, 4, INCR) == ["none"] * 4
    assert beat_kinds(MASK, line(0) + 16, 256, 4, INCR) == ["none"] * 256
    assert beat_kinds(MASK, line(0), 256, 4, INCR).count("new") == 64
    assert beat_kinds(MASK, line(1) + 32, 16, 4, WRAP) == ["new", "same", "new"] + ["same"] * 3 + ["new"] + ["same"] * 3 + ["new"] + ["same"] * 5


def test_full_buffer_holds_ready_low():
    buffer = WriteBuffer(0, MASK, DELAY)
    cycle = fill(buffer, 8)
    buffer.aw(cycle, line(8), 4, 4, INCR)
    cycle += 1
    assert buffer.taken == 8
    buffer.check(cycle, 1, 0)
    assert buffer.error_count == 0 and buffer.stats["full_stalls"] == 1

    # Free the oldest line: its last data clock is clock 4 cycle + DELAY + 3.
    buffer.wr(4 * cycle)
    free = (4 * cycle + DELAY + 3) // 4 + 1
    buffer.release(free - 1)
    buffer.check(free - 1, 1, 0)
    assert buffer.error_count == 0
    buffer.release(free)
    assert buffer.taken == 7
    buffer.check(free, 1, 1)
    buffer.w(free)
    assert buffer.error_count == 0 and buffer.taken == 8


def test_overflow_is_caught():
    buffer, cycle = offer_one_more(8)
    buffer.check(cycle + 1, 1, 1)
    assert buffer.error_count == 1


def test_early_stall_is_caught():
    buffer, cycle = offer_one_more(7)
    buffer.check(cycle + 1, 1, 0)
    assert buffer.error_count == 1


def test_late_free_is_caught():
    buffer, cycle = offer_one_more(8)
    buffer.wr(4 * cycle)
    free = (4 * cycle + DELAY + 3) // 4 + 1
    buffer.release(free)
    buffer.check(free, 1, 0)
    assert buffer.error_count == 1


def test_no_access_burst_takes_no_line():
    buffer = WriteBuffer(0, MASK, DELAY)
    buffer.aw(0, line(0), 4, 4, FIXED)
    for cycle in range(1, 5):
        buffer.check(cycle, 1, 1)
        buffer.w(cycle)
    assert buffer.taken == 0 and buffer.error_count == 0
