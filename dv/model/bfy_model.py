"""Butterfly-DMC transaction-level reference model."""

from collections import deque

from env.address import OKAY, beat_addresses, burst_response, map_line

NUM_REQ = 8
NUM_BANK = 16
LINE_BYTES = 64
NEVER = -(10**9)
INIT_MR_ORDER = (3, 6, 5, 4, 2, 1, 0)
CLASS_NAMES = ("open read", "closed read", "open write", "closed write")
SATURATE = 0xFFFF

RBUF_LINES = 8

# Port window: a line enters the stream only while fewer than WINDOW of the port's accesses are between their
# stream entry and WINDOW_RELEASE cycles after their RD or WR is on DFI
WINDOW = 5
WINDOW_RELEASE = 2

# PREA is on DFI no earlier than this many cycles after the due cycle and after the last drained RD or WR
PREA_DELAY = 2


def _round_up4(clock):
    return -(-clock // 4) * 4


def _ceil_div(value, divisor):
    return -(-value // divisor)


class Access:
    def __init__(self, req, write, bank, row, col, line_addr, stream_cycle):
        self.req = req
        self.write = write
        self.bank = bank
        self.row = row
        self.col = col
        self.line_addr = line_addr
        self.stream_cycle = stream_cycle
        self.entry_cycle = stream_cycle + 2
        self.start = None
        self.closed = None
        self.reclassified = False
        self.cas_clock = None
        self.completion = None

    @property
    def klass(self):
        return (2 if self.write else 0) + (1 if self.closed else 0)

    @property
    def latency(self):
        if self.completion is None:
            return None
        return self.completion - self.start

    def __repr__(self):
        kind = "WR" if self.write else "RD"
        return (f"Access(req {self.req} {kind} bank {self.bank} row {self.row:#x} col {self.col}, "
                f"entry {self.entry_cycle}, start {self.start}, class {self.klass}, "
                f"cas {self.cas_clock}, done {self.completion})")


class Command:
    def __init__(self, cycle, phase, cmd, bank=None, row=None, col=None, req=None, mr=None, value=None):
        self.cycle = cycle
        self.phase = phase
        self.cmd = cmd
        self.bank = bank
        self.row = row
        self.col = col
        self.req = req
        self.mr = mr
        self.value = value

    @property
    def clock(self):
        return 4 * self.cycle + self.phase

    def as_dict(self):
        command = {"cmd": self.cmd, "error": None}
        if self.cmd in ("ACT", "PRE", "RD", "WR"):
            command["bank"] = self.bank
        if self.cmd == "ACT":
            command["row"] = self.row
        if self.cmd in ("RD", "WR"):
            command["col"] = self.col << 3
        if self.cmd == "MRS":
            command["mr"] = self.mr
            command["value"] = self.value
        if self.req is not None:
            command["req"] = self.req
        return command

    def describe(self):
        text = f"{self.cmd} phase {self.phase}"
        if self.bank is not None:
            text += f" bank {self.bank}"
        if self.cmd == "ACT":
            text += f" row {self.row:#x}"
        if self.cmd in ("RD", "WR"):
            text += f" col {self.col}"
        if self.cmd == "MRS":
            text += f" MR{self.mr} {self.value:#06x}"
        if self.req is not None:
            text += f" (requestor {self.req})"
        return text

    def __repr__(self):
        return f"Command(cycle {self.cycle}, {self.describe()})"


class _Burst:
    """One AR or AW burst seen at a port, split into its lines."""

    def __init__(self, cycle, addr, length, size, burst, mask, write):
        self.cycle = cycle
        self.write = write
        self.length = length
        self.beat_line = []
        self.lines = []
        self.fixed = burst_response(mask, addr, length, size, burst) != OKAY
        self.beats_seen = 0
        if self.fixed:
            self.beat_line = [None] * length
            return

        index_of = {}
        for beat, address in enumerate(beat_addresses(addr, length, size, burst)):
            line_addr = address - address % LINE_BYTES
            if line_addr not in index_of:
                index_of[line_addr] = len(self.lines)
                self.lines.append({
                    "addr": line_addr,
                    "map": map_line(mask, line_addr),
                    "last_beat": beat,
                    "ready": None,
                    "reserved": False,
                })
            self.lines[index_of[line_addr]]["last_beat"] = beat
            self.beat_line.append(index_of[line_addr])


class _Port:
    """Port stream of one requestor: line entry order and read-return buffer."""

    def __init__(self):
        self.read_lines = deque()
        self.write_lines = deque()
        self.w_bursts = deque()
        self.r_bursts = deque()
        self.r_beat = 0
        self.rbuf_used = 0
        self.rbuf_frees = []


class _Generator:
    def __init__(self):
        self.queue = deque()
        self.last_cas_cycle = NEVER
        self.last_cmd_cycle = NEVER
        self.recent = deque(maxlen=4)


class _Refresh:
    def __init__(self, number, due):
        self.number = number
        self.due = due
        self.drain = None
        self.prea_clock = None
        self.ref_clock = None
        self.end_clock = None


class BfyModel:
    """Cycle-stepped model of Butterfly-DMC, fed with the events seen at its ports.

    Call the event methods for every handshake of the current cycle (the
    cycle whose closing clock edge completes it), then step(), which returns
    the commands predicted on DFI in that cycle and advances to the next one.
    Event methods: ar(), aw(), w(), r(), init_complete(), train_done().

    reading is accepted from callers written while the port window and the
    PREA cycle were open points. The specification now fixes them, and the
    model follows it whatever is passed.

    T0 with training is taken as the cycle after dfi_train_done is first
    seen high, and dfi_train_start as rising in the first cycle whose first
    clock is at or after the end of the tZQinit and tDLLK waits.
    """

    def __init__(self, params, train_en=True, part=None, first_cycle=0, reading=None):
        self.params = params
        self.train_en = train_en
        self.part = list(part if part is not None else params.part)
        self.cycle = first_cycle

        self.ports = [_Port() for _ in range(NUM_REQ)]
        self.gens = [_Generator() for _ in range(NUM_REQ)]
        self.accesses = []
        self.completed = []
        self.commands = []
        self.refreshes = []
        self.notes = []
        self._pending_events = []

        self.open_row = [None] * NUM_BANK
        self.bank_act = [NEVER] * NUM_BANK
        self.bank_pre = [NEVER] * NUM_BANK
        self.bank_rd = [NEVER] * NUM_BANK
        self.bank_wr = [NEVER] * NUM_BANK
        self.last_ref = NEVER
        self.group_act = [NEVER] * 4
        self.group_cas = [NEVER] * 4
        self.group_wr = [NEVER] * 4
        self.last_rd = NEVER
        self.act_history = []

        self.init_complete_cycle = None
        self.train_done_cycle = None
        self.init_schedule = {}
        self.events = {}
        self.t0 = None
        self.refresh = None
        self.refresh_count = 0
        self.bus_free = NEVER

    # timing shorthands

    def _p(self, name):
        return getattr(self.params, name)

    @property
    def write_done_delay(self):
        return self._p("tphy_wrlat") + self._p("tphy_wrdata") + 3

    @property
    def read_done_delay(self):
        return self._p("trddata_en") + self._p("tphy_rdlat") + 3

    # port events of the current cycle

    def ar(self, req, addr, length, size, burst):
        """AR handshake; length in beats (ARLEN + 1)."""
        self._pending_events.append(("ar", req, addr, length, size, burst))

    def aw(self, req, addr, length, size, burst):
        self._pending_events.append(("aw", req, addr, length, size, burst))

    def w(self, req):
        self._pending_events.append(("w", req))

    def r(self, req):
        self._pending_events.append(("r", req))

    def init_complete(self):
        """dfi_init_complete seen high during the init handshake in this cycle."""
        if self.init_complete_cycle is None:
            self.init_complete_cycle = self.cycle
            self._plan_init()

    def train_done(self):
        """dfi_train_done seen high while dfi_train_start is high, in this cycle."""
        if self.train_done_cycle is None and "train_start" in self.events:
            self.train_done_cycle = self.cycle
            self.t0 = self.cycle + 1
            self.events["t0"] = self.t0

    def set_t0(self, t0):
        """Skip initialization: the refresh schedule starts in cycle t0."""
        self.t0 = t0
        self.events["t0"] = t0

    def _apply_events(self, cycle):
        events = sorted(self._pending_events, key=lambda event: "ar aw w r".split().index(event[0]))
        self._pending_events = []
        for event in events:
            kind, req = event[0], event[1]
            port = self.ports[req]
            if kind in ("ar", "aw"):
                burst = _Burst(cycle, *event[2:], self.part[req], kind == "aw")
                if kind == "ar":
                    port.r_bursts.append(burst)
                    for index, line in enumerate(burst.lines):
                        line["ready"] = cycle + 1 + index
                        port.read_lines.append(line)
                else:
                    port.w_bursts.append(burst)
                    port.write_lines.extend(burst.lines)
            elif kind == "w":
                while port.w_bursts and port.w_bursts[0].beats_seen >= port.w_bursts[0].length:
                    port.w_bursts.popleft()
                if not port.w_bursts:
                    self.notes.append(f"cycle {cycle}: W beat on port {req} without an open AW burst")
                    continue
                burst = port.w_bursts[0]
                beat = burst.beats_seen
                burst.beats_seen += 1
                index = burst.beat_line[beat]
                if index is not None and burst.lines[index]["last_beat"] == beat:
                    burst.lines[index]["ready"] = cycle + 1
                if burst.beats_seen >= burst.length:
                    port.w_bursts.popleft()
            elif kind == "r":
                if not port.r_bursts:
                    self.notes.append(f"cycle {cycle}: R beat on port {req} without an open AR burst")
                    continue
                burst = port.r_bursts[0]
                beat = port.r_beat
                index = burst.beat_line[beat]
                if index is not None:
                    line = burst.lines[index]
                    if line["last_beat"] == beat and line["reserved"]:
                        port.rbuf_frees.append(cycle + 1)
                port.r_beat += 1
                if port.r_beat >= burst.length:
                    port.r_bursts.popleft()
                    port.r_beat = 0

    # initialization

    def _plan_init(self):
        p = self.params
        start = self.init_complete_cycle
        reset_rise = start + 1 + p.T_RESET_CYC
        cke_rise = reset_rise + p.T_CKE_CYC
        self.events["reset_n_rise"] = reset_rise
        self.events["cke_rise"] = cke_rise

        clock = _round_up4(4 * cke_rise + p.tXPR)
        for index, mr in enumerate(INIT_MR_ORDER):
            self.init_schedule[clock] = Command(clock // 4, 0, "MRS", mr=mr, value=p.mr[mr])
            if mr == 0:
                mr0_clock = clock
            if index + 1 < len(INIT_MR_ORDER):
                clock = _round_up4(clock + p.tMRD)
        zq_clock = _round_up4(mr0_clock + p.tMOD)
        self.init_schedule[zq_clock] = Command(zq_clock // 4, 0, "ZQCL")
        wait_end = max(zq_clock + p.tZQinit, mr0_clock + p.tDLLK)
        ready_cycle = _ceil_div(wait_end, 4)
        if self.train_en:
            self.events["train_start"] = ready_cycle
        else:
            self.t0 = ready_cycle
            self.events["t0"] = ready_cycle

    # refresh schedule

    def _due_cycle(self, number):
        return self.t0 + _ceil_div(number * self._p("tREFI"), 4)

    def _pending(self, cycle):
        """True while refresh blocks new PRE, ACT and post-due RD or WR."""
        refresh = self.refresh
        if refresh is None or cycle < refresh.due:
            return False
        return refresh.end_clock is None or 4 * cycle < refresh.end_clock

    def _class_pending(self, cycle):
        refresh = self.refresh
        if refresh is None:
            return False
        return refresh.due <= cycle and (refresh.end_clock is None or 4 * cycle < refresh.end_clock)

    # command generators

    def _slot(self, req, cycle):
        """Command of the requestor's current access and its FIFO entry clock, or None."""
        gen = self.gens[req]
        if not gen.queue or gen.queue[0].start is None:
            return None
        access = gen.queue[0]
        bank = access.bank
        p = self.params

        if self.open_row[bank] == access.row:
            cmd = "WR" if access.write else "RD"
        elif self.open_row[bank] is None:
            cmd = "ACT"
        else:
            cmd = "PRE"

        if self._pending(cycle) and self.refresh.prea_clock is None:
            if cmd not in ("RD", "WR") or access not in self.refresh.drain:
                return None

        d = max(access.start, gen.last_cmd_cycle)
        entry = 4 * (d + 2)
        if cmd == "ACT":
            entry = max(entry, self.bank_pre[bank] + p.tRP, self.bank_act[bank] + p.tRC, self.last_ref + p.tRFC)
        elif cmd == "PRE":
            entry = max(entry, self.bank_act[bank] + p.tRAS, self.bank_rd[bank] + p.tRTP,
                        self.bank_wr[bank] + p.CWL + 4 + p.tWR)
        else:
            entry = max(entry, self.bank_act[bank] + p.tRCD)
        return entry, cmd, access

    def _rank_legal(self, cmd, bank, clock):
        p = self.params
        group = bank >> 2
        if cmd == "ACT":
            for other in range(4):
                gap = p.tRRD_L if other == group else p.tRRD_S
                if clock < self.group_act[other] + gap:
                    return False
            if len(self.act_history) >= 4 and clock < self.act_history[-4] + p.tFAW:
                return False
            return True
        if cmd in ("RD", "WR"):
            for other in range(4):
                gap = p.tCCD_L if other == group else p.tCCD_S
                if clock < self.group_cas[other] + gap:
                    return False
            if cmd == "RD":
                for other in range(4):
                    gap = p.CWL + 4 + (p.tWTR_L if other == group else p.tWTR_S)
                    if clock < self.group_wr[other] + gap:
                        return False
            elif clock < self.last_rd + p.tRTW:
                return False
            return True
        return True

    # one cycle

    def step(self):
        """Predict the DFI commands of the current cycle, then move to the next cycle."""
        cycle = self.cycle
        issued = []

        maintenance = self._maintenance(cycle)
        if maintenance is not None:
            issued.append(maintenance)
        else:
            issued = self._arbitrate(cycle)

        for command in issued:
            self._apply(command)
        self._enter_generators(cycle)
        self._start_refresh(cycle)
        self._stream(cycle)
        self._apply_events(cycle)

        self.commands.extend(issued)
        self.cycle += 1
        return issued

    def _maintenance(self, cycle):
        clock = 4 * cycle
        if clock in self.init_schedule:
            return self.init_schedule.pop(clock)
        refresh = self.refresh
        if refresh is None or cycle < refresh.due:
            return None
        if refresh.ref_clock == clock:
            return Command(cycle, 0, "REF")
        if refresh.prea_clock is not None or cycle < refresh.due + PREA_DELAY:
            return None

        for access in refresh.drain:
            if access.cas_clock is None or cycle < access.cas_clock // 4 + PREA_DELAY:
                return None
        p = self.params
        if clock < self.last_ref + p.tRFC:
            return None
        for bank in range(NUM_BANK):
            if self.open_row[bank] is None:
                continue
            earliest = max(self.bank_act[bank] + p.tRAS, self.bank_rd[bank] + p.tRTP,
                           self.bank_wr[bank] + p.CWL + 4 + p.tWR)
            if clock < earliest:
                return None
        # Book the REF now, so that every ACT that waits for the refresh takes the end of tRFC as its entry clock.
        refresh.prea_clock = clock
        refresh.ref_clock = _round_up4(clock + p.tRP)
        refresh.end_clock = refresh.ref_clock + p.tRFC
        self.last_ref = refresh.ref_clock
        self.bus_free = refresh.end_clock
        return Command(cycle, 0, "PREA")

    def _arbitrate(self, cycle):
        slots = []
        for req in range(NUM_REQ):
            slot = self._slot(req, cycle)
            if slot is not None and slot[0] <= 4 * cycle + 3:
                slots.append((slot[0], req, slot[1], slot[2]))
        if not slots:
            return []
        slots.sort(key=lambda slot: (slot[0], slot[1]))

        candidates = []
        for kinds in (("ACT",), ("RD", "WR"), ("PRE",)):
            for slot in slots:
                if slot[2] in kinds:
                    candidates.append(slot)
                    break
        candidates.sort(key=lambda slot: (slot[0], slot[1]))

        taken = set()
        issued = []
        bus_free = self.bus_free
        for entry, req, cmd, access in candidates:
            for phase in range(4):
                clock = 4 * cycle + phase
                if phase in taken or clock < entry or clock < bus_free:
                    continue
                if not self._rank_legal(cmd, access.bank, clock):
                    continue
                taken.add(phase)
                col = access.col if cmd in ("RD", "WR") else None
                row = access.row if cmd == "ACT" else None
                issued.append(Command(cycle, phase, cmd, bank=access.bank, row=row, col=col, req=req))
                break
        issued.sort(key=lambda command: command.phase)
        return issued

    def _apply(self, command):
        clock = command.clock
        cmd = command.cmd
        p = self.params
        if cmd == "PREA":
            for bank in range(NUM_BANK):
                self.open_row[bank] = None
                self.bank_pre[bank] = clock
            return
        if cmd == "REF":
            self.refreshes.append(self.refresh)
            return
        if cmd in ("MRS", "ZQCL"):
            return

        bank = command.bank
        group = bank >> 2
        gen = self.gens[command.req]
        gen.last_cmd_cycle = command.cycle
        if cmd == "ACT":
            self.open_row[bank] = command.row
            self.bank_act[bank] = clock
            self.group_act[group] = clock
            self.act_history = (self.act_history + [clock])[-4:]
        elif cmd == "PRE":
            self.open_row[bank] = None
            self.bank_pre[bank] = clock
        else:
            self.group_cas[group] = clock
            if cmd == "WR":
                self.group_wr[group] = clock
                self.bank_wr[bank] = clock
            else:
                self.last_rd = clock
                self.bank_rd[bank] = clock
            access = gen.queue.popleft()
            gen.recent.append(access)
            access.cas_clock = clock
            delay = self.write_done_delay if access.write else self.read_done_delay
            access.completion = (clock + delay) // 4
            self.completed.append(access)
            gen.last_cas_cycle = command.cycle
            if gen.queue and gen.queue[0].entry_cycle <= command.cycle:
                self._begin(gen.queue[0])

    def _begin(self, access):
        """Make an access its generator's current one and take its start and class."""
        gen = self.gens[access.req]
        access.start = max(access.entry_cycle, gen.last_cas_cycle)
        row_open = self.open_row[access.bank] == access.row
        pending = self._class_pending(access.start)
        access.closed = pending or not row_open
        access.reclassified = pending and row_open

    def _start_refresh(self, cycle):
        if self.t0 is None:
            return
        refresh = self.refresh
        if refresh is not None and refresh.end_clock is not None and 4 * (cycle + 1) >= refresh.end_clock:
            self.refresh = None
            refresh = None
        if refresh is None:
            number = self.refresh_count + 1
            due = self._due_cycle(number)
            if due == cycle + 1:
                self.refresh = _Refresh(number, due)
                self.refresh_count = number
                self.refresh.drain = [
                    gen.queue[0] for gen in self.gens
                    if gen.queue and gen.queue[0].start is not None and gen.queue[0].start < due
                    and self.open_row[gen.queue[0].bank] == gen.queue[0].row
                ]
            elif due <= cycle:
                # Keep the queued refresh's own due cycle, so that its PREA and REF_MAX count from it.
                self.notes.append(f"refresh {number} fell due in cycle {due} while refresh {number - 1} was pending")
                self.refresh = _Refresh(number, due)
                self.refresh_count = number
                self.refresh.drain = []

    # port stream and generator entry

    def _stream(self, cycle):
        for req in range(NUM_REQ):
            port = self.ports[req]
            gen = self.gens[req]

            while port.read_lines and port.read_lines[0]["map"] is None:
                port.read_lines.popleft()
            while port.write_lines and port.write_lines[0]["map"] is None:
                port.write_lines.popleft()

            frees = [free for free in port.rbuf_frees if free <= cycle]
            if frees:
                port.rbuf_used -= len(frees)
                port.rbuf_frees = [free for free in port.rbuf_frees if free > cycle]

            held = len(gen.queue) + sum(1 for access in gen.recent if access.cas_clock // 4 + WINDOW_RELEASE > cycle)
            if held >= WINDOW:
                continue

            line = None
            write = False
            if port.write_lines and port.write_lines[0]["ready"] is not None and port.write_lines[0]["ready"] <= cycle:
                line = port.write_lines.popleft()
                write = True
            elif (port.read_lines and port.read_lines[0]["ready"] <= cycle
                  and port.rbuf_used < RBUF_LINES):
                line = port.read_lines.popleft()
                line["reserved"] = True
                port.rbuf_used += 1
            if line is None:
                continue
            bank, row, col = line["map"]
            access = Access(req, write, bank, row, col, line["addr"], cycle)
            gen.queue.append(access)
            self.accesses.append(access)

    def _enter_generators(self, cycle):
        for gen in self.gens:
            if gen.queue and gen.queue[0].start is None and gen.queue[0].entry_cycle <= cycle:
                self._begin(gen.queue[0])

    # results

    def latencies(self, req=None, klass=None):
        return [access.latency for access in self.completed
                if (req is None or access.req == req) and (klass is None or access.klass == klass)]

    def maxlat(self, upto=None):
        """MAXLAT[r][k] as the monitor holds it at the end of cycle upto."""
        table = [[0] * 4 for _ in range(NUM_REQ)]
        for access in self.completed:
            if upto is not None and access.completion > upto:
                continue
            value = min(access.latency, SATURATE)
            table[access.req][access.klass] = max(table[access.req][access.klass], value)
        return table

    def violations(self, bounds, upto=None):
        """VIOL_CNT[r]: accesses whose age passed the bound of their class by cycle upto."""
        counts = [0] * NUM_REQ
        for access in self.accesses:
            if access.start is None:
                continue
            bound = bounds[access.req][access.klass]
            if access.completion is not None and (upto is None or access.completion <= upto):
                over = access.latency > bound
            else:
                over = upto is not None and upto - access.start > bound
            if over:
                counts[access.req] = min(counts[access.req] + 1, SATURATE)
        return counts

    def ref_max(self):
        delays = [refresh.ref_clock // 4 - refresh.due for refresh in self.refreshes]
        return max(delays, default=0)

    def idle(self):
        if any(gen.queue for gen in self.gens):
            return False
        return not any(port.read_lines or port.write_lines for port in self.ports)

    def next_cycle_has_entry(self):
        return any(gen.queue for gen in self.gens)


def command_key(command):
    """Fields that must match between prediction and DFI, from a Command or a decoded dict."""
    if isinstance(command, Command):
        command = command.as_dict()
    name = command["cmd"]
    key = [name]
    if name in ("ACT", "PRE", "RD", "WR"):
        key.append(command["bank"])
    if name == "ACT":
        key.append(command["row"])
    if name in ("RD", "WR"):
        key.append(command["col"])
    if name == "MRS":
        key += [command["mr"], command["value"]]
    return tuple(key)


def describe_key(phase, key):
    name = key[0]
    text = f"{name} phase {phase}"
    if name in ("ACT", "PRE", "RD", "WR"):
        text += f" bank {key[1]}"
    if name == "ACT":
        text += f" row {key[2]:#x}"
    if name in ("RD", "WR"):
        text += f" col {key[2] >> 3}"
    if name == "MRS":
        text += f" MR{key[1]} {key[2]:#06x}"
    return text


class Comparator:
    """Compares the DUT's DFI commands with the model's prediction, cycle by cycle."""

    def __init__(self, model, keep=20):
        self.model = model
        self.mismatches = []
        self.mismatch_count = 0
        self.cycles = 0
        self.commands = 0
        self.keep = keep

    def check(self, cycle, seen, expected):
        """seen: list of (phase, decoded dict); expected: list of Command. Returns the mismatch text or None."""
        self.cycles += 1
        self.commands += len(expected)
        want = {command.phase: command_key(command) for command in expected}
        got = {phase: command_key(command) for phase, command in seen}
        if want == got:
            return None
        phases = sorted(set(want) | set(got))
        parts = []
        for phase in phases:
            if want.get(phase) != got.get(phase):
                expected_text = describe_key(phase, want[phase]) if phase in want else f"nothing at phase {phase}"
                seen_text = describe_key(phase, got[phase]) if phase in got else f"nothing at phase {phase}"
                parts.append(f"expected {expected_text}, seen {seen_text}")
        text = f"cycle {cycle}: " + "; ".join(parts)
        self.mismatch_count += 1
        if len(self.mismatches) < self.keep:
            self.mismatches.append(text)
        return text

    @property
    def first(self):
        return self.mismatches[0] if self.mismatches else None

    def report(self):
        head = (f"model comparison: {self.cycles} cycles, {self.commands} predicted commands, "
                f"{self.mismatch_count} mismatching cycles")
        return "\n".join([head] + self.mismatches)
