"""Reference model of one requestor port, written from the interface
specification, sections "Address mapping" and "AXI behaviour"."""

FIXED = 0
INCR = 1
WRAP = 2

OKAY = 0
SLVERR = 2
DECERR = 3

LINE_BYTES = 64
PAGE_BYTES = 4096
BEAT_BYTES = 16
RBUF_LINES = 8
WBUF_LINES = 8
ADDR_BITS = 33
NUM_BANK = 16


def beat_addresses(addr, beats, size, burst):
    """Byte address of every beat of a burst, AXI4 rules."""
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    if burst == FIXED:
        return [addr] * beats
    if burst == INCR:
        return [addr] + [aligned + i * nbytes for i in range(1, beats)]
    container = beats * nbytes
    lower = (aligned // container) * container
    result = []
    current = aligned
    for _ in range(beats):
        result.append(current)
        current += nbytes
        if current >= lower + container:
            current = lower
    return result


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
    """Response of a whole burst. OKAY bursts reach DRAM.

    Bursts that AXI4 forbids (reserved burst type, beats wider than the bus,
    WRAP of another length than 2, 4, 8 or 16, an INCR burst that comes back
    to its first line inside its page) are answered like FIXED."""
    if not addr_map.in_range(addr):
        return DECERR
    if burst == FIXED or burst == 3 or (1 << size) > BEAT_BYTES:
        return SLVERR
    if burst == WRAP and beats not in (2, 4, 8, 16):
        return SLVERR
    if burst == INCR and page_revisit(addr, beats, size):
        return SLVERR
    return OKAY


def page_revisit(addr, beats, size):
    """An INCR burst whose beats, wrapped inside the 4 KB page, come back to
    the line of its first beat (256 beats of 16 bytes that start off a line
    boundary)."""
    nbytes = 1 << size
    start = (addr & ~(nbytes - 1)) % PAGE_BYTES
    last = start + (beats - 1) * nbytes
    return last // LINE_BYTES - start // LINE_BYTES + 1 > PAGE_BYTES // LINE_BYTES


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
