# Register map and access rules from the interface specification

from dataclasses import dataclass, field

NUM_REQ = 8
NUM_CLASS = 4
NUM_BANK = 16

ID_VALUE = 0x42465901

# CTRL bits
CTRL_INIT_START = 1 << 0
CTRL_DRAIN_REQ = 1 << 1
CTRL_MON_EN = 1 << 2
CTRL_MON_CLEAR = 1 << 3
CTRL_TRAIN_EN = 1 << 4

# STATUS bits
STATUS_INIT_DONE = 1 << 0
STATUS_INIT_BUSY = 1 << 1
STATUS_DRAINED = 1 << 2
STATUS_REF_PENDING = 1 << 3
STATUS_RESEQ_BUSY = 1 << 4

# ERR bits
ERR_RD_MISSING = 1 << 0
ERR_RD_STRAY = 1 << 1
ERR_PART = 1 << 2
ERR_REF_LATE = 1 << 3

# timing registers: name, bits, reset, minimum
TIMING = [
    ("CL", 8, 21, 0),
    ("CWL", 8, 16, 0),
    ("tRCD", 8, 21, 0),
    ("tRP", 8, 21, 0),
    ("tRAS", 8, 47, 0),
    ("tRC", 8, 68, 0),
    ("tRRD_S", 8, 4, 4),
    ("tRRD_L", 8, 8, 0),
    ("tFAW", 8, 31, 0),
    ("tCCD_S", 8, 4, 4),
    ("tCCD_L", 8, 8, 0),
    ("tWTR_S", 8, 4, 0),
    ("tWTR_L", 8, 11, 0),
    ("tWR", 8, 22, 0),
    ("tRTP", 8, 11, 0),
    ("tRTW", 8, 11, 0),
    ("tMRD", 8, 8, 0),
    ("tMOD", 8, 24, 0),
    ("tRFC", 11, 514, 0),
    ("tREFI", 16, 11440, 0),
    ("tXPR", 11, 528, 0),
    ("tZQinit", 11, 1024, 0),
    ("tDLLK", 11, 1024, 0),
    ("T_RESET_CYC", 20, 73340, 0),
    ("T_CKE_CYC", 20, 183350, 0),
]

# DFI timing registers: name, bits, reset, minimum
DFI = [
    ("TPHY_WRLAT", 6, 14, 8),
    ("TPHY_WRDATA", 4, 2, 0),
    ("TRDDATA_EN", 6, 19, 8),
    ("TPHY_RDLAT", 6, 8, 0),
]

MR_RESET = [0x0F74, 0x0001, 0x0028, 0x0000, 0x0000, 0x0400, 0x1000]


def part_reset(req):
    """Bank group req mod 4, bank addresses 2 (req div 4) and one above."""
    bank_group = req % 4
    bank_address = 2 * (req // 4)
    return 0b11 << (bank_group * 4 + bank_address)


@dataclass
class Reg:
    name: str
    addr: int
    access: str
    reset: int
    mask: int = 0
    minimum: int = 0
    drain_only: bool = False


def build_map():
    regs = [
        Reg("ID", 0x000, "RO", ID_VALUE),
        Reg("CTRL", 0x004, "RW", 0x00000014, 0x1F),
        Reg("STATUS", 0x008, "RO", 0),
        Reg("ERR", 0x00C, "W1C", 0, 0xF),
        Reg("ERR_IRQ_EN", 0x010, "RW", 0xF, 0xF),
        Reg("VIOL", 0x014, "W1C", 0, 0xFF),
        Reg("VIOL_IRQ_EN", 0x018, "RW", 0xFF, 0xFF),
        Reg("IRQ_STATUS", 0x01C, "RO", 0),
        Reg("REF_MAX", 0x020, "RO", 0),
        Reg("REF_LIMIT", 0x024, "RW", 0xFFFF, 0xFFFF),
    ]
    for index, (name, bits, reset, minimum) in enumerate(TIMING):
        regs.append(Reg(f"TIMING[{name}]", 0x040 + 4 * index, "RW", reset,
                        (1 << bits) - 1, minimum, True))
    for index, (name, bits, reset, minimum) in enumerate(DFI):
        regs.append(Reg(name, 0x0C0 + 4 * index, "RW", reset, (1 << bits) - 1, minimum, True))
    for index, reset in enumerate(MR_RESET):
        regs.append(Reg(f"MR[{index}]", 0x0E0 + 4 * index, "RW", reset, 0x3FFF, 0, True))
    for req in range(NUM_REQ):
        regs.append(Reg(f"PART[{req}]", 0x100 + 4 * req, "RW", part_reset(req), 0xFFFF, 0, True))
    for req in range(NUM_REQ):
        for cls in range(NUM_CLASS):
            regs.append(Reg(f"BOUND[{req}][{cls}]", 0x200 + 16 * req + 4 * cls, "RW", 0xFFFF,
                            0xFFFF))
    for req in range(NUM_REQ):
        for cls in range(NUM_CLASS):
            regs.append(Reg(f"MAXLAT[{req}][{cls}]", 0x300 + 16 * req + 4 * cls, "RO", 0))
    for req in range(NUM_REQ):
        regs.append(Reg(f"VIOL_CNT[{req}]", 0x380 + 4 * req, "RO", 0))
    return {reg.addr: reg for reg in regs}


REGS = build_map()
BY_NAME = {reg.name: reg for reg in REGS.values()}


def addr_of(name):
    return BY_NAME[name].addr


@dataclass
class Status:
    """Inputs from the other units, as the testbench drives them."""
    init_done: bool = False
    init_busy: bool = False
    reseq_busy: bool = False
    ref_pending: bool = False
    sched_idle: bool = True
    port_idle: int = 0xFF
    wdp_idle: bool = True
    rdp_idle: bool = True
    maxlat: list = field(default_factory=lambda: [[0] * NUM_CLASS for _ in range(NUM_REQ)])
    viol_cnt: list = field(default_factory=lambda: [0] * NUM_REQ)
    ref_max: int = 0


class RegModel:
    """Predicts every APB response from the register rules."""

    def __init__(self, status):
        self.status = status
        self.reset()

    def reset(self):
        self.values = {addr: reg.reset for addr, reg in REGS.items()
                       if reg.access in ("RW", "W1C")}
        self.values[addr_of("CTRL")] = 0x14

    @property
    def drain_req(self):
        return bool(self.values[addr_of("CTRL")] & CTRL_DRAIN_REQ)

    def drained(self):
        s = self.status
        return (self.drain_req and s.sched_idle and s.port_idle == 0xFF and s.wdp_idle
                and s.rdp_idle and not s.ref_pending and not s.reseq_busy)

    def pre_init(self):
        return not self.status.init_done and not self.status.init_busy

    def drain_legal(self):
        return self.drained() or self.pre_init()

    def irq(self):
        err = self.values[addr_of("ERR")] & self.values[addr_of("ERR_IRQ_EN")]
        viol = self.values[addr_of("VIOL")] & self.values[addr_of("VIOL_IRQ_EN")]
        return int(bool(err or viol))

    def status_value(self):
        s = self.status
        return ((STATUS_INIT_DONE if s.init_done else 0)
                | (STATUS_INIT_BUSY if s.init_busy else 0)
                | (STATUS_DRAINED if self.drained() else 0)
                | (STATUS_REF_PENDING if s.ref_pending else 0)
                | (STATUS_RESEQ_BUSY if s.reseq_busy else 0))

    def read(self, addr):
        """Return (data, err) of a read."""
        word = addr & ~3
        reg = REGS.get(word)
        if reg is None:
            return 0, True
        name = reg.name
        if name == "ID":
            return ID_VALUE, False
        if name == "STATUS":
            return self.status_value(), False
        if name == "IRQ_STATUS":
            return self.irq(), False
        if name == "REF_MAX":
            return self.status.ref_max, False
        if name.startswith("MAXLAT"):
            req, cls = divmod((word - 0x300) // 4, NUM_CLASS)
            return self.status.maxlat[req][cls], False
        if name.startswith("VIOL_CNT"):
            return self.status.viol_cnt[(word - 0x380) // 4], False
        if name == "CTRL":
            return self.values[word] & ~(CTRL_INIT_START | CTRL_MON_CLEAR), False
        return self.values[word], False

    def part_bad(self, word, data):
        req = (word - 0x100) // 4
        others = 0
        for other in range(NUM_REQ):
            if other != req:
                others |= self.values[0x100 + 4 * other]
        count = bin(data).count("1")
        return count not in (0, 1, 2, 4, 8, 16) or (data & others) != 0

    def write(self, addr, data, strb=0xF):
        """Apply a write and return (err, effects), effects naming any pulse."""
        word = addr & ~3
        reg = REGS.get(word)
        effects = []
        if reg is None or reg.access == "RO":
            return True, effects
        if strb != 0xF or (data & ~reg.mask) or data < reg.minimum:
            return True, effects
        if reg.drain_only and not self.drain_legal():
            return True, effects
        if reg.name == "CTRL" and (data & CTRL_INIT_START) and not self.drain_legal():
            return True, effects
        if reg.name.startswith("PART") and self.part_bad(word, data):
            self.values[addr_of("ERR")] |= ERR_PART
            effects.append("err_part")
            return True, effects
        if reg.access == "W1C":
            self.values[word] &= ~data
        elif reg.name == "CTRL":
            self.values[word] = data & (CTRL_DRAIN_REQ | CTRL_MON_EN | CTRL_TRAIN_EN)
            if data & CTRL_INIT_START:
                effects.append("init_start")
            if data & CTRL_MON_CLEAR:
                effects.append("mon_clear")
        else:
            self.values[word] = data
        return False, effects
