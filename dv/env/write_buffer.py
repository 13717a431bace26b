"""Write-buffer occupancy monitor"""

from collections import deque

from .address import LINE_BYTES, OKAY, beat_addresses, burst_response, owner_of

BUFFER_LINES = 8


def makes_dram_access(mask, addr, length, size, burst):
    """False for a burst that is answered with an error and takes no buffer line"""
    return burst_response(mask, addr, length, size, burst) == OKAY


def beat_kinds(mask, addr, length, size, burst):
    """Per beat: "new" when it takes a line, "same" when its line is already taken, "none" without DRAM access"""
    if not makes_dram_access(mask, addr, length, size, burst):
        return ["none"] * length
    kinds = []
    seen = set()
    for beat in beat_addresses(addr, length, size, burst):
        line = beat - beat % LINE_BYTES
        kinds.append("same" if line in seen else "new")
        seen.add(line)
    return kinds


class _Line:
    def __init__(self, taken):
        self.taken = taken
        self.wr_clock = None
        self.free_cycle = None


class WriteBuffer:
    """Line count of one port's write buffer, built from its W handshakes and the WRs on DFI.

    A line is taken by the first W beat that touches it and freed in the
    cycle after its last data clock. The k-th WR of the port on DFI carries
    the k-th line taken, because write lines enter the port stream in the
    order their bursts were accepted and leave the generator in stream
    order. check() judges one cycle's W channel before its handshake is
    applied.
    """

    def __init__(self, port, mask, write_delay, size=BUFFER_LINES):
        self.port = port
        self.mask = mask
        self.write_delay = write_delay
        self.size = size
        self.errors = []
        self.error_count = 0
        self.stats = {"beats": 0, "lines": 0, "wrs": 0, "peak": 0, "full_stalls": 0,
                      "full_stalls_with_data_due": 0, "checked_cycles": 0,
                      "none_beats_full": 0}
        self.clear()

    def clear(self):
        self.bursts = deque()
        self.lines = deque()
        self.unissued = deque()

    def _error(self, cycle, text):
        self.error_count += 1
        if len(self.errors) < 50:
            self.errors.append(f"port {self.port} write buffer: cycle {cycle}: {text}")

    def report(self):
        stats = ", ".join(f"{name} {value}" for name, value in self.stats.items())
        return "\n".join([f"port {self.port} write buffer: {self.error_count} errors, {stats}"] + self.errors)

    @property
    def taken(self):
        return len(self.lines)

    def release(self, cycle):
        while self.lines and self.lines[0].free_cycle is not None and self.lines[0].free_cycle <= cycle:
            self.lines.popleft()

    def aw(self, cycle, addr, length, size, burst):
        self.bursts.append({"cycle": cycle, "kinds": beat_kinds(self.mask, addr, length, size, burst), "index": 0})

    def next_kind(self, cycle):
        """Kind of the next W beat, or None when its AW was not accepted before this cycle"""
        if not self.bursts or self.bursts[0]["cycle"] >= cycle:
            return None
        burst = self.bursts[0]
        return burst["kinds"][burst["index"]]

    def w(self, cycle):
        self.stats["beats"] += 1
        if not self.bursts:
            self._error(cycle, "W beat without an accepted AW")
            return
        burst = self.bursts[0]
        if burst["kinds"][burst["index"]] == "new":
            line = _Line(cycle)
            self.lines.append(line)
            self.unissued.append(line)
            self.stats["lines"] += 1
            self.stats["peak"] = max(self.stats["peak"], len(self.lines))
        burst["index"] += 1
        if burst["index"] == len(burst["kinds"]):
            self.bursts.popleft()

    def wr(self, clock):
        self.stats["wrs"] += 1
        if not self.unissued:
            self._error(clock // 4, f"WR at clock {clock} with no write line taken")
            return
        line = self.unissued.popleft()
        line.wr_clock = clock
        line.free_cycle = (clock + self.write_delay + 3) // 4 + 1

    def check(self, cycle, wvalid, wready):
        kind = self.next_kind(cycle) if wvalid else None
        if kind is None:
            return
        self.stats["checked_cycles"] += 1
        taken = len(self.lines)
        if not wready and taken < self.size:
            self._error(cycle, f"WREADY low for a {kind} beat with {taken} of {self.size} lines taken")
        if wready and kind == "new" and taken >= self.size:
            self._error(cycle, f"W beat accepted into a new line with all {self.size} lines taken")
        if kind == "none" and taken >= self.size:
            self.stats["none_beats_full"] += 1
            if wready:
                self._error(cycle, f"W beat of a burst without DRAM access accepted with all {self.size} lines taken")
        if not wready and taken >= self.size:
            self.stats["full_stalls"] += 1
            if any(line.wr_clock is not None for line in self.lines):
                self.stats["full_stalls_with_data_due"] += 1


class WriteBufferMonitor:
    """WriteBuffer of one port attached to the testbench; checks start with arm()"""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        p = env.params
        self.buffer = WriteBuffer(port, env.part[port], p.tphy_wrlat + p.tphy_wrdata)
        self.armed = False
        self._aw = []
        self._w = []
        self._wvalid = getattr(env.dut, f"axi{port}_wvalid")
        self._wready = getattr(env.dut, f"axi{port}_wready")
        env.axi_listeners.append(self._on_axi)
        env.add_listener(self._on_command)
        env.cycle_listeners.append(self._on_cycle)

    def arm(self, flag=True):
        self.armed = flag

    def _on_axi(self, port, channel, cycle, fields):
        if port != self.port:
            return
        if channel == "aw":
            self._aw.append((cycle, fields[1], fields[2], fields[3], fields[4]))
        elif channel == "w":
            self._w.append(cycle)

    def _on_command(self, cycle, phase, command):
        if command["cmd"] == "WR" and owner_of(self.env.part, command["bank"]) == self.port:
            self.buffer.wr(4 * cycle + phase)

    def _on_cycle(self, cycle):
        buffer = self.buffer
        if self.env.in_reset or int(self.env.dut.rst_n.value) == 0:
            buffer.clear()
            self._aw, self._w = [], []
            return
        buffer.release(cycle)
        if self.armed:
            buffer.check(cycle, int(self._wvalid.value), int(self._wready.value))
        for event in self._aw:
            buffer.aw(*event)
        for _ in self._w:
            buffer.w(cycle)
        self._aw, self._w = [], []
