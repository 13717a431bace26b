"""Reference model of one requestor port, written from the interface
specification, sections "Address mapping" and "AXI behaviour"."""

from env.address import DECERR, FIXED, INCR, OKAY, SLVERR, WRAP, beat_addresses, burst_response as shared_response

LINE_BYTES = 64
BEAT_BYTES = 16
RBUF_LINES = 8
WBUF_LINES = 8
ADDR_BITS = 33
NUM_BANK = 16


def burst_lines(addr, beats, size, burst):
    """Line addresses of a burst in the order its beats first reach them,
    and for each line the index of the last beat that touches it."""
    order = []
    last_beat = {}
    for index, beat in enumerate(beat_addresses(addr, beats, size, burst)):
        line = beat // LINE_BYTES
        if line not in last_beat:
            order.append(line)
        last_beat[line] = index
    return order, last_beat


class AddressMap:
    """Partition mask to bank, row and column."""

    def __init__(self, mask):
        self.mask = mask
        self.banks = [b for b in range(NUM_BANK) if mask >> b & 1]
        count = len(self.banks)
        self.valid = count in (1, 2, 4, 8, 16)
        self.select_bits = count.bit_length() - 1 if self.valid else 0

    def in_range(self, byte_addr):
        if not self.valid:
            return False
        return byte_addr >> (29 + self.select_bits) == 0

    def map_line(self, line_addr):
        """(bank, row, col) of a line address, None when out of range."""
        byte_addr = line_addr * LINE_BYTES
        if not self.in_range(byte_addr):
            return None
        col = (byte_addr >> 6) & 0x7F
        index = (byte_addr >> 13) & ((1 << self.select_bits) - 1)
        row = (byte_addr >> (13 + self.select_bits)) & 0xFFFF
        return self.banks[index], row, col


def burst_response(addr_map, addr, burst, beats=1, size=0):
    """Response of a whole burst, from the shared rule of the top-level
    environment. OKAY bursts reach DRAM."""
    return shared_response(addr_map.mask, addr, beats, size, burst)


class ReadLine:
    def __init__(self, ready, free):
        self.ready = ready
        self.free = free


def predict_stream(write_ready, read_lines):
    """Stream entry cycle of every line, from the port stream rules.

    write_ready: ready cycle of each write line, in stream order of writes.
    read_lines: ReadLine per read line in burst order, with the cycle in
    which its read-return line is freed again.
    Returns a list of (kind, entry cycle) in entry order.
    """
    entries = []
    write_index = 0
    read_index = 0
    reserved = []
    starts = [c for c in write_ready] + [r.ready for r in read_lines]
    if not starts:
        return entries
    cycle = min(starts)
    while write_index < len(write_ready) or read_index < len(read_lines):
        in_use = sum(1 for free in reserved if free > cycle)
        write_ok = write_index < len(write_ready) and write_ready[write_index] <= cycle
        read_ok = (read_index < len(read_lines) and read_lines[read_index].ready <= cycle
                   and in_use < RBUF_LINES)
        if write_ok:
            entries.append(("W", cycle))
            write_index += 1
        elif read_ok:
            entries.append(("R", cycle))
            reserved.append(read_lines[read_index].free)
            read_index += 1
        cycle += 1
    return entries


def init_byte(bank, row, col, offset):
    """Content of DRAM before any write, the same in the memory model and
    the expected values."""
    value = (bank * 0x9E3779B1 + row * 0x85EBCA77 + col * 0xC2B2AE3D + offset * 0x27D4EB2F)
    return (value ^ (value >> 15)) & 0xFF
