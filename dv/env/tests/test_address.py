"""Beat addresses and the page revisit rule"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

import pytest  # noqa: E402

from env.address import (  # noqa: E402
    DECERR, FIXED, INCR, LINE_BYTES, OKAY, PAGE_BYTES, RESERVED, SLVERR, WRAP,
    beat_addresses, burst_lines, burst_response, revisits_first_line,
)

SUPPORTED_SIZES = range(5)
PAGE = 0x7000

# reset partition of requestor 1, two banks, so 1 GB in range
TWO_BANKS = 0x0030
TOP = 1 << 30


def returns_to_first_line(addr, length, size):
    """Reference from the beat list alone: the first line shows up again after another line"""
    lines = [beat // LINE_BYTES for beat in beat_addresses(addr, length, size, INCR)]
    first = lines[0]
    left = [index for index, line in enumerate(lines) if line != first]
    return bool(left) and first in lines[left[0]:]


def stated_rule(addr, length, size):
    """Closed form of the specification: the last beat reaches 4 KB past the first beat's line"""
    return size == 4 and length + ((addr >> 4) & 3) >= 257


def sweep():
    """Every supported size at 256 beats and every page offset, then 16-byte beats of every
    shorter length, at every offset for 254 and 255 beats and at one offset per 16-byte slot below"""
    for size in SUPPORTED_SIZES:
        for offset in range(PAGE_BYTES):
            yield PAGE + offset, 256, size
    for length in range(1, 256):
        for offset in range(PAGE_BYTES):
            if length >= 254 or offset % 16 == (offset // 16 + length) % 16:
                yield PAGE + offset, length, 4


def test_incr_beats_wrap_inside_the_page():
    assert beat_addresses(PAGE + 0xFE0, 4, 4, INCR) == [PAGE + 0xFE0, PAGE + 0xFF0, PAGE, PAGE + 0x10]
    assert beat_addresses(PAGE + 0xFFD, 3, 2, INCR) == [PAGE + 0xFFD, PAGE, PAGE + 4]
    assert burst_lines(PAGE + 0xFC0, 3, 5, INCR) == [PAGE + 0xFC0, PAGE]

    beats = beat_addresses(PAGE + 0x10, 256, 4, INCR)
    assert sorted(beats) == [PAGE + 16 * index for index in range(256)]
    assert beats[-1] == PAGE


def test_revisit_follows_the_beat_addresses():
    mismatches = []
    for addr, length, size in sweep():
        found = revisits_first_line(addr, length, size, INCR)
        if found != returns_to_first_line(addr, length, size) or found != stated_rule(addr, length, size):
            mismatches.append(f"{length} beats of size {size} at 0x{addr:x}")
    assert not mismatches, f"{len(mismatches)} bursts, first {mismatches[:5]}"


def test_stated_rule_at_256_beats():
    for size in SUPPORTED_SIZES:
        for offset in range(PAGE_BYTES):
            addr = PAGE + offset
            assert revisits_first_line(addr, 256, size, INCR) == stated_rule(addr, 256, size), f"size {size} at 0x{addr:x}"


def test_stated_rule_is_exact():
    # The specification states when the revisit happens, so every other burst of the sweep
    # must leave its first line for good.
    mismatches = []
    for addr, length, size in sweep():
        if revisits_first_line(addr, length, size, INCR) != stated_rule(addr, length, size):
            mismatches.append((length, size, addr))
    lengths = sorted({length for length, _, _ in mismatches})
    examples = [f"{length} beats of size {size} at 0x{addr:x}" for length, size, addr in mismatches[:3]]
    assert not mismatches, (f"{len(mismatches)} bursts revisit their first line outside the stated rule, "
                            f"lengths {lengths}, for example {examples}")


def test_wrapping_bursts_that_do_not_return():
    cases = [
        (PAGE + 0x40, 256, 4),
        (PAGE + 0x4F, 256, 4),
        (PAGE + 0xFC0, 256, 4),
        (PAGE + 0xFE0, 4, 4),
        (PAGE + 0xFF0, 253, 4),
        (PAGE + 0x50, 255, 4),
        (PAGE + 0x60, 254, 4),
        (PAGE + 0x830, 128, 4),
        (PAGE + 0x808, 256, 3),
        (PAGE + 0xFFF, 256, 0),
    ]
    for addr, length, size in cases:
        beats = beat_addresses(addr, length, size, INCR)
        assert min(beats) < addr - addr % LINE_BYTES, f"0x{addr:x} does not wrap"
        assert not revisits_first_line(addr, length, size, INCR), f"{length} beats of size {size} at 0x{addr:x}"


def test_bursts_that_return():
    for addr in (PAGE + 0x10, PAGE + 0x20, PAGE + 0x30, PAGE + 0x7F5, PAGE + 0xFF0, PAGE + 0xFFF):
        assert revisits_first_line(addr, 256, 4, INCR), f"0x{addr:x}"
    assert not revisits_first_line(PAGE, 256, 4, INCR)
    assert not revisits_first_line(PAGE + 0x0F, 256, 4, INCR)


def test_other_burst_types_do_not_revisit():
    # A 16-beat WRAP from the middle of a line comes back to it and is a normal burst.
    lines = [beat - beat % LINE_BYTES for beat in beat_addresses(PAGE + 0x10, 16, 4, WRAP)]
    assert lines[0] == lines[-1] != lines[4]
    assert not revisits_first_line(PAGE + 0x10, 16, 4, WRAP)
    assert not revisits_first_line(PAGE + 0x10, 256, 4, FIXED)


RESPONSES = [
    # name, start, beats, AxSIZE, burst type, answer
    ("INCR inside", PAGE + 0x10, 16, 4, INCR, OKAY),
    ("INCR across 4 KB", PAGE + 0xFE0, 4, 4, INCR, OKAY),
    ("INCR of 256 from a line", PAGE, 256, 4, INCR, OKAY),
    ("INCR back to its first line", PAGE + 0x10, 256, 4, INCR, SLVERR),
    ("INCR of 254 back to its first line", PAGE + 0x30, 254, 4, INCR, SLVERR),
    ("WRAP of 2", PAGE + 0x20, 2, 4, WRAP, OKAY),
    ("WRAP of 16 bytes by 16", PAGE + 0x30, 16, 4, WRAP, OKAY),
    ("FIXED", PAGE, 4, 4, FIXED, SLVERR),
    ("FIXED of one beat", PAGE, 1, 0, FIXED, SLVERR),
    ("reserved type", PAGE, 4, 4, RESERVED, SLVERR),
    ("32-byte beats", PAGE, 2, 5, INCR, SLVERR),
    ("128-byte beats", PAGE, 1, 7, INCR, SLVERR),
    ("WRAP of 32-byte beats", PAGE, 4, 5, WRAP, SLVERR),
    ("WRAP of 1", PAGE, 1, 4, WRAP, SLVERR),
    ("WRAP of 3", PAGE, 3, 4, WRAP, SLVERR),
    ("WRAP of 32", PAGE, 32, 2, WRAP, SLVERR),
    ("last line in range", TOP - LINE_BYTES, 4, 4, INCR, OKAY),
    ("INCR out of range", TOP, 4, 4, INCR, DECERR),
    ("FIXED out of range", TOP + PAGE, 4, 4, FIXED, DECERR),
    ("reserved type out of range", TOP, 4, 4, RESERVED, DECERR),
    ("wide beats out of range", 1 << 32, 2, 6, INCR, DECERR),
    ("WRAP of 3 out of range", TOP + 0x40, 3, 4, WRAP, DECERR),
    ("INCR back to its first line out of range", TOP + 0x20, 255, 4, INCR, DECERR),
]


@pytest.mark.parametrize("name, addr, length, size, burst, answer", RESPONSES, ids=[case[0] for case in RESPONSES])
def test_burst_response(name, addr, length, size, burst, answer):
    assert burst_response(TWO_BANKS, addr, length, size, burst) == answer


def test_range_is_judged_from_the_start():
    # Every burst shape gets DECERR from an out-of-range start and never from an in-range one.
    for burst in (FIXED, INCR, WRAP, RESERVED):
        for size in range(8):
            for length in (1, 2, 3, 4, 16, 32, 255, 256):
                assert burst_response(TWO_BANKS, TOP + 0x30, length, size, burst) == DECERR
                assert burst_response(0, 0x30, length, size, burst) == DECERR
                assert burst_response(TWO_BANKS, TOP - PAGE_BYTES + 0x30, length, size, burst) != DECERR
