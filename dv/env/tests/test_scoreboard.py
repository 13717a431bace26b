"""Port scoreboard against an ideal slave and against faulty responses"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from env.address import FIXED, INCR, RESERVED, WRAP, beat_addresses, beat_lanes, burst_lines, map_line, unmap  # noqa: E402
from env.params import RESET_PART  # noqa: E402
from env.phy_model import background_line  # noqa: E402
from env.scoreboard import DECERR, OKAY, SLVERR, PortScoreboard  # noqa: E402

MASK = RESET_PART[1]


class IdealSlave:
    """One port answered as the specification says, with a DRAM image by location"""

    def __init__(self, mask):
        self.mask = mask
        self.dram = {}

    def _byte(self, address):
        location = map_line(self.mask, address - address % 64)
        if location is None:
            return None
        line = self.dram.get(location)
        if line is None:
            line = self.dram[location] = bytearray(background_line(*location))
        return line, address % 64

    def answer(self, addr, length, size, burst):
        """Burst answer of the specification, case by case, with the closed form of the page revisit"""
        if map_line(self.mask, addr - addr % 64) is None:
            return DECERR
        if burst in (FIXED, RESERVED) or size > 4:
            return SLVERR
        if burst == WRAP and length not in (2, 4, 8, 16):
            return SLVERR
        if burst == INCR and size == 4 and length + ((addr >> 4) & 3) >= 257:
            return SLVERR
        return OKAY

    def write(self, sb, cycle, ident, addr, length, size, burst, data_bytes, resp_override=None):
        sb.on_aw(cycle, ident, addr, length, size, burst)
        resp = self.answer(addr, length, size, burst)
        for index, beat in enumerate(beat_addresses(addr, length, size, burst)):
            word = 0
            strb = 0
            for lane in beat_lanes(beat, size):
                value = data_bytes[(index * 16 + lane) % len(data_bytes)]
                word |= value << (8 * lane)
                strb |= 1 << lane
                if resp == OKAY:
                    target = self._byte(beat - beat % 16 + lane)
                    target[0][target[1]] = value
            sb.on_w(cycle, word, strb, index == length - 1)
        sb.on_b(cycle + 1, ident, resp if resp_override is None else resp_override)
        return resp

    def read(self, sb, cycle, ident, addr, length, size, burst, corrupt=None, resp_override=None):
        sb.on_ar(cycle, ident, addr, length, size, burst)
        resp = self.answer(addr, length, size, burst)
        for index, beat in enumerate(beat_addresses(addr, length, size, burst)):
            word = 0
            if resp == OKAY:
                for lane in beat_lanes(beat, size):
                    target = self._byte(beat - beat % 16 + lane)
                    word |= target[0][target[1]] << (8 * lane)
            if corrupt is not None and index == corrupt:
                word ^= 1 << (8 * beat_lanes(beat, size)[0])
            sb.on_r(cycle + 2, ident, word, resp if resp_override is None else resp_override, index == length - 1)


def test_address_map():
    assert map_line(MASK, 0) == (4, 0, 0)
    assert map_line(MASK, 0x2000) == (5, 0, 0)
    assert map_line(MASK, 0x4000 | 0x40) == (4, 1, 1)
    assert map_line(MASK, 1 << 30) is None
    assert map_line(0, 0) is None
    assert map_line(0xFFFF, (1 << 33) - 64) == (15, 0xFFFF, 127)
    for address in (0, 0x40, 0x2000, 0x3FFFFFC0):
        assert unmap(MASK, *map_line(MASK, address)) == address
    assert beat_addresses(0x38, 4, 3, WRAP) == [0x38, 0x20, 0x28, 0x30]
    assert beat_addresses(0x30, 4, 4, WRAP) == [0x30, 0x00, 0x10, 0x20]
    assert beat_addresses(0x05, 3, 4, INCR) == [0x05, 0x10, 0x20]
    assert beat_lanes(0x05, 4) == list(range(5, 16))
    assert beat_lanes(0x12, 1) == [2, 3]
    assert burst_lines(0x30, 4, 4, WRAP) == [0x00]
    assert burst_lines(0x70, 4, 4, WRAP) == [0x40]
    assert burst_lines(0x30, 8, 4, INCR) == [0x00, 0x40, 0x80]


def test_ideal_slave_random_traffic_is_clean():
    rng = random.Random(7)
    sb = PortScoreboard(1, MASK, background=background_line)
    slave = IdealSlave(MASK)
    cycle = 0
    for _ in range(300):
        cycle += 10
        size = rng.choice([0, 2, 4, 4])
        burst = rng.choice([INCR, INCR, WRAP])
        length = rng.choice([2, 4, 8, 16]) if burst == WRAP else rng.randint(1, 12)
        addr = rng.randrange(0, 1 << 16) & ~((1 << size) - 1)
        if burst == INCR and (addr % 4096) + (length << size) > 4096:
            addr -= addr % 4096
        data = bytes(rng.randrange(256) for _ in range(16 * length))
        if rng.random() < 0.4:
            slave.write(sb, cycle, rng.randrange(64), addr, length, size, burst, data)
        else:
            slave.read(sb, cycle, rng.randrange(64), addr, length, size, burst)
    sb.assert_clean()
    assert sb.idle()
    assert sb.counts["checked_bytes"] > 1000
    print(sb.report())


def test_errors_answered_as_specified():
    sb = PortScoreboard(1, MASK, background=background_line)
    slave = IdealSlave(MASK)
    assert slave.write(sb, 0, 1, 1 << 31, 4, 4, INCR, bytes(64)) == DECERR
    assert slave.write(sb, 10, 2, 0x100, 4, 4, FIXED, bytes(64)) == SLVERR
    slave.read(sb, 20, 3, 1 << 31, 4, 4, INCR)
    slave.read(sb, 30, 4, 0x100, 2, 4, FIXED)
    sb.assert_clean()


UNSUPPORTED = [
    (FIXED, 4, 4),
    (FIXED, 0, 1),
    (RESERVED, 4, 4),
    (RESERVED, 2, 3),
    (INCR, 5, 2),
    (INCR, 7, 1),
    (WRAP, 5, 4),
    (WRAP, 4, 1),
    (WRAP, 4, 3),
    (WRAP, 2, 32),
]


def test_unsupported_bursts_answered_as_specified():
    sb = PortScoreboard(1, MASK, background=background_line)
    slave = IdealSlave(MASK)
    inside = 0x5040
    outside = (1 << 31) + 0x5040
    before = slave.write(sb, 0, 1, inside, 4, 4, INCR, bytes(range(64)))
    assert before == OKAY
    cycle = 10
    for burst, size, length in UNSUPPORTED:
        data = bytes(255 - byte for byte in range(256))
        assert slave.write(sb, cycle, 2, inside, length, size, burst, data) == SLVERR, (burst, size, length)
        assert slave.write(sb, cycle + 1, 3, outside, length, size, burst, data) == DECERR, (burst, size, length)
        slave.read(sb, cycle + 2, 4, inside, length, size, burst)
        slave.read(sb, cycle + 3, 5, outside, length, size, burst)
        cycle += 10
    slave.read(sb, cycle, 6, inside, 4, 4, INCR)
    sb.assert_clean()
    assert sb.idle()
    assert sb.counts["reads"] == 2 * len(UNSUPPORTED) + 1


def test_no_banks_answers_decerr():
    sb = PortScoreboard(1, 0, background=background_line)
    slave = IdealSlave(0)
    assert slave.write(sb, 0, 1, 0x40, 2, 4, INCR, bytes(32)) == DECERR
    assert slave.write(sb, 5, 1, 0x40, 2, 4, FIXED, bytes(32)) == DECERR
    slave.read(sb, 10, 2, 0x40, 2, 4, INCR)
    slave.read(sb, 20, 2, 0x40, 2, 4, FIXED)
    sb.assert_clean()


def test_page_revisit_answered_as_fixed():
    sb = PortScoreboard(1, MASK, background=background_line)
    slave = IdealSlave(MASK)
    page = 0x3000
    assert slave.write(sb, 0, 1, page + 0x20, 256, 4, INCR, bytes(range(256)) * 16) == SLVERR
    assert not sb.committed
    slave.read(sb, 600, 2, page + 0x10, 256, 4, INCR)
    slave.read(sb, 1200, 3, page, 256, 4, INCR)
    assert slave.write(sb, 1800, 4, (1 << 31) + 0x30, 256, 4, INCR, bytes(4096)) == DECERR
    slave.read(sb, 2400, 5, (1 << 31) + 0x30, 256, 4, INCR)
    sb.assert_clean()
    assert sb.idle()


def faulty_read(*request, **faults):
    """Scoreboard after one read through a fresh ideal slave, answered with the given faults"""
    sb = PortScoreboard(1, MASK, background=background_line)
    IdealSlave(MASK).read(sb, 0, 1, *request, **faults)
    return sb


def faulty_write(*request, **faults):
    """Scoreboard after one write through a fresh ideal slave, answered with the given faults"""
    sb = PortScoreboard(1, MASK, background=background_line)
    IdealSlave(MASK).write(sb, 0, 1, *request, **faults)
    return sb


def test_faulty_responses_are_caught():
    cases = []

    sb = PortScoreboard(1, MASK, background=background_line)
    slave = IdealSlave(MASK)
    slave.write(sb, 0, 1, 0x40, 4, 4, INCR, bytes(range(64)))
    slave.read(sb, 10, 1, 0x40, 4, 4, INCR, corrupt=2)
    cases.append((sb, "read byte"))

    cases.append((faulty_read(0x40, 4, 4, INCR, resp_override=SLVERR), "rresp SLVERR, expected OKAY"))
    cases.append((faulty_read(1 << 31, 1, 4, INCR, resp_override=OKAY), "expected DECERR"))
    cases.append((faulty_read(0x40, 1, 4, FIXED, resp_override=SLVERR, corrupt=0), "read byte"))
    cases.append((faulty_read(0x30, 256, 4, INCR, resp_override=OKAY), "rresp OKAY, expected SLVERR"))
    cases.append((faulty_read(0x30, 256, 4, INCR, corrupt=255), "read byte"))

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.on_aw(0, 1, 0x10, 256, 4, INCR)
    for index in range(256):
        sb.on_w(1 + index, 0, 0xFFFF, index == 255)
    sb.on_b(300, 1, OKAY)
    cases.append((sb, "bresp OKAY, expected SLVERR"))

    cases.append((faulty_read((1 << 31) + 0x10, 256, 4, INCR, resp_override=SLVERR), "rresp SLVERR, expected DECERR"))
    cases.append((faulty_read(1 << 31, 2, 4, FIXED, resp_override=SLVERR), "rresp SLVERR, expected DECERR"))
    cases.append((faulty_write(1 << 31, 2, 4, FIXED, bytes(32), resp_override=SLVERR), "bresp SLVERR, expected DECERR"))
    cases.append((faulty_write(0x40, 3, 4, WRAP, bytes(48), resp_override=OKAY), "bresp OKAY, expected SLVERR"))
    cases.append((faulty_read(0x40, 2, 5, INCR, resp_override=OKAY), "rresp OKAY, expected SLVERR"))
    cases.append((faulty_read(0x40, 4, 4, RESERVED, corrupt=1), "read byte"))

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.on_ar(0, 5, 0, 2, 4, INCR)
    sb.on_r(1, 6, 0, OKAY, False)
    cases.append((sb, "rid"))

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.on_ar(0, 5, 0, 2, 4, INCR)
    sb.on_r(1, 5, int.from_bytes(background_line(4, 0, 0)[:16], "little"), OKAY, True)
    cases.append((sb, "rlast"))

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.on_aw(0, 1, 0, 1, 4, INCR)
    sb.on_aw(0, 2, 0x40, 1, 4, INCR)
    sb.on_w(1, 0, 0xFFFF, True)
    sb.on_w(2, 0, 0xFFFF, True)
    sb.on_b(3, 2, OKAY)
    cases.append((sb, "bid"))

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.on_aw(0, 1, 0, 2, 4, INCR)
    sb.on_w(1, 0, 0xFFFF, False)
    sb.on_b(2, 1, OKAY)
    cases.append((sb, "before the burst's last W"))

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.on_w(1, 0, 0xFFFF, True)
    cases.append((sb, "without an accepted AW"))

    for sb, keyword in cases:
        assert sb.error_count, f"not caught: {keyword}"
        assert any(keyword in text for text in sb.errors), sb.report()


def test_same_address_order_accepts_old_or_new():
    sb = PortScoreboard(1, MASK, background=background_line)
    old = background_line(4, 0, 0)
    new = bytes(range(64))
    sb.on_aw(0, 1, 0, 4, 4, INCR)
    sb.on_ar(1, 2, 0, 4, 4, INCR)
    for index in range(4):
        sb.on_w(2 + index, int.from_bytes(new[16 * index:16 * index + 16], "little"), 0xFFFF, index == 3)
    for index in range(4):
        source = old if index < 2 else new
        sb.on_r(10 + index, 2, int.from_bytes(source[16 * index:16 * index + 16], "little"), OKAY, index == 3)
    sb.on_b(20, 1, OKAY)
    sb.on_ar(21, 3, 0, 4, 4, INCR)
    sb.on_r(22, 3, int.from_bytes(old[:16], "little"), OKAY, False)
    assert sb.error_count == 1, sb.report()


def test_dropped_line_expectation():
    sb = PortScoreboard(1, MASK, background=background_line)
    sb.expect_line_error(0x40)
    sb.on_ar(0, 1, 0x40, 4, 4, INCR)
    for index in range(4):
        sb.on_r(1 + index, 1, 0, SLVERR, index == 3)
    sb.on_ar(10, 1, 0x40, 1, 4, INCR)
    sb.on_r(11, 1, 0, SLVERR, True)
    sb.final_check(20)
    assert sb.error_count == 1 and "rresp SLVERR" in sb.errors[0], sb.report()

    sb = PortScoreboard(1, MASK, background=background_line)
    sb.expect_line_error(0x80)
    sb.final_check(5)
    assert sb.error_count == 1


def test_check_dram_catches_wrong_bank():
    sb = PortScoreboard(1, MASK, background=background_line)
    slave = IdealSlave(MASK)
    slave.write(sb, 0, 1, 0x2000, 4, 4, INCR, bytes(range(64)))

    class Rank:
        last_cycle = 0

        def __init__(self, store):
            self.store = store

        def line(self, bank, row, col_burst):
            data = self.store.get((bank, row, col_burst))
            return bytes(data) if data is not None else None

    assert sb.check_dram(Rank(slave.dram)) == 64
    sb.assert_clean()
    moved = {(6, 0, 0): slave.dram[(5, 0, 0)]}
    sb.check_dram(Rank(moved))
    assert sb.error_count == 1 and "never stored" in sb.errors[0]
