"""Register map of the interface specification.

API
    offset(name) -> int
        Byte offset of a register named as in the specification: "CTRL",
        "TIMING[3]" or the timing name itself ("tRP"), "TPHY_WRLAT",
        "MR[2]", "PART[5]", "BOUND[r][k]", "MAXLAT[r][k]", "VIOL_CNT[r]".
    RESET
        Reset value by register name for every register with a fixed reset.
    ACCESS, FIELDS, MINIMUM, DRAIN_ONLY
        Access type ("RO", "RW" or "W1C"), mask of the defined bits, smallest
        accepted value and drain-only flag by register name.
    NAMES
        Every register name in address order.
    unmapped_words(limit=0x1000) -> byte offsets of the words that address no register
    Bit positions: CTRL_*, STATUS_*, ERR_*, and class numbers CLASS_*.
"""

import re

from .params import DFI_REGS, DFI_RESET, MR_RESET, RESET_PART, TIMING_BITS, TIMING_NAMES, TIMING_RESET

FIXED = {
    "ID": 0x000,
    "CTRL": 0x004,
    "STATUS": 0x008,
    "ERR": 0x00C,
    "ERR_IRQ_EN": 0x010,
    "VIOL": 0x014,
    "VIOL_IRQ_EN": 0x018,
    "IRQ_STATUS": 0x01C,
    "REF_MAX": 0x020,
    "REF_LIMIT": 0x024,
    "TPHY_WRLAT": 0x0C0,
    "TPHY_WRDATA": 0x0C4,
    "TRDDATA_EN": 0x0C8,
    "TPHY_RDLAT": 0x0CC,
}

TIMING_BASE = 0x040
MR_BASE = 0x0E0
PART_BASE = 0x100
BOUND_BASE = 0x200
MAXLAT_BASE = 0x300
VIOL_CNT_BASE = 0x380

ID_VALUE = 0x42465901

CTRL_INIT_START = 0
CTRL_DRAIN_REQ = 1
CTRL_MON_EN = 2
CTRL_MON_CLEAR = 3
CTRL_TRAIN_EN = 4

STATUS_INIT_DONE = 0
STATUS_INIT_BUSY = 1
STATUS_DRAINED = 2
STATUS_REF_PENDING = 3
STATUS_RESEQ_BUSY = 4

ERR_RD_MISSING = 0
ERR_RD_STRAY = 1
ERR_PART = 2
ERR_REF_LATE = 3

CLASS_OPEN_RD = 0
CLASS_CLOSED_RD = 1
CLASS_OPEN_WR = 2
CLASS_CLOSED_WR = 3

_INDEXED = re.compile(r"^(\w+)\[(\d+)\](?:\[(\d+)\])?$")


def offset(name):
    if name in FIXED:
        return FIXED[name]
    if name in TIMING_NAMES:
        return TIMING_BASE + 4 * TIMING_NAMES.index(name)

    match = _INDEXED.match(name)
    if not match:
        raise KeyError(f"no register {name}")
    base, first, second = match.group(1), int(match.group(2)), match.group(3)
    if base == "TIMING" and first < len(TIMING_NAMES):
        return TIMING_BASE + 4 * first
    if base == "MR" and first < 7:
        return MR_BASE + 4 * first
    if base == "PART" and first < 8:
        return PART_BASE + 4 * first
    if base == "VIOL_CNT" and first < 8:
        return VIOL_CNT_BASE + 4 * first
    if base in ("BOUND", "MAXLAT") and second is not None and first < 8 and int(second) < 4:
        table = BOUND_BASE if base == "BOUND" else MAXLAT_BASE
        return table + 16 * first + 4 * int(second)
    raise KeyError(f"no register {name}")


def _reset_table():
    table = {
        "ID": ID_VALUE,
        "CTRL": 0x14,
        "STATUS": 0,
        "ERR": 0,
        "ERR_IRQ_EN": 0xF,
        "VIOL": 0,
        "VIOL_IRQ_EN": 0xFF,
        "IRQ_STATUS": 0,
        "REF_MAX": 0,
        "REF_LIMIT": 0xFFFF,
    }
    for index, value in enumerate(TIMING_RESET):
        table[f"TIMING[{index}]"] = value
    for name, value in zip(DFI_REGS, DFI_RESET):
        table[name] = value
    for index, value in enumerate(MR_RESET):
        table[f"MR[{index}]"] = value
    for index, mask in enumerate(RESET_PART):
        table[f"PART[{index}]"] = mask
        table[f"VIOL_CNT[{index}]"] = 0
        for klass in range(4):
            table[f"BOUND[{index}][{klass}]"] = 0xFFFF
            table[f"MAXLAT[{index}][{klass}]"] = 0
    return table


RESET = _reset_table()


# Access rules of the register table

DFI_BITS = {"TPHY_WRLAT": 6, "TPHY_WRDATA": 4, "TRDDATA_EN": 6, "TPHY_RDLAT": 6}
DFI_MINIMUM = {"TPHY_WRLAT": 8, "TRDDATA_EN": 8}
TIMING_MINIMUM = {"tRRD_S": 4, "tCCD_S": 4}
CTRL_FIELDS = 0x1F
W1P_BITS = (1 << CTRL_INIT_START) | (1 << CTRL_MON_CLEAR)


def _access_table():
    access, fields, minimum, drain_only = {}, {}, {}, set()

    def add(name, kind, mask, least=0, drain=False):
        access[name] = kind
        fields[name] = mask
        minimum[name] = least
        if drain:
            drain_only.add(name)

    add("ID", "RO", 0xFFFFFFFF)
    add("CTRL", "RW", CTRL_FIELDS)
    add("STATUS", "RO", 0x1F)
    add("ERR", "W1C", 0xF)
    add("ERR_IRQ_EN", "RW", 0xF)
    add("VIOL", "W1C", 0xFF)
    add("VIOL_IRQ_EN", "RW", 0xFF)
    add("IRQ_STATUS", "RO", 0x1)
    add("REF_MAX", "RO", 0xFFFF)
    add("REF_LIMIT", "RW", 0xFFFF)
    for index, (name, bits) in enumerate(zip(TIMING_NAMES, TIMING_BITS)):
        add(f"TIMING[{index}]", "RW", (1 << bits) - 1, TIMING_MINIMUM.get(name, 0), True)
    for name in DFI_REGS:
        add(name, "RW", (1 << DFI_BITS[name]) - 1, DFI_MINIMUM.get(name, 0), True)
    for index in range(7):
        add(f"MR[{index}]", "RW", 0x3FFF, 0, True)
    for index in range(8):
        add(f"PART[{index}]", "RW", 0xFFFF, 0, True)
    for index in range(8):
        for klass in range(4):
            add(f"BOUND[{index}][{klass}]", "RW", 0xFFFF)
    for index in range(8):
        for klass in range(4):
            add(f"MAXLAT[{index}][{klass}]", "RO", 0xFFFF)
    for index in range(8):
        add(f"VIOL_CNT[{index}]", "RO", 0xFFFF)
    return access, fields, minimum, drain_only


ACCESS, FIELDS, MINIMUM, DRAIN_ONLY = _access_table()
NAMES = sorted(ACCESS, key=offset)


def unmapped_words(limit=0x1000):
    mapped = {offset(name) for name in NAMES}
    return [address for address in range(0, limit, 4) if address not in mapped]
