"""Port address mapping of the interface specification.

API
    map_line(mask, address) -> (bank, row, col_burst) or None
        DRAM location of the 64-byte line holding a port byte address, for a
        requestor with the 16-bit bank mask; None when out of range.
    unmap(mask, bank, row, col_burst) -> port line address, or None
    owner_of(part, bank) -> requestor index, or None when no one owns it
    bank_group(bank), capacity(mask)
    beat_addresses(addr, length, size, burst) -> list of beat byte addresses
        INCR beats past a 4 KB boundary wrap to the start of the page.
    revisits_first_line(addr, length, size, burst) -> True for an INCR burst
        whose wrapped beats leave the first beat's line and come back to it;
        such a burst is answered like a FIXED burst.
    burst_response(mask, addr, length, size, burst) -> OKAY for a burst that
        reaches DRAM, DECERR when its start is out of range, else SLVERR for a
        burst that makes no DRAM access (FIXED, reserved burst type, beats
        wider than 16 bytes, WRAP of another length than 2, 4, 8 or 16, INCR
        back to its first line).
    burst_lines(addr, length, size, burst) -> line addresses in first-touch order
    beat_lanes(beat_addr, size) -> byte lanes of a 16-byte data beat
"""

LINE_BYTES = 64
BEAT_BYTES = 16
PAGE_BYTES = 4096
ALLOWED_BANK_COUNTS = (0, 1, 2, 4, 8, 16)
MAX_SIZE = 4
WRAP_LENGTHS = (2, 4, 8, 16)

FIXED, INCR, WRAP, RESERVED = 0, 1, 2, 3
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3


def owned_banks(mask):
    return [bank for bank in range(16) if (mask >> bank) & 1]


def bank_group(bank):
    return bank >> 2


def capacity(mask):
    return len(owned_banks(mask)) * (512 << 20)


def map_line(mask, address):
    banks = owned_banks(mask)
    count = len(banks)
    if count not in ALLOWED_BANK_COUNTS or count == 0:
        return None
    index_bits = count.bit_length() - 1
    if address >> (29 + index_bits):
        return None
    col_burst = (address >> 6) & 0x7F
    index = (address >> 13) & (count - 1)
    row = (address >> (13 + index_bits)) & 0xFFFF
    return banks[index], row, col_burst


def unmap(mask, bank, row, col_burst):
    banks = owned_banks(mask)
    if bank not in banks:
        return None
    index_bits = len(banks).bit_length() - 1
    return (row << (13 + index_bits)) | (banks.index(bank) << 13) | (col_burst << 6)


def owner_of(part, bank):
    owners = [r for r, mask in enumerate(part) if (mask >> bank) & 1]
    return owners[0] if len(owners) == 1 else None


def beat_addresses(addr, length, size, burst):
    nbytes = 1 << size
    if burst == FIXED:
        return [addr] * length
    if burst == WRAP:
        total = nbytes * length
        low = (addr // total) * total
        return [low + (addr - low + nbytes * i) % total for i in range(length)]
    aligned = (addr // nbytes) * nbytes
    page = addr - addr % PAGE_BYTES
    return [addr] + [page + (aligned - page + nbytes * i) % PAGE_BYTES for i in range(1, length)]


def beat_lanes(beat_addr, size):
    nbytes = 1 << size
    aligned = (beat_addr // nbytes) * nbytes
    lanes = []
    for byte in range(beat_addr, aligned + nbytes):
        lanes.append(byte % BEAT_BYTES)
    return lanes


def revisits_first_line(addr, length, size, burst):
    if burst != INCR:
        return False
    first = addr - addr % LINE_BYTES
    left = False
    for beat in beat_addresses(addr, length, size, burst):
        line = beat - beat % LINE_BYTES
        if line != first:
            left = True
        elif left:
            return True
    return False


def burst_response(mask, addr, length, size, burst):
    if map_line(mask, addr - addr % LINE_BYTES) is None:
        return DECERR
    if burst in (FIXED, RESERVED) or size > MAX_SIZE:
        return SLVERR
    if burst == WRAP and length not in WRAP_LENGTHS:
        return SLVERR
    if revisits_first_line(addr, length, size, burst):
        return SLVERR
    return OKAY


def burst_lines(addr, length, size, burst):
    lines = []
    for beat in beat_addresses(addr, length, size, burst):
        line = beat - beat % LINE_BYTES
        if line not in lines:
            lines.append(line)
    return lines
