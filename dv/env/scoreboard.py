"""Data scoreboard of one AXI port, fed by passive channel monitors.

The scoreboard keeps the port's memory image byte by byte, checks every R
beat (data on the active lanes, rid, rlast, rresp) and every B response
(bid, bresp), in AR and AW order. A read whose AR meets a write that has not
yet sent B may return the old or the new data, as the same-address rule of
the specification allows, so such bytes accept either.

API
    PortScoreboard(port, mask, background=None)
        mask: the port's bank mask. background(bank, row, col_burst) -> 64
        bytes gives the contents of never-written lines; None leaves them
        unchecked. check_wlast (default True) can be cleared for stimulus
        that drives WLAST wrong on purpose.
    on_aw(cycle, awid, addr, length, size, burst), on_w(cycle, data, strb, last),
    on_b(cycle, bid, resp), on_ar(cycle, arid, addr, length, size, burst),
    on_r(cycle, rid, data, resp, last)
        length in beats (AxLEN + 1), size as AxSIZE, burst 0 FIXED 1 INCR 2 WRAP
        3 reserved. A burst whose start is out of range ends DECERR, and a
        burst that makes no DRAM access ends SLVERR (address.burst_response);
        both have zero read data and write nothing.
    expect_line_error(line_addr)
        The next read of that line may end SLVERR with zero data (a dropped
        DFI burst); it must, once, before the run ends.
    check_dram(rank) -> number of bytes compared
        Every committed byte must sit in the DRAM model at the location the
        address map gives for this port, which is how traffic landing in a
        bank outside the partition is caught.
    forget(), reset()
        Contents unknown from now on (after a DRAM reset or a partition
        change); reset() also drops every outstanding burst.
    idle(), errors, error_count, counts, read_latencies, write_latencies
        (lists of (request cycle, response cycle, beats)), report(),
        assert_clean()
    LineChecker(env, ports=range(8))
        Pairs every RD and WR on DFI with the read or write line it serves,
        in stream order, and checks the earliest cycles of the Port stream
        and Responses sections, the read-return buffer limit, and that a RD
        or WR in a refresh hold serves an access that can have started
        before the due cycle. finish() reports lines that never reached DFI.
"""

from collections import deque

from .address import DECERR, EXOKAY, LINE_BYTES, OKAY, SLVERR, beat_addresses, beat_lanes, burst_lines, burst_response, map_line, owner_of

RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}


class PortScoreboard:
    def __init__(self, port, mask, background=None):
        self.port = port
        self.mask = mask
        self.background = background
        self.history = {}
        self.committed = {}
        self.errors = []
        self.error_count = 0
        self.counts = {"r_beats": 0, "b": 0, "w_beats": 0, "reads": 0, "writes": 0, "checked_bytes": 0, "error_lines": 0}
        self.read_latencies = []
        self.write_latencies = []
        self.error_lines = {}
        self.check_wlast = True
        self.reset()

    def reset(self):
        self.aw_queue = deque()
        self.w_queue = deque()
        self.b_queue = deque()
        self.ar_queue = deque()

    def forget(self):
        self.history = {}
        self.committed = {}
        self.background = None

    def set_mask(self, mask):
        self.mask = mask
        self.forget()

    def _error(self, cycle, text):
        self.error_count += 1
        if len(self.errors) < 50:
            self.errors.append(f"port {self.port}: cycle {cycle}: {text}")

    def report(self):
        c = self.counts
        lines = [
            f"port {self.port}: {self.error_count} errors, {c['reads']} reads ({c['r_beats']} beats), "
            f"{c['writes']} writes ({c['w_beats']} beats), {c['checked_bytes']} bytes checked"
        ]
        return "\n".join(lines + self.errors)

    def assert_clean(self):
        if self.error_count:
            raise AssertionError(self.report())

    def idle(self):
        return not (self.aw_queue or self.b_queue or self.ar_queue)

    def expect_line_error(self, line_addr):
        self.error_lines[line_addr] = self.error_lines.get(line_addr, 0) + 1

    def final_check(self, cycle):
        for line, count in self.error_lines.items():
            if count:
                self._error(cycle, f"line 0x{line:x} was expected to end SLVERR after a dropped DFI burst, and did not")
        self.error_lines = {}

    # burst description

    def _burst(self, ident, addr, length, size, burst):
        beats = beat_addresses(addr, length, size, burst)
        resp = burst_response(self.mask, addr, length, size, burst)
        return {"id": ident, "addr": addr, "length": length, "size": size, "burst": burst,
                "beats": beats, "resp": resp, "index": 0, "no_access": resp != OKAY}

    # write side

    def on_aw(self, cycle, awid, addr, length, size, burst):
        record = self._burst(awid, addr, length, size, burst)
        record["cycle"] = cycle
        record["writes"] = []
        self.aw_queue.append(record)
        self.w_queue.append(record)
        self.counts["writes"] += 1

    def on_w(self, cycle, data, strb, last):
        self.counts["w_beats"] += 1
        if not self.w_queue:
            self._error(cycle, "W beat accepted without an accepted AW")
            return
        record = self.w_queue[0]
        index = record["index"]
        beat = record["beats"][index]
        if self.check_wlast and bool(last) != (index == record["length"] - 1):
            self._error(cycle, f"W beat {index} of {record['length']} with wlast {last}")

        if not record["no_access"]:
            base = beat - beat % 16
            for lane in beat_lanes(beat, record["size"]):
                if (strb >> lane) & 1:
                    address = base + lane
                    values = self.history.setdefault(address, [])
                    values.append((data >> (8 * lane)) & 0xFF)
                    record["writes"].append((address, len(values) - 1))

        record["index"] += 1
        if record["index"] == record["length"]:
            self.w_queue.popleft()
            self.b_queue.append(record)

    def on_b(self, cycle, bid, resp):
        self.counts["b"] += 1
        if not self.b_queue:
            if self.aw_queue and self.aw_queue[0] in self.w_queue:
                self._error(cycle, "B response before the burst's last W beat")
            else:
                self._error(cycle, "B response with no write outstanding")
            return
        record = self.b_queue.popleft()
        self.aw_queue.remove(record)
        if bid != record["id"]:
            self._error(cycle, f"bid 0x{bid:x}, expected 0x{record['id']:x} (B in AW order)")
        if resp != record["resp"]:
            self._error(cycle, f"bresp {RESP_NAMES[resp]}, expected {RESP_NAMES[record['resp']]} for write at 0x{record['addr']:x}")
        for address, index in record["writes"]:
            if self.committed.get(address, -1) < index:
                self.committed[address] = index
        self.write_latencies.append((record["cycle"], cycle, record["length"]))

    # read side

    def on_ar(self, cycle, arid, addr, length, size, burst):
        record = self._burst(arid, addr, length, size, burst)
        record["cycle"] = cycle
        record["line_err"] = set()
        record["base"] = {}
        for beat in record["beats"]:
            base = beat - beat % 16
            for lane in beat_lanes(beat, size):
                address = base + lane
                record["base"][address] = self.committed.get(address, -1)
        self.ar_queue.append(record)
        self.counts["reads"] += 1

    def _allowed(self, address, base):
        values = self.history.get(address, [])
        allowed = set(values[max(base, 0):])
        if base < 0:
            if self.background is None:
                return None
            location = map_line(self.mask, address - address % LINE_BYTES)
            if location is None:
                return None
            allowed.add(self.background(*location)[address % LINE_BYTES])
        return allowed

    def on_r(self, cycle, rid, data, resp, last):
        self.counts["r_beats"] += 1
        if not self.ar_queue:
            self._error(cycle, "R beat with no read outstanding")
            return
        record = self.ar_queue[0]
        index = record["index"]
        beat = record["beats"][index]
        line = beat - beat % LINE_BYTES
        if rid != record["id"]:
            self._error(cycle, f"rid 0x{rid:x}, expected 0x{record['id']:x} (R in AR order)")
        if bool(last) != (index == record["length"] - 1):
            self._error(cycle, f"R beat {index} of {record['length']} with rlast {last}")

        expected = record["resp"]
        zero_data = record["no_access"]
        if expected == OKAY and resp == SLVERR:
            if line not in record["line_err"] and self.error_lines.get(line):
                self.error_lines[line] -= 1
                self.counts["error_lines"] += 1
                record["line_err"].add(line)
            if line in record["line_err"]:
                expected = SLVERR
                zero_data = True
        if resp != expected:
            self._error(cycle, f"rresp {RESP_NAMES[resp]}, expected {RESP_NAMES[expected]} for beat {index} at 0x{beat:x}")

        base = beat - beat % 16
        for lane in beat_lanes(beat, record["size"]):
            address = base + lane
            value = (data >> (8 * lane)) & 0xFF
            if zero_data:
                allowed = {0}
            elif resp != OKAY:
                continue
            else:
                allowed = self._allowed(address, record["base"][address])
            if allowed is None:
                continue
            self.counts["checked_bytes"] += 1
            if value not in allowed:
                shown = ", ".join(f"0x{v:02x}" for v in sorted(allowed))
                self._error(cycle, f"read byte 0x{address:x} = 0x{value:02x}, expected {shown} (beat {index} of read at 0x{record['addr']:x})")
                break

        record["index"] += 1
        if record["index"] == record["length"]:
            self.ar_queue.popleft()
            self.read_latencies.append((record["cycle"], cycle, record["length"]))

    # DRAM placement

    def check_dram(self, rank):
        compared = 0
        lines = {}
        for address, index in self.committed.items():
            if len(self.history[address]) - 1 != index:
                continue
            lines.setdefault(address - address % LINE_BYTES, []).append(address)
        for line, addresses in lines.items():
            location = map_line(self.mask, line)
            stored = rank.line(*location) if location is not None else None
            if stored is None:
                self._error(rank.last_cycle, f"line 0x{line:x} written but never stored at bank {location[0] if location else '?'} of the partition")
                continue
            for address in addresses:
                compared += 1
                value = self.history[address][self.committed[address]]
                if stored[address % LINE_BYTES] != value:
                    self._error(rank.last_cycle, f"DRAM byte of port address 0x{address:x} at bank {location[0]} row {location[1]} is 0x{stored[address % LINE_BYTES]:02x}, written 0x{value:02x}")
                    break
        return compared


# Earliest cycles of the Port stream and Responses sections, counted from the handshake cycle
READ_RD_DELAY = 5
WRITE_WR_DELAY = 5
READ_R_DELAY = 4
WRITE_B_DELAY = 1
NO_ACCESS_DELAY = 2
RETURN_LINES = 8

# A read line reserves its return line at stream entry, at least this many cycles before its RD
RESERVE_TO_RD = 4

# Earliest start of an access, counted from its AR handshake (plus its index in the burst) or its last W beat
READ_START_DELAY = 3
WRITE_START_DELAY = 3


class _Line:
    def __init__(self, address, location, earliest=None):
        self.address = address
        self.location = location
        self.earliest = earliest
        self.data_cycle = None
        self.completion = None
        self.free_cycle = None
        self.last_beat = None


class _PortLines:
    def __init__(self):
        self.read_bursts = deque()
        self.write_bursts = deque()
        self.w_bursts = deque()
        self.read_lines = deque()
        self.write_lines = deque()
        self.held = []
        self.last_column = None


class LineChecker:
    """Stream order, line placement and response timing of the ports, from the port events and DFI"""

    def __init__(self, env, ports=range(8)):
        self.env = env
        self.ports = set(ports)
        self.state = {port: _PortLines() for port in self.ports}
        self.open_row = [None] * 16
        self.errors = []
        self.error_count = 0
        self.stats = {"rd": 0, "wr": 0, "r_beats": 0, "b": 0, "no_access": 0, "return_full": 0, "hold_rdwr": 0}
        env.axi_listeners.append(self.on_axi)
        env.add_listener(self.on_command)

    def _error(self, cycle, text):
        self.error_count += 1
        if len(self.errors) < 50:
            self.errors.append(f"cycle {cycle}: {text}")

    def report(self):
        stats = ", ".join(f"{name} {value}" for name, value in self.stats.items())
        return "\n".join([f"line checker: {self.error_count} errors, {stats}"] + self.errors)

    def reset(self):
        self.state = {port: _PortLines() for port in self.ports}
        self.open_row = [None] * 16

    # bursts

    def _burst(self, port, cycle, fields, write):
        _, addr, length, size, burst = fields[:5]
        mask = self.env.part[port]
        resp = burst_response(mask, addr, length, size, burst)
        beats = beat_addresses(addr, length, size, burst)
        record = {"cycle": cycle, "beats": beats, "index": 0, "no_access": resp != OKAY, "lines": {}, "last_w": None}
        if resp != OKAY:
            return record
        last_touch = {}
        for index, beat in enumerate(beats):
            last_touch[beat - beat % LINE_BYTES] = index
        for order, line in enumerate(burst_lines(addr, length, size, burst)):
            earliest = None if write else cycle + READ_RD_DELAY + order
            entry = _Line(line, map_line(mask, line), earliest)
            entry.last_beat = last_touch[line]
            record["lines"][line] = entry
        return record

    def on_axi(self, port, channel, cycle, fields):
        if port not in self.ports or self.env.in_reset:
            return
        state = self.state[port]
        if channel == "ar":
            record = self._burst(port, cycle, fields, write=False)
            state.read_bursts.append(record)
            state.read_lines.extend(record["lines"].values())
        elif channel == "aw":
            record = self._burst(port, cycle, fields, write=True)
            state.write_bursts.append(record)
            state.w_bursts.append(record)
            state.write_lines.extend(record["lines"].values())
        elif channel == "w":
            self._on_w(port, state, cycle)
        elif channel == "b":
            self._on_b(port, state, cycle)
        elif channel == "r":
            self._on_r(port, state, cycle)

    def _on_w(self, port, state, cycle):
        if not state.w_bursts:
            self._error(cycle, f"port {port}: W beat without an accepted AW")
            return
        record = state.w_bursts[0]
        index = record["index"]
        for line in record["lines"].values():
            if line.last_beat == index:
                line.data_cycle = cycle
        record["index"] += 1
        if record["index"] == len(record["beats"]):
            record["last_w"] = cycle
            state.w_bursts.popleft()

    def _on_b(self, port, state, cycle):
        self.stats["b"] += 1
        if not state.write_bursts:
            return
        record = state.write_bursts.popleft()
        if record["last_w"] is None:
            self._error(cycle, f"port {port}: B before the last W beat of the burst accepted in cycle {record['cycle']}")
            return
        if record["no_access"]:
            self.stats["no_access"] += 1
            if cycle < record["last_w"] + NO_ACCESS_DELAY:
                self._error(cycle, f"port {port}: B of a burst without DRAM access {cycle - record['last_w']} cycles after its last W beat, "
                                   f"earliest {NO_ACCESS_DELAY}")
            return
        lines = list(record["lines"].values())
        missing = [line.address for line in lines if line.completion is None]
        if missing:
            self._error(cycle, f"port {port}: B of the write accepted in cycle {record['cycle']} before the WR of line 0x{missing[0]:x}")
            return
        done = max(line.completion for line in lines)
        if cycle < done + WRITE_B_DELAY:
            self._error(cycle, f"port {port}: B of the write accepted in cycle {record['cycle']} in cycle {cycle}, "
                               f"its last line completes in cycle {done}")

    def _on_r(self, port, state, cycle):
        self.stats["r_beats"] += 1
        if not state.read_bursts:
            return
        record = state.read_bursts[0]
        index = record["index"]
        if record["no_access"]:
            if index == 0:
                self.stats["no_access"] += 1
                if cycle < record["cycle"] + NO_ACCESS_DELAY:
                    self._error(cycle, f"port {port}: first R beat of a burst without DRAM access {cycle - record['cycle']} cycles "
                                       f"after its AR, earliest {NO_ACCESS_DELAY}")
        else:
            beat = record["beats"][index]
            line = record["lines"][beat - beat % LINE_BYTES]
            if line.completion is None:
                self._error(cycle, f"port {port}: R beat {index} of the read accepted in cycle {record['cycle']} before the RD of line 0x{line.address:x}")
            elif cycle < line.completion + READ_R_DELAY:
                self._error(cycle, f"port {port}: R beat {index} of line 0x{line.address:x} {cycle - line.completion} cycles after the line "
                                   f"completes in cycle {line.completion}, earliest {READ_R_DELAY}")
            if line.last_beat == index:
                line.free_cycle = cycle + 1
        record["index"] += 1
        if record["index"] == len(record["beats"]):
            state.read_bursts.popleft()

    # DFI

    def on_command(self, cycle, phase, command):
        name = command["cmd"]
        bank = command.get("bank")
        if name == "ACT":
            self.open_row[bank] = command["row"]
        elif name == "PRE":
            self.open_row[bank] = None
        elif name == "PREA":
            self.open_row = [None] * 16
        if name not in ("RD", "WR"):
            return
        port = owner_of(self.env.part, bank)
        if port not in self.ports:
            return
        state = self.state[port]
        clock = 4 * cycle + phase
        p = self.env.params
        queue = state.read_lines if name == "RD" else state.write_lines
        if not queue:
            self._error(cycle, f"port {port}: {name} at clock {clock} to bank {bank} with no {'read' if name == 'RD' else 'write'} line waiting")
            return
        line = queue.popleft()
        self.stats["rd" if name == "RD" else "wr"] += 1
        expected = line.location
        seen = (bank, self.open_row[bank], command["col"] >> 3)
        if seen != expected:
            self._error(cycle, f"port {port}: {name} at clock {clock} reaches bank {seen[0]} row {seen[1]} column burst {seen[2]}, "
                               f"the next line in stream order is 0x{line.address:x} at bank {expected[0]} row {expected[1]} column burst {expected[2]}")
        if name == "RD":
            if cycle < line.earliest:
                self._error(cycle, f"port {port}: RD of line 0x{line.address:x} in cycle {cycle}, earliest {line.earliest} from its AR")
            held = [other for other in state.held if other.free_cycle is None or other.free_cycle > cycle - RESERVE_TO_RD]
            if len(held) >= RETURN_LINES:
                self._error(cycle, f"port {port}: RD of line 0x{line.address:x} while {len(held)} earlier lines held the read-return buffer "
                                   f"{RESERVE_TO_RD} cycles before")
            if len(held) == RETURN_LINES - 1:
                self.stats["return_full"] += 1
            state.held = held + [line]
            line.completion = (clock + p.trddata_en + p.tphy_rdlat + 3) // 4
        else:
            if line.data_cycle is None:
                self._error(cycle, f"port {port}: WR of line 0x{line.address:x} at clock {clock} before its data is complete")
            elif cycle < line.data_cycle + WRITE_WR_DELAY:
                self._error(cycle, f"port {port}: WR of line 0x{line.address:x} in cycle {cycle}, its data completed in cycle "
                                   f"{line.data_cycle}, earliest {line.data_cycle + WRITE_WR_DELAY}")
            line.completion = (clock + p.tphy_wrlat + p.tphy_wrdata + 3) // 4
        self._check_hold(port, state, cycle, name, line)
        state.last_column = cycle

    def _check_hold(self, port, state, cycle, name, line):
        """A RD or WR between a due cycle and its REF serves an access that started before the due cycle"""
        due = self.env.next_refresh_due()
        if due is None or cycle < due or self.env.checker.init_phase != "running":
            return
        self.stats["hold_rdwr"] += 1
        if name == "RD":
            start = line.earliest - READ_RD_DELAY + READ_START_DELAY
        elif line.data_cycle is not None:
            start = line.data_cycle + WRITE_START_DELAY
        else:
            return
        if state.last_column is not None:
            start = max(start, state.last_column)
        if start >= due:
            self._error(cycle, f"port {port}: {name} of line 0x{line.address:x} in cycle {cycle}, in the hold of the refresh due in "
                               f"cycle {due}, but the access cannot start before cycle {start}")

    def finish(self, cycle):
        for port, state in self.state.items():
            for kind, queue in (("read", state.read_lines), ("write", state.write_lines)):
                if queue:
                    self._error(cycle, f"port {port}: {len(queue)} {kind} lines never reached DFI, first 0x{queue[0].address:x}")
        return self.error_count
