"""Cycle model of a memory NI and of the requestor side of its connections.

The model follows the NoC interface specification: slot timing, credits,
the fixed NI delays, W unpacking and R packing. It predicts every AXI valid
and ready output of the memory NI's masters, every flit the NI sends and its
idle output, and it stands in for the network toward the requestors. The AXI
handshakes of the controller side (the AXI RAM models) are its inputs.
"""

from collections import deque

# package constants
NX = 4
NY = 3
NUM_REQ = NX * (NY - 1)
PERIOD = 32
SLOTS = 32
DST_DEPTH = 4
SRC_DEPTH = 2
FLIT_BEATS = 4
RD_OUTSTANDING = 16
WR_OUTSTANDING = 16

ID_W = 6
CTRL_ADDR_W = 33
DATA_W = 128
STRB_W = 16
LEN_W = 8
RESP_W = 2

KIND_CREDIT, KIND_AR, KIND_AW, KIND_W, KIND_R, KIND_B = range(6)
SUB_AR, SUB_AW, SUB_W = 0, 1, 2
SUB_R, SUB_B = 0, 1
REQ_KINDS = (KIND_AR, KIND_AW, KIND_W)
RSP_KINDS = (KIND_R, KIND_B)

OKAY, EXOKAY, SLVERR, DECERR = range(4)

# flit layout, low bit of each field
PAYLOAD_W = 4 * (DATA_W + STRB_W) + 2 + 1
CREDIT_W = 3
FLIT_PAYLOAD_LO = 0
FLIT_CREDITS_LO = PAYLOAD_W
FLIT_SRC_LO = FLIT_CREDITS_LO + 3 * CREDIT_W
FLIT_DST_Y_LO = FLIT_SRC_LO + 4
FLIT_DST_X_LO = FLIT_DST_Y_LO + 2
FLIT_KIND_LO = FLIT_DST_X_LO + 2
FLIT_VALID_LO = FLIT_KIND_LO + 3
FLIT_W = FLIT_VALID_LO + 1

WBEAT_W = DATA_W + STRB_W
RBEAT_W = DATA_W + RESP_W
ADDR_FIELDS = (("addr", 33), ("id", 6), ("len", 8), ("size", 3), ("burst", 2),
               ("lock", 1), ("cache", 4), ("prot", 3), ("qos", 4))


def mask(width):
    return (1 << width) - 1


# node map
def mem_row():
    return NY // 2


def req_node(req):
    row = req // NX
    row = row if row < mem_row() else row + 1
    return row * NX + req % NX


def mem_node(ch):
    return mem_row() * NX + ch


def node_xy(node):
    return node % NX, node // NX


def hop_count(src, dst):
    sx, sy = node_xy(src)
    dx, dy = node_xy(dst)
    return abs(sx - dx) + abs(sy - dy)


def path_delay(src, dst):
    return hop_count(src, dst) + 2


# payload codecs
def pack_addr(fields):
    value = 0
    for name, width in ADDR_FIELDS:
        value = (value << width) | (fields[name] & mask(width))
    return value


def unpack_addr(value):
    fields = {}
    for name, width in reversed(ADDR_FIELDS):
        fields[name] = value & mask(width)
        value >>= width
    return fields


def pack_wdata(beats, last):
    """beats: list of (data, strb), one to four."""
    value = ((len(beats) - 1) << 1) | int(last)
    for index, (data, strb) in enumerate(beats):
        value |= ((data << STRB_W) | strb) << (3 + WBEAT_W * index)
    return value


def pack_rdata(rid, beats, last):
    """beats: list of (data, resp), one to four; unused beats are zero."""
    value = (rid << 3) | ((len(beats) - 1) << 1) | int(last)
    for index, (data, resp) in enumerate(beats):
        value |= ((data << RESP_W) | resp) << (9 + RBEAT_W * index)
    return value


def unpack_rdata(value):
    last = value & 1
    count = (value >> 1) & 3
    rid = (value >> 3) & mask(ID_W)
    beats = []
    for index in range(count + 1):
        beat = (value >> (9 + RBEAT_W * index)) & mask(RBEAT_W)
        beats.append((beat >> RESP_W, beat & mask(RESP_W)))
    return rid, beats, bool(last)


def pack_bresp(bid, resp):
    return (bid << RESP_W) | resp


def pack_flit(kind, dst, src, credits, payload):
    dst_x, dst_y = node_xy(dst)
    value = 1 << FLIT_VALID_LO
    value |= kind << FLIT_KIND_LO
    value |= dst_x << FLIT_DST_X_LO
    value |= dst_y << FLIT_DST_Y_LO
    value |= src << FLIT_SRC_LO
    for sub, count in enumerate(credits):
        value |= count << (FLIT_CREDITS_LO + CREDIT_W * sub)
    value |= payload
    return value


def unpack_flit(value):
    return {
        "valid": (value >> FLIT_VALID_LO) & 1,
        "kind": (value >> FLIT_KIND_LO) & 7,
        "dst_x": (value >> FLIT_DST_X_LO) & 3,
        "dst_y": (value >> FLIT_DST_Y_LO) & 3,
        "src": (value >> FLIT_SRC_LO) & 15,
        "credits": [(value >> (FLIT_CREDITS_LO + CREDIT_W * sub)) & 7 for sub in range(3)],
        "payload": value & mask(PAYLOAD_W),
    }


def describe_flit(value):
    flit = unpack_flit(value)
    if not flit["valid"]:
        return "none"
    names = {0: "CREDIT", 1: "AR", 2: "AW", 3: "W", 4: "R", 5: "B"}
    return (f"{names.get(flit['kind'], flit['kind'])} to ({flit['dst_x']},{flit['dst_y']}) "
            f"from {flit['src']} credits {flit['credits']} payload {flit['payload']:#x}")


# reset schedule, request and response slots of connection c = 4 q + ch,
# typed in from the table of the interface specification
RESET_REQUEST_SLOTS = (
    (10, 21, 31), (8, 19, 29), (5, 16, 26), (2, 13, 24),
    (5, 16, 27), (3, 14, 25), (2, 13, 24), (0, 11, 22),
    (0, 11, 21), (5, 15, 26), (9, 19, 30), (3, 13, 24),
    (2, 13, 24), (5, 15, 26), (10, 21, 31), (1, 12, 23),
    (9, 20, 30), (3, 14, 25), (10, 21, 31), (4, 15, 26),
    (10, 21, 31), (0, 11, 22), (9, 20, 30), (4, 15, 26),
    (6, 17, 27), (0, 11, 22), (5, 16, 26), (10, 20, 31),
    (0, 11, 22), (8, 19, 29), (1, 12, 23), (10, 20, 31),
)
RESET_RESPONSE_SLOTS = (
    (4, 14, 25), (10, 21, 31), (3, 14, 25), (4, 15, 25),
    (2, 12, 23), (4, 15, 25), (10, 20, 31), (8, 18, 29),
    (8, 19, 29), (5, 16, 26), (9, 19, 30), (3, 14, 24),
    (9, 20, 30), (3, 14, 24), (5, 16, 27), (0, 10, 21),
    (1, 11, 22), (1, 11, 22), (1, 12, 23), (6, 16, 27),
    (5, 16, 27), (8, 18, 29), (8, 18, 29), (1, 12, 23),
    (7, 18, 28), (7, 17, 28), (4, 15, 26), (9, 20, 31),
    (0, 10, 21), (2, 13, 23), (7, 17, 28), (7, 17, 28),
)
RESET_RESPONSE_BOUNDS = (
    25, 26, 27, 28, 26, 25, 26, 27, 27, 26, 25, 26, 28, 27, 26, 25,
    25, 26, 27, 28, 26, 25, 26, 27, 27, 26, 25, 26, 28, 27, 26, 25,
)


class Schedule:
    """Slots of the memory node of one channel and of its eight connections
    under the reset schedule of period 32."""

    def __init__(self, channel):
        self.channel = channel
        self.node = mem_node(channel)
        self.period = PERIOD
        self.mem_table = [None] * SLOTS
        self.req_slots = []
        self.delay = [path_delay(req_node(req), self.node) for req in range(NUM_REQ)]
        for req in range(NUM_REQ):
            conn = req * NX + channel
            self.req_slots.append(set(RESET_REQUEST_SLOTS[conn]))
            for slot in RESET_RESPONSE_SLOTS[conn]:
                if self.mem_table[slot] is not None:
                    raise ValueError(f"response slot {slot} of channel {channel} taken twice")
                self.mem_table[slot] = req

    def bound_bits(self):
        """BOUND values of the response flows of this node, by requestor."""
        value = 0
        for req in range(NUM_REQ):
            value |= RESET_RESPONSE_BOUNDS[req * NX + self.channel] << (12 * req)
        return value

    def table_bits(self):
        value = 0
        for slot, req in enumerate(self.mem_table):
            if req is not None:
                value |= (0x8 | req) << (4 * slot)
        return value


class ModelError(Exception):
    pass


class Sample:
    """Values of one cycle, read after the design has settled."""

    def __init__(self):
        self.rst_n = 0
        self.slot = 0
        self.idle = 0
        self.flit_out = 0
        self.viol = 0
        self.master = []


class MasterSample:
    def __init__(self):
        self.arvalid = self.arready = 0
        self.awvalid = self.awready = 0
        self.wvalid = self.wready = self.wlast = 0
        self.wdata = self.wstrb = 0
        self.ar = None
        self.aw = None
        self.rvalid = self.rready = self.rlast = 0
        self.rid = self.rdata = self.rresp = 0
        self.bvalid = self.bready = 0
        self.bid = self.bresp = 0


class Connection:
    """State of one connection on both sides."""

    def __init__(self, req, schedule):
        self.req = req
        self.delay = schedule.delay[req]
        self.req_slots = schedule.req_slots[req]
        # memory NI side
        self.ar_buf = deque()
        self.aw_buf = deque()
        self.w_buf = deque()
        self.w_beat = 0
        self.r_queue = deque()
        self.r_open = None
        self.b_queue = deque()
        self.mem_credit = [DST_DEPTH, DST_DEPTH]
        self.mem_owed = [0, 0, 0]
        self.mem_rr = 0
        self.rd_out = 0
        self.wr_out = 0
        # requestor side
        self.src = [deque(), deque(), deque()]
        self.req_credit = [DST_DEPTH, DST_DEPTH, DST_DEPTH]
        self.req_owed = [0, 0]
        self.req_rr = 0
        self.r_buffer = 0
        self.b_buffer = 0
        self.r_port_free = 0
        self.b_port_free = 0
        self.port_hold = 0
        self.held_aw = []

    def mem_idle(self):
        return (not self.ar_buf and not self.aw_buf and not self.w_buf and not self.r_queue
                and self.r_open is None and not self.b_queue and self.rd_out == 0
                and self.wr_out == 0 and self.mem_credit == [DST_DEPTH, DST_DEPTH]
                and self.mem_owed == [0, 0, 0])


class NiMemModel:
    def __init__(self, channel, log=None):
        self.schedule = Schedule(channel)
        self.node = self.schedule.node
        self.log = log
        self.errors = []
        self.in_reset = True
        self.start = None
        self.events = {}
        self.arrivals = {}
        self.flits_sent = []
        self.axi_issues = []
        self.read_done = []
        self.write_done = []
        self.expect_no_violation = True
        self.stats = {"rready_low": 0, "bready_low": 0, "credit_wait": 0, "w_buffer_full": 0}
        self.reset_state()

    # state
    def reset_state(self):
        self.conn = [Connection(req, self.schedule) for req in range(NUM_REQ)]
        self.expect_flit = 0
        self.events = {}
        self.arrivals = {}
        self.reads = [deque() for _ in range(NUM_REQ)]
        self.read_beats = [dict() for _ in range(NUM_REQ)]
        self.writes = [deque() for _ in range(NUM_REQ)]

    def fail(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        self.errors.append(message)
        if self.log is not None and len(self.errors) <= 20:
            self.log.error(message)

    def at(self, cycle, action):
        self.events.setdefault(cycle, []).append(action)

    def idle(self):
        return all(conn.mem_idle() for conn in self.conn)

    # requestor-side stimulus
    def read(self, req, addr, length, rid, size=4, burst=1, cache=0, prot=0, qos=0,
             expect=None, lock=0):
        """Queue an AR flit. expect: list of (data, resp) per beat."""
        fields = {"addr": addr, "id": rid, "len": length - 1, "size": size, "burst": burst,
                  "lock": lock, "cache": cache, "prot": prot, "qos": qos}
        self.conn[req].src[SUB_AR].append((KIND_AR, pack_addr(fields), fields))
        self.reads[req].append({"id": rid, "expect": expect, "fields": fields, "beats": []})

    def write(self, req, addr, beats, wid, size=4, burst=1, cache=0, prot=0, qos=0,
              expect_resp=OKAY, w_first=False, lock=0):
        """Queue an AW flit and its W flits. beats: list of (data, strb)."""
        fields = {"addr": addr, "id": wid, "len": len(beats) - 1, "size": size, "burst": burst,
                  "lock": lock, "cache": cache, "prot": prot, "qos": qos}
        conn = self.conn[req]
        w_flits = []
        for first in range(0, len(beats), FLIT_BEATS):
            group = beats[first:first + FLIT_BEATS]
            last = first + FLIT_BEATS >= len(beats)
            w_flits.append((KIND_W, pack_wdata(group, last), group))
        aw = (KIND_AW, pack_addr(fields), fields)
        if w_first:
            # W flits go first and the AW follows only once they have been sent.
            conn.src[SUB_W].extend(w_flits)
            conn.held_aw.append((w_flits[-1], aw))
        else:
            conn.src[SUB_AW].append(aw)
            conn.src[SUB_W].extend(w_flits)
        self.writes[req].append({"id": wid, "resp": expect_resp, "fields": fields})

    def outstanding(self):
        return sum(len(queue) for queue in self.reads) + sum(len(queue) for queue in self.writes)

    # one cycle
    def step(self, cycle, sample):
        if not sample.rst_n:
            self.step_reset(cycle, sample)
            return
        if self.in_reset:
            self.in_reset = False
            self.start = cycle

        # The ready outputs open one cycle after the first core cycle.
        live = cycle > self.start
        slot = (cycle - self.start) % self.schedule.period
        if sample.slot != slot:
            self.fail(cycle, f"slot counter {sample.slot}, expected {slot}")

        self.check_outputs(cycle, sample, live)
        if sample.viol and self.expect_no_violation:
            self.fail(cycle, f"flow bound violation counted ({sample.viol:#x})")

        # decisions of this cycle see the state of this cycle
        next_slot = (slot + 1) % self.schedule.period
        self.decide_mem(cycle, next_slot)
        self.decide_req(cycle, next_slot)

        # flit sent in this cycle reaches its requestor after the path delay
        self.receive_sent(cycle, sample.flit_out)

        # handshakes and arrivals of this cycle take effect from the next
        for req, master in enumerate(sample.master):
            self.handshakes(cycle, req, master)
        for action in self.events.pop(cycle, []):
            action()
        arrival = self.arrivals.pop(cycle, None)
        if arrival is not None:
            self.flit_arrives(cycle, arrival)

    def step_reset(self, cycle, sample):
        self.in_reset = True
        for req, master in enumerate(sample.master):
            if master.arvalid or master.awvalid or master.wvalid or master.rready or master.bready:
                self.fail(cycle, f"master {req} has a valid or ready output high in reset")
        if unpack_flit(sample.flit_out)["valid"]:
            self.fail(cycle, "flit sent in reset")
        self.reset_state()

    # outputs predicted for this cycle
    def check_outputs(self, cycle, sample, live):
        for req, master in enumerate(sample.master):
            conn = self.conn[req]
            self.check_addr(cycle, req, "AR", conn.ar_buf, master.arvalid, master.ar)
            self.check_addr(cycle, req, "AW", conn.aw_buf, master.awvalid, master.aw)
            if bool(master.wvalid) != bool(conn.w_buf):
                self.fail(cycle, f"master {req} WVALID {master.wvalid}, expected {int(bool(conn.w_buf))}")
            elif conn.w_buf:
                group, last = conn.w_buf[0]
                data, strb = group[conn.w_beat]
                want_last = int(last and conn.w_beat == len(group) - 1)
                if (master.wdata, master.wstrb, master.wlast) != (data, strb, want_last):
                    self.fail(cycle, f"master {req} W beat {conn.w_beat}: data {master.wdata:#x} "
                              f"strb {master.wstrb:#x} last {master.wlast}, expected {data:#x} "
                              f"strb {strb:#x} last {want_last}")
            closed = len(conn.r_queue)
            change = conn.r_open is not None and master.rid != conn.r_open["id"]
            want_rready = int(live and closed < SRC_DEPTH
                              and not (change and closed == SRC_DEPTH - 1))
            if master.rready != want_rready:
                self.fail(cycle, f"master {req} RREADY {master.rready}, expected {want_rready}")
            want_bready = int(live and len(conn.b_queue) < SRC_DEPTH)
            self.stats["rready_low"] += live and master.rvalid and not want_rready
            self.stats["bready_low"] += live and master.bvalid and not want_bready
            self.stats["w_buffer_full"] += len(conn.w_buf) == DST_DEPTH
            if master.bready != want_bready:
                self.fail(cycle, f"master {req} BREADY {master.bready}, expected {want_bready}")

        if sample.flit_out != self.expect_flit:
            self.fail(cycle, f"flit out {describe_flit(sample.flit_out)}, "
                      f"expected {describe_flit(self.expect_flit)}")
        if unpack_flit(sample.flit_out)["valid"]:
            self.flits_sent.append((cycle - self.start, sample.flit_out))

        want_idle = int(self.idle())
        if sample.idle != want_idle:
            self.fail(cycle, f"idle {sample.idle}, expected {want_idle}")

    def check_addr(self, cycle, req, name, buffer, valid, fields):
        if bool(valid) != bool(buffer):
            self.fail(cycle, f"master {req} {name}VALID {valid}, expected {int(bool(buffer))}")
        elif buffer and fields != buffer[0]:
            self.fail(cycle, f"master {req} {name} {fields}, expected {buffer[0]}")

    # memory NI inject decision
    def decide_mem(self, cycle, next_slot):
        self.expect_flit = 0
        req = self.schedule.mem_table[next_slot]
        if req is None:
            return
        conn = self.conn[req]
        heads = [bool(conn.r_queue), bool(conn.b_queue)]
        self.stats["credit_wait"] += any(heads[sub] and conn.mem_credit[sub] == 0 for sub in (0, 1))
        order = [conn.mem_rr, 1 - conn.mem_rr]
        chosen = None
        for sub in order:
            if heads[sub] and conn.mem_credit[sub] > 0:
                chosen = sub
                break
        credits = list(conn.mem_owed)
        dst = req_node(req)
        if chosen is None:
            if any(credits):
                self.expect_flit = pack_flit(KIND_CREDIT, dst, self.node, credits, 0)
                conn.mem_owed = [0, 0, 0]
            return
        conn.mem_owed = [0, 0, 0]
        conn.mem_credit[chosen] -= 1
        conn.mem_rr = 1 - chosen
        if chosen == SUB_R:
            flit = conn.r_queue.popleft()
            payload = pack_rdata(flit["id"], flit["beats"], flit["last"])
            self.expect_flit = pack_flit(KIND_R, dst, self.node, credits, payload)
        else:
            bid, resp = conn.b_queue.popleft()
            self.expect_flit = pack_flit(KIND_B, dst, self.node, credits, pack_bresp(bid, resp))

    # requestor inject decisions, one per requestor
    def decide_req(self, cycle, next_slot):
        for req, conn in enumerate(self.conn):
            if next_slot not in conn.req_slots:
                continue
            order = [(conn.req_rr + step) % 3 for step in range(3)]
            chosen = None
            for sub in order:
                if conn.src[sub] and conn.req_credit[sub] > 0:
                    chosen = sub
                    break
            credits = conn.req_owed + [0]
            if chosen is None:
                if any(credits):
                    conn.req_owed = [0, 0]
                    flit = pack_flit(KIND_CREDIT, self.node, req_node(req), credits, 0)
                    self.send_req(cycle, req, flit, None)
                continue
            conn.req_owed = [0, 0]
            conn.req_credit[chosen] -= 1
            conn.req_rr = (chosen + 1) % 3
            kind, payload, info = conn.src[chosen].popleft()
            flit = pack_flit(kind, self.node, req_node(req), credits, payload)
            self.send_req(cycle, req, flit, (kind, payload, info))
            if kind == KIND_W:
                for last_w, aw in list(conn.held_aw):
                    if last_w[1] == payload:
                        conn.held_aw.remove((last_w, aw))
                        conn.src[SUB_AW].append(aw)

    def send_req(self, cycle, req, flit, content):
        # decided in cycle t, sent in t + 1, at the memory router's local
        # output in t + 1 + hops + 1 = t + D
        arrive = cycle + self.conn[req].delay
        if arrive in self.arrivals:
            raise ModelError(f"two request flits reach the memory node in cycle {arrive}")
        self.arrivals[arrive] = (req, flit, content)

    def flit_arrives(self, cycle, arrival):
        req, flit, content = arrival
        conn = self.conn[req]
        fields = unpack_flit(flit)
        for sub in (SUB_R, SUB_B):
            conn.mem_credit[sub] += fields["credits"][sub]
            if conn.mem_credit[sub] > DST_DEPTH:
                self.fail(cycle, f"requestor {req} returned more credits than its buffer holds")
        if content is None:
            return
        kind, _payload, info = content
        if kind == KIND_AR:
            target = conn.ar_buf
        elif kind == KIND_AW:
            target = conn.aw_buf
        else:
            target = conn.w_buf
        if len(target) >= DST_DEPTH:
            self.fail(cycle, f"requestor {req} overflows a destination buffer")
        if kind == KIND_W:
            target.append((info, fields["payload"] & 1))
        else:
            target.append(dict(info))

    # requestor side of a flit sent by the memory NI
    def receive_sent(self, cycle, value):
        fields = unpack_flit(value)
        if not fields["valid"]:
            return
        req = None
        for index in range(NUM_REQ):
            if node_xy(req_node(index)) == (fields["dst_x"], fields["dst_y"]):
                req = index
        if req is None:
            self.fail(cycle, f"flit to an unknown node {describe_flit(value)}")
            return
        conn = self.conn[req]
        arrive = cycle + conn.delay

        def land():
            for sub in range(3):
                conn.req_credit[sub] += fields["credits"][sub]
                if conn.req_credit[sub] > DST_DEPTH:
                    self.fail(arrive, f"memory NI returned more credits than requestor {req} sent")
            if fields["kind"] == KIND_R:
                self.r_arrives(arrive, req, fields["payload"])
            elif fields["kind"] == KIND_B:
                self.b_arrives(arrive, req, fields["payload"])

        # credits count from the cycle the requestor's buffer holds the flit
        self.at(arrive - 1, land)

    def r_arrives(self, cycle, req, payload):
        conn = self.conn[req]
        conn.r_buffer += 1
        if conn.r_buffer > DST_DEPTH:
            self.fail(cycle, f"R buffer of requestor {req} overflows")
        rid, beats, last = unpack_rdata(payload)
        start = max(cycle, conn.r_port_free) + conn.port_hold
        freed = start + len(beats) - 1
        conn.r_port_free = freed + 1

        def free():
            conn.r_buffer -= 1
            conn.req_owed[SUB_R] += 1

        self.at(freed, free)
        self.collect_r(cycle, req, rid, beats, last)

    def b_arrives(self, cycle, req, payload):
        conn = self.conn[req]
        conn.b_buffer += 1
        if conn.b_buffer > DST_DEPTH:
            self.fail(cycle, f"B buffer of requestor {req} overflows")
        bid = (payload >> RESP_W) & mask(ID_W)
        resp = payload & mask(RESP_W)
        freed = max(cycle, conn.b_port_free) + conn.port_hold
        conn.b_port_free = freed + 1

        def free():
            conn.b_buffer -= 1
            conn.req_owed[SUB_B] += 1

        self.at(freed, free)
        pending = self.writes[req]
        write = next((item for item in pending if item["id"] == bid), None)
        if write is None:
            self.fail(cycle, f"requestor {req} got a B of ID {bid} without a write")
            return
        pending.remove(write)
        if resp != write["resp"]:
            self.fail(cycle, f"requestor {req} B id {bid} resp {resp}, expected {write['resp']}")
        self.write_done.append((req, write["fields"]["addr"], cycle))

    def collect_r(self, cycle, req, rid, beats, last):
        pending = self.reads[req]
        read = next((item for item in pending if item["id"] == rid), None)
        if read is None:
            self.fail(cycle, f"requestor {req} got R data of ID {rid} without a read")
            return
        read["beats"].extend(beats)
        length = read["fields"]["len"] + 1
        if len(read["beats"]) > length:
            self.fail(cycle, f"requestor {req} got {len(read['beats'])} R beats for {length}")
        if last:
            pending.remove(read)
            if len(read["beats"]) != length:
                self.fail(cycle, f"requestor {req} burst ended after {len(read['beats'])} "
                          f"of {length} beats")
            if read["expect"] is not None and read["beats"] != read["expect"]:
                for index, (got, want) in enumerate(zip(read["beats"], read["expect"])):
                    if got != want:
                        self.fail(cycle, f"requestor {req} read {read['fields']['addr']:#x} beat "
                                  f"{index}: {got[0]:#x}/{got[1]}, expected {want[0]:#x}/{want[1]}")
                        break
            self.read_done.append((req, read["fields"]["addr"], cycle))

    # AXI handshakes of the memory NI's masters
    def handshakes(self, cycle, req, master):
        conn = self.conn[req]
        if master.arvalid and master.arready and conn.ar_buf:
            conn.ar_buf.popleft()
            conn.rd_out += 1
            self.axi_issues.append((cycle - self.start, req, "AR"))
            self.at(cycle, lambda c=conn: self.owe(c, SUB_AR))
        if master.awvalid and master.awready and conn.aw_buf:
            conn.aw_buf.popleft()
            conn.wr_out += 1
            self.axi_issues.append((cycle - self.start, req, "AW"))
            self.at(cycle, lambda c=conn: self.owe(c, SUB_AW))
        if master.wvalid and master.wready and conn.w_buf:
            self.axi_issues.append((cycle - self.start, req, "W"))
            group, _last = conn.w_buf[0]
            if conn.w_beat == len(group) - 1:
                conn.w_buf.popleft()
                conn.w_beat = 0
                self.at(cycle, lambda c=conn: self.owe(c, SUB_W))
            else:
                conn.w_beat += 1
        if master.rvalid and master.rready:
            self.axi_issues.append((cycle - self.start, req, "R"))
            self.pack_r(cycle, conn, master)
        if master.bvalid and master.bready:
            self.axi_issues.append((cycle - self.start, req, "B"))
            if conn.wr_out == 0:
                self.fail(cycle, f"master {req} B without an issued write")
            conn.wr_out = max(conn.wr_out - 1, 0)
            conn.b_queue.append((master.bid, master.bresp))

    def owe(self, conn, sub):
        conn.mem_owed[sub] += 1

    def pack_r(self, cycle, conn, master):
        beat = (master.rdata, master.rresp)
        if conn.r_open is not None and master.rid != conn.r_open["id"]:
            conn.r_open["last"] = False
            conn.r_queue.append(conn.r_open)
            conn.r_open = None
        if conn.r_open is None:
            conn.r_open = {"id": master.rid, "beats": [], "last": False}
        conn.r_open["beats"].append(beat)
        if master.rlast or len(conn.r_open["beats"]) == FLIT_BEATS:
            conn.r_open["last"] = bool(master.rlast)
            conn.r_queue.append(conn.r_open)
            conn.r_open = None
        if len(conn.r_queue) > SRC_DEPTH:
            self.fail(cycle, f"master {conn.req} R queue and packer overflow")
        if master.rlast:
            if conn.rd_out == 0:
                self.fail(cycle, f"master {conn.req} RLAST without an issued read")
            conn.rd_out = max(conn.rd_out - 1, 0)
