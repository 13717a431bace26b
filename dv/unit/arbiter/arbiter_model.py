"""Global FIFO placement model, after the interface specification.

Sections used: "Time and numbering", "Command encoding", "Global FIFO
arbitration" and the rank constraint table. Clocks are absolute DFI clocks.
A command placed in cycle c at phase p is on DFI at clock 4 (c + 1) + p, and
a slot written with enter phase p in cycle c has entry clock 4 (c + 1) + p.
"""

from dataclasses import dataclass, field

NUM_PHASE = 4
BANKS_PER_BG = 4

CMD = {
    "NOP": 0, "ACT": 1, "RD": 2, "WR": 3, "PRE": 4,
    "PREA": 5, "REF": 6, "MRS": 7, "ZQCL": 8,
}
CMD_NAME = {code: name for name, code in CMD.items()}

# Rank timing of the reset parameter set (DDR4-2933)
RESET_TIMING = {
    "CWL": 16, "tRRD_S": 4, "tRRD_L": 8, "tFAW": 31, "tCCD_S": 4,
    "tCCD_L": 8, "tWTR_S": 4, "tWTR_L": 11, "tRTW": 11,
}


def bank_group(bank):
    return bank // BANKS_PER_BG


@dataclass
class Command:
    cmd: str
    req: int = 0
    bank: int = 0
    row: int = 0
    col: int = 0
    buf_idx: int = 0
    mr_value: int = 0

    def key(self):
        return (CMD[self.cmd], self.req, self.bank, self.row, self.col,
                self.buf_idx, self.mr_value)


@dataclass
class Entry:
    command: Command
    entry_clock: int

    def age(self):
        return (self.entry_clock, self.command.req)


@dataclass
class Placed:
    clock: int
    cmd: str
    group: int


@dataclass
class ArbiterModel:
    num_req: int
    timing: dict
    cycle: int = 0
    slots: list = field(default_factory=list)
    history: list = field(default_factory=list)
    displaced: int = 0

    def __post_init__(self):
        self.slots = [None] * self.num_req

    def busy(self):
        return [slot is not None for slot in self.slots]

    def legal(self, entry, clock, placed_now):
        """Rank rule of the specification against every earlier command."""
        t = self.timing
        group = bank_group(entry.command.bank)
        earlier = [h for h in self.history + placed_now if h.clock < clock]
        kind = entry.command.cmd
        if clock < entry.entry_clock:
            return False
        if kind == "ACT":
            acts = [h for h in earlier if h.cmd == "ACT"]
            for h in acts:
                gap = t["tRRD_L"] if h.group == group else t["tRRD_S"]
                if clock < h.clock + gap:
                    return False
            if len(acts) >= 4:
                fourth = sorted(h.clock for h in acts)[-4]
                if clock < fourth + t["tFAW"]:
                    return False
            return True
        if kind in ("RD", "WR"):
            for h in earlier:
                if h.cmd in ("RD", "WR"):
                    gap = t["tCCD_L"] if h.group == group else t["tCCD_S"]
                    if clock < h.clock + gap:
                        return False
                if kind == "RD" and h.cmd == "WR":
                    wtr = t["tWTR_L"] if h.group == group else t["tWTR_S"]
                    if clock < h.clock + t["CWL"] + 4 + wtr:
                        return False
                if kind == "WR" and h.cmd == "RD":
                    if clock < h.clock + t["tRTW"]:
                        return False
            return True
        return True

    def step(self, entries=None, withdraws=(), own=False, maint=None):
        """Advance one cycle and return the four phases placed in it.

        entries maps a requestor to (Command, enter phase). maint is a
        (Command, phase) pair from the refresh engine.
        """
        entries = entries or {}
        base = NUM_PHASE * (self.cycle + 1)
        for req, (command, phase) in entries.items():
            if self.slots[req] is not None:
                raise ValueError(f"requestor {req} entered while its slot is held")
            command.req = req
            self.slots[req] = Entry(command, base + phase)
        for req in withdraws:
            self.slots[req] = None

        phases = [None] * NUM_PHASE
        placed_now = []
        if maint is not None:
            command, phase = maint
            phases[phase] = command
        elif not own:
            live = sorted((e for e in self.slots if e is not None), key=Entry.age)
            candidates = []
            act = [e for e in live if e.command.cmd == "ACT"]
            rdwr = [e for e in live if e.command.cmd in ("RD", "WR")]
            pre = [e for e in live if e.command.cmd == "PRE"
                   and any(base + q >= e.entry_clock for q in range(NUM_PHASE))]
            for kind in (act, rdwr, pre):
                if kind:
                    candidates.append(kind[0])
            for entry in sorted(candidates, key=Entry.age):
                legal = [q for q in range(NUM_PHASE)
                         if self.legal(entry, base + q, placed_now)]
                if legal and phases[legal[0]] is not None:
                    self.displaced += 1
                for q in range(NUM_PHASE):
                    if phases[q] is None and self.legal(entry, base + q, placed_now):
                        phases[q] = entry.command
                        placed_now.append(Placed(base + q, entry.command.cmd,
                                                 bank_group(entry.command.bank)))
                        self.slots[entry.command.req] = None
                        break

        for q, command in enumerate(phases):
            if command is not None and command.cmd in ("ACT", "RD", "WR"):
                self.history.append(Placed(base + q, command.cmd,
                                           bank_group(command.bank)))
        self.history = [h for h in self.history if h.clock > base - 1024]
        self.cycle += 1
        return phases


def dfi_pins(command):
    """DFI command signals of one phase, per the "Command encoding" table."""
    if command is None:
        return {"cs_n": 1, "act_n": 1}
    address = 0
    act_n = 1
    name = command.cmd

    def bits(ras, cas, we):
        return (ras << 16) | (cas << 15) | (we << 14)

    if name == "ACT":
        act_n = 0
        address = command.row & 0xFFFF
    elif name in ("RD", "WR"):
        address = bits(1, 0, 1 if name == "RD" else 0)
        address |= (command.col << 3) | (1 << 12)
    elif name == "PRE":
        address = bits(0, 1, 0)
    elif name == "PREA":
        address = bits(0, 1, 0) | (1 << 10)
    elif name == "REF":
        address = bits(0, 0, 1)
    elif name == "MRS":
        address = bits(0, 0, 0) | (command.mr_value & 0x3FFF)
    elif name == "ZQCL":
        address = bits(1, 1, 0) | (1 << 10)
    pins = {"cs_n": 0, "act_n": act_n, "address": address}
    if name not in ("PREA", "REF", "ZQCL"):
        pins["bank"] = command.bank & 0x3
        pins["bg"] = command.bank >> 2
    return pins
