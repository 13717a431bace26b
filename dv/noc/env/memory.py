"""Memory models on the NoC master ports"""

import random
from collections import deque

DATA_BYTES = 16
WORD_MASK = (1 << 128) - 1
INCR, FIXED, WRAP = 1, 0, 2


def background(ch, word):
    """Contents of a word never written, a fixed function of channel and address"""
    value = (word * 0x9E3779B97F4A7C15 + ch * 0x51ED27) & 0xFFFFFFFFFFFFFFFF
    return (value << 64 | (value ^ 0xA5A5A5A5A5A5A5A5)) & WORD_MASK


def beat_addresses(addr, length, size, burst):
    """Start address of every beat of an AXI burst"""
    count = length + 1
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == FIXED:
        return [addr] * count
    if burst == WRAP:
        total = step * count
        low = addr & ~(total - 1)
        return [low + ((aligned - low + step * index) % total) for index in range(count)]
    return [addr] + [aligned + step * index for index in range(1, count)]


class Port:
    """State of one master port"""

    def __init__(self):
        self.reads = deque()
        self.beats = deque()
        self.writes = deque()
        self.w_beats = deque()
        self.b_queue = deque()
        self.hold = {"ar": False, "aw": False, "w": False, "r": False, "b": False}
        self.busy = 0.0


class MemoryModel:
    """AXI slaves on the 32 master ports, one memory per channel.

    Reads return their first beat read_latency cycles after the AR
    handshake, a B follows write_latency cycles after the later of the AW
    and the last beat. hold(k, channel) keeps a ready (ar, aw, w) or a valid
    (r, b) low; busy(k, p) drops each ready and valid with probability p.
    """

    def __init__(self, dut, num_req=8, num_ch=4, seed=1, read_latency=2, write_latency=2):
        self.dut = dut
        self.num_req = num_req
        self.num_ch = num_ch
        self.rng = random.Random(seed)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.ports = [Port() for _ in range(num_req * num_ch)]
        self.memory = [dict() for _ in range(num_ch)]
        self.errors = {}
        self.handles = []
        for port in range(num_req * num_ch):
            scope = dut[f"g_mem[{port}]"]
            self.handles.append({name: getattr(scope, "axi_" + name) for name in (
                "awready", "wready", "bid", "bresp", "bvalid", "arready", "rid", "rdata", "rresp", "rlast", "rvalid")})
        self.driven = [dict() for _ in self.ports]
        self.next_drive = [dict() for _ in self.ports]
        self.counts = {"reads": 0, "writes": 0, "beats": 0}

    # controls

    def hold(self, port, channel, value=True):
        self.ports[port].hold[channel] = value

    def busy(self, port, probability):
        self.ports[port].busy = probability

    def inject_error(self, ch, ctrl_addr, resp=2):
        self.errors[(ch, ctrl_addr // DATA_BYTES)] = resp

    def reset(self):
        """Controllers reset with the NoC core lose their queues, keep their memory"""
        for port in self.ports:
            port.reads.clear()
            port.beats.clear()
            port.writes.clear()
            port.w_beats.clear()
            port.b_queue.clear()
        for port in range(len(self.ports)):
            self.next_drive[port] = self.idle_drive()

    @staticmethod
    def idle_drive():
        return {"awready": 0, "wready": 0, "bvalid": 0, "bid": 0, "bresp": 0, "arready": 0, "rvalid": 0,
                "rid": 0, "rdata": 0, "rresp": 0, "rlast": 0}

    # memory

    def read_word(self, ch, addr):
        word = addr // DATA_BYTES
        return self.memory[ch].get(word, background(ch, word)), self.errors.get((ch, word), 0)

    def write_word(self, ch, addr, data, strb):
        word = addr // DATA_BYTES
        old = self.memory[ch].get(word, background(ch, word))
        for lane in range(DATA_BYTES):
            if strb >> lane & 1:
                mask = 0xFF << (8 * lane)
                old = (old & ~mask) | (data & mask)
        self.memory[ch][word] = old
        return self.errors.get((ch, word), 0)

    # one cycle

    def sample(self, cycle, obs, in_reset=False):
        """Handshakes of this cycle from the observation, and the drive for the next cycle"""
        if in_reset:
            self.reset()
            return
        for port, state in enumerate(self.ports):
            ch = port // self.num_req
            bit = 1 << port
            driven = self.driven[port]
            if obs.mem_valid["ar"] & bit and driven.get("arready"):
                fields = obs.mem_fields("ar", port)
                addresses = beat_addresses(fields["addr"], fields["len"], fields["size"], fields["burst"])
                state.reads.append((cycle + self.read_latency, fields["id"], addresses))
                self.counts["reads"] += 1
            if obs.mem_valid["aw"] & bit and driven.get("awready"):
                fields = obs.mem_fields("aw", port)
                addresses = beat_addresses(fields["addr"], fields["len"], fields["size"], fields["burst"])
                state.writes.append([cycle, fields["id"], addresses, 0, 0])
            if obs.mem_valid["w"] & bit and driven.get("wready"):
                fields = obs.mem_fields("w", port)
                state.w_beats.append((fields["data"], fields["strb"], fields["last"]))
            keep_r = keep_b = False
            if driven.get("rvalid"):
                if obs.mem_ready["r"] & bit:
                    state.beats.popleft()
                    self.counts["beats"] += 1
                else:
                    keep_r = True
            if driven.get("bvalid"):
                if obs.mem_ready["b"] & bit:
                    state.b_queue.popleft()
                else:
                    keep_b = True

            # Apply W beats to the oldest write whose AW is known
            while state.w_beats and state.writes:
                write = state.writes[0]
                data, strb, last = state.w_beats.popleft()
                resp = self.write_word(ch, write[2][write[3]], data, strb)
                write[4] = max(write[4], resp)
                write[3] += 1
                if write[3] == len(write[2]):
                    state.writes.popleft()
                    state.b_queue.append((cycle + self.write_latency, write[1], write[4]))
                    self.counts["writes"] += 1

            # Turn reads whose latency has passed into beats
            while state.reads and state.reads[0][0] <= cycle + 1 and not state.beats:
                _, ident, addresses = state.reads.popleft()
                for index, addr in enumerate(addresses):
                    data, resp = self.read_word(ch, addr)
                    state.beats.append((ident, data, resp, int(index == len(addresses) - 1)))

            self.next_drive[port] = self.drive_of(state, cycle + 1, keep_r, keep_b)

    def drive_of(self, state, cycle, keep_r=False, keep_b=False):
        rng = self.rng

        def up(channel):
            return not state.hold[channel] and not (state.busy and rng.random() < state.busy)

        drive = self.idle_drive()
        drive["arready"] = int(up("ar") and len(state.reads) < 8)
        drive["awready"] = int(up("aw") and len(state.writes) < 8)
        drive["wready"] = int(up("w") and len(state.w_beats) < 4)
        # A presented beat or B stays until its handshake
        if state.beats and (keep_r or up("r")):
            ident, data, resp, last = state.beats[0]
            drive.update(rvalid=1, rid=ident, rdata=data, rresp=resp, rlast=last)
        if state.b_queue and (keep_b or (state.b_queue[0][0] <= cycle and up("b"))):
            _, ident, resp = state.b_queue[0]
            drive.update(bvalid=1, bid=ident, bresp=resp)
        return drive

    def drive(self):
        """Called after the rising edge: put the next cycle's values on the ports that changed"""
        for port, values in enumerate(self.next_drive):
            driven = self.driven[port]
            handles = self.handles[port]
            for name, value in values.items():
                if driven.get(name) != value:
                    handles[name].value = value
                    driven[name] = value
