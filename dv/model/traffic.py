"""Traffic patterns and an ideal port driver for the reference model."""

import random
from collections import deque

from env.address import INCR, burst_lines, map_line, unmap

NUM_REQ = 8
LINE_BYTES = 64
OUTSTANDING = 8
WBUF_LINES = 8


class Burst:
    def __init__(self, write, addr, length=4, size=4, burst=INCR, at=0):
        self.write = write
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.at = at

    def __repr__(self):
        kind = "AW" if self.write else "AR"
        return f"{kind}({self.addr:#x}, {self.length} beats, from cycle {self.at})"


def line_address(mask, bank, row, col):
    return unmap(mask, bank, row, col)


def owned(mask):
    return [bank for bank in range(16) if (mask >> bank) & 1]


def random_traffic(part, rng, count, hit_rate=0.5, write_rate=0.2, ports=range(NUM_REQ), lines=1, gap=0):
    """Per port, bursts of whole lines with the given row-hit and write shares."""
    traffic = {req: [] for req in range(NUM_REQ)}
    for req in ports:
        banks = owned(part[req])
        if not banks:
            continue
        open_rows = {}
        for _ in range(count):
            bank = rng.choice(banks)
            if bank in open_rows and rng.random() < hit_rate:
                row = open_rows[bank]
            else:
                row = rng.randrange(1 << 16)
                while row == open_rows.get(bank):
                    row = rng.randrange(1 << 16)
            open_rows[bank] = row
            col = rng.randrange(0, 128 - lines + 1)
            write = rng.random() < write_rate
            addr = line_address(part[req], bank, row, col)
            at = rng.randrange(gap + 1) if gap else 0
            traffic[req].append(Burst(write, addr, length=4 * lines, at=at))
    return traffic


def adversarial_traffic(part, rng, count, victim, victim_hit_rate=0.5, victim_write_rate=0.2):
    """The victim runs mixed traffic, every other port alternates reads and writes that miss its rows."""
    traffic = random_traffic(part, rng, count, hit_rate=victim_hit_rate, write_rate=victim_write_rate,
                             ports=[victim])
    for req in range(NUM_REQ):
        if req == victim or not owned(part[req]):
            continue
        banks = owned(part[req])
        rows = {bank: 0 for bank in banks}
        for index in range(count):
            bank = banks[index % len(banks)]
            rows[bank] = (rows[bank] + 1 + rng.randrange(7)) & 0xFFFF
            addr = line_address(part[req], bank, rows[bank], rng.randrange(128))
            traffic[req].append(Burst(index % 2 == 1, addr, length=4))
    return traffic


class IdealPorts:
    """AXI masters and port acceptance as the interface specification allows them, without a DUT.

    Every master offers its bursts in order from their 'at' cycle, feeds W at
    one beat a cycle and takes R and B at once unless told to stall. The port
    side accepts within the outstanding limits and write buffer, and returns
    R beats from the cycle after a line completes.
    """

    def __init__(self, model, traffic, rready_stall=None, write_lag=0, launch_lag=0):
        self.model = model
        self.write_lag = write_lag
        self.launch_lag = launch_lag
        self.part = model.part
        self.queue = {req: deque(traffic.get(req, [])) for req in range(NUM_REQ)}
        self.rready_stall = rready_stall or {}
        self.reads = {req: deque() for req in range(NUM_REQ)}
        self.writes = {req: deque() for req in range(NUM_REQ)}
        self.w_pending = {req: deque() for req in range(NUM_REQ)}
        self.read_line_index = {req: 0 for req in range(NUM_REQ)}
        self.write_line_index = {req: 0 for req in range(NUM_REQ)}
        self.read_accesses = {req: [] for req in range(NUM_REQ)}
        self.write_accesses = {req: [] for req in range(NUM_REQ)}
        self.seen_accesses = 0
        self.wbuf_used = {req: 0 for req in range(NUM_REQ)}
        self.beats = {"ar": 0, "aw": 0, "w": 0, "r": 0}

    def _collect(self):
        accesses = self.model.accesses
        while self.seen_accesses < len(accesses):
            access = accesses[self.seen_accesses]
            target = self.write_accesses if access.write else self.read_accesses
            target[access.req].append(access)
            self.seen_accesses += 1

    def busy(self):
        for req in range(NUM_REQ):
            if self.queue[req] or self.reads[req] or self.writes[req]:
                return True
        return False

    def drive(self, cycle, open_ports=True):
        """Report this cycle's handshakes to the model."""
        self._collect()
        for req in range(NUM_REQ):
            self._drive_port(req, cycle, open_ports)

    def _valid_lines(self, req, burst):
        lines = burst_lines(burst.addr, burst.length, burst.size, burst.burst)
        return [line for line in lines if map_line(self.part[req], line) is not None]

    def _drive_port(self, req, cycle, open_ports):
        model = self.model
        queue = self.queue[req]

        if open_ports and queue and queue[0].at + self.launch_lag <= cycle:
            burst = queue[0]
            if burst.write and len(self.writes[req]) < OUTSTANDING:
                queue.popleft()
                model.aw(req, burst.addr, burst.length, burst.size, burst.burst)
                self.beats["aw"] += 1
                state = {"burst": burst, "lines": burst_lines(burst.addr, burst.length, burst.size, burst.burst),
                         "beats": 0, "valid": self._valid_lines(req, burst), "from": cycle + self.write_lag}
                self.writes[req].append(state)
                self.w_pending[req].append(state)
            elif not burst.write and len(self.reads[req]) < OUTSTANDING:
                queue.popleft()
                model.ar(req, burst.addr, burst.length, burst.size, burst.burst)
                self.beats["ar"] += 1
                state = {"burst": burst, "beats": 0, "valid": self._valid_lines(req, burst),
                         "first": self.read_line_index[req]}
                self.read_line_index[req] += len(state["valid"])
                self.reads[req].append(state)

        # one W beat a cycle, into a free write buffer line
        if self.w_pending[req] and self.w_pending[req][0]["from"] <= cycle:
            state = self.w_pending[req][0]
            burst = state["burst"]
            beat = state["beats"]
            new_line = beat % 4 == 0
            released = sum(1 for access in self.write_accesses[req]
                           if access.completion is not None and access.completion < cycle)
            if not new_line or self.wbuf_used[req] - released < WBUF_LINES:
                if new_line:
                    self.wbuf_used[req] += 1
                state["beats"] += 1
                model.w(req)
                self.beats["w"] += 1
                if state["beats"] == burst.length:
                    self.w_pending[req].popleft()
                    state["first"] = self.write_line_index[req]
                    self.write_line_index[req] += len(state["valid"])

        # B once every line of the burst has completed
        if self.writes[req] and "first" in self.writes[req][0]:
            state = self.writes[req][0]
            first, count = state["first"], len(state["valid"])
            done = self.write_accesses[req][first:first + count]
            if len(done) == count and all(a.completion is not None and a.completion < cycle for a in done):
                self.writes[req].popleft()

        # R beats in order, from the cycle after their line completes
        stall = self.rready_stall.get(req)
        if self.reads[req] and not (stall and stall[0] <= cycle < stall[1]):
            state = self.reads[req][0]
            burst = state["burst"]
            line_index = state["beats"] // 4
            access_index = state["first"] + line_index
            accesses = self.read_accesses[req]
            if access_index < len(accesses):
                access = accesses[access_index]
                if access.completion is not None and access.completion < cycle:
                    model.r(req)
                    self.beats["r"] += 1
                    state["beats"] += 1
                    if state["beats"] == burst.length:
                        self.reads[req].popleft()


def run_model(model, traffic, cycles, checker=None, rready_stall=None, on_cycle=None, write_lag=0, launch_lag=0):
    """Drive the model with IdealPorts until traffic ends or the cycle limit, feeding an optional DFI checker."""
    ports = IdealPorts(model, traffic, rready_stall, write_lag, launch_lag)
    while model.cycle < cycles:
        cycle = model.cycle
        ports.drive(cycle, open_ports=model.t0 is not None and cycle >= model.t0)
        for command in model.step():
            if checker is not None:
                checker.feed(command.cycle, command.phase, command.as_dict())
        if on_cycle is not None:
            on_cycle(model, cycle)
        if model.t0 is not None and cycle > model.t0 and not ports.busy() and model.idle():
            break
    return ports
