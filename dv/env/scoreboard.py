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
        unchecked.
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
"""

from collections import deque

from .address import DECERR, EXOKAY, LINE_BYTES, OKAY, SLVERR, beat_addresses, beat_lanes, burst_response, map_line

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
        if bool(last) != (index == record["length"] - 1):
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
