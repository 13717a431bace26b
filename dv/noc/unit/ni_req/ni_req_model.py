"""Cycle model of one requestor NI, written from the NoC interface
specification (sections Address decode, AXI behaviour, Credits and buffers,
Sending a flit, Stop and drain, Resets).

API
    decode(addr, pos) -> (channel, address as the controller sees it)
    Flit helpers: pack_flit, unpack_flit, pack_addr, unpack_addr,
        pack_wdata, unpack_wdata, pack_rdata, unpack_rdata, pack_bresp,
        unpack_bresp
    NiReqModel(req, table, period)
        reset()                  state of the first core cycle, in which
                                 every ready is low
        outputs(inp) -> dict     expected outputs of this cycle, from the
                                 state and the inputs sampled in the cycle
        step(inp, out)           end of the cycle: handshakes, decision,
                                 buffer writes, counters
        idle() -> bool
    Inputs are a dict with the AXI master's signals (ar*, aw*, w*, rready,
    bready), router_flit, run, start and chan_pos.
"""

NX, NY = 4, 3
MEM_ROW = NY // 2
NUM_CH = NX
NUM_ID = 64
RD_OUTSTANDING = 16
WR_OUTSTANDING = 16
SRC_DEPTH = 2
DST_DEPTH = 4
FLIT_BEATS = 4
ROUTE_DEPTH = 16

KIND_CREDIT, KIND_AR, KIND_AW, KIND_W, KIND_R, KIND_B = range(6)
SUB_AR, SUB_AW, SUB_W = 0, 1, 2
SUB_R, SUB_B = 0, 1
REQ_KINDS = (KIND_AR, KIND_AW, KIND_W)

PAYLOAD_W = 579
FLIT_W = 600
CTRL_ADDR_W = 33
ADDR_W = 35


def req_node(req):
    row = req // NX
    return (row if row < MEM_ROW else row + 1) * NX + req % NX


def mem_node(ch):
    return MEM_ROW * NX + ch


def hops(src, dst):
    return abs(src % NX - dst % NX) + abs(src // NX - dst // NX)


def path_delay(src, dst):
    return hops(src, dst) + 2


def decode(addr, pos):
    ch = (addr >> pos) & 3
    low = addr & ((1 << pos) - 1)
    high = addr >> (pos + 2)
    return ch, (high << pos | low) & ((1 << CTRL_ADDR_W) - 1)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


# flit layout, bit 599 first
def pack_flit(kind, dst, src, credits, payload):
    value = 1 << 599
    value |= kind << 596
    value |= (dst % NX) << 594
    value |= (dst // NX) << 592
    value |= src << 588
    for sub, count in enumerate(credits):
        value |= count << (579 + 3 * sub)
    return value | payload


def unpack_flit(value):
    if not (value >> 599) & 1:
        return None
    return {
        "kind": field(value, 596, 3),
        "dst": field(value, 592, 2) * NX + field(value, 594, 2),
        "src": field(value, 588, 4),
        "credits": [field(value, 579 + 3 * sub, 3) for sub in range(3)],
        "payload": field(value, 0, PAYLOAD_W),
    }


ADDR_FIELDS = (("addr", 31, 33), ("id", 25, 6), ("len", 17, 8), ("size", 14, 3),
               ("burst", 12, 2), ("lock", 11, 1), ("cache", 7, 4), ("prot", 4, 3),
               ("qos", 0, 4))


def pack_addr(req):
    return sum(req[name] << low for name, low, _ in ADDR_FIELDS)


def unpack_addr(payload):
    return {name: field(payload, low, width) for name, low, width in ADDR_FIELDS}


def pack_wdata(beats, last):
    """beats: list of (data, strb), one to four."""
    value = ((len(beats) - 1) << 1) | int(last)
    for index, (data, strb) in enumerate(beats):
        value |= ((data << 16) | strb) << (3 + 144 * index)
    return value


def unpack_wdata(payload):
    count = field(payload, 1, 2) + 1
    beats = []
    for index in range(FLIT_BEATS):
        beat = field(payload, 3 + 144 * index, 144)
        beats.append((beat >> 16, beat & 0xFFFF))
    return {"beats": beats[:count], "pad": beats[count:], "last": payload & 1}


def pack_rdata(beats, rid, last):
    """beats: list of (data, resp), one to four."""
    value = (rid << 3) | ((len(beats) - 1) << 1) | int(last)
    for index, (data, resp) in enumerate(beats):
        value |= ((data << 2) | resp) << (9 + 130 * index)
    return value


def unpack_rdata(payload):
    count = field(payload, 1, 2) + 1
    beats = []
    for index in range(count):
        beat = field(payload, 9 + 130 * index, 130)
        beats.append((beat >> 2, beat & 3))
    return {"beats": beats, "id": field(payload, 3, 6), "last": payload & 1}


def pack_bresp(bid, resp):
    return (bid << 2) | resp


def unpack_bresp(payload):
    return {"id": field(payload, 2, 6), "resp": payload & 3}


class NiReqModel:
    def __init__(self, req, table, period):
        self.req = req
        self.node = req_node(req)
        self.table = list(table)   # entry per slot: channel or None
        self.period = period
        self.reset()

    def reset(self):
        self.slot = 0
        self.started = True
        self.live = False
        self.rd_total = 0
        self.wr_total = 0
        self.rd_id = [[0, 0] for _ in range(NUM_ID)]   # count, channel
        self.wr_id = [[0, 0] for _ in range(NUM_ID)]
        self.queues = [[[] for _ in range(3)] for _ in range(NUM_CH)]
        self.route = []
        self.held = []
        self.credits = [[DST_DEPTH] * 3 for _ in range(NUM_CH)]
        self.owed = [[0, 0] for _ in range(NUM_CH)]
        self.sub_rr = [0] * NUM_CH
        self.flit = 0
        self.rbuf = [[] for _ in range(NUM_CH)]
        self.bbuf = [[] for _ in range(NUM_CH)]
        self.r_hold = False
        self.r_owner = 0
        self.r_beat = 0
        self.r_rotate = 0
        self.b_hold = False
        self.b_owner = 0
        self.b_rotate = 0

    # acceptance rules
    def running(self, inp):
        return inp["run"] and self.started

    def w_pending(self):
        return bool(self.route)

    def _id_ok(self, table, rid, ch):
        count, owner = table[rid]
        return count == 0 or owner == ch

    def _rotate_pick(self, buffers, rotate):
        for step in range(NUM_CH):
            ch = (rotate + step) % NUM_CH
            if buffers[ch]:
                return ch
        return None

    def outputs(self, inp):
        out = {}
        ar_ch, _ = decode(inp["araddr"], inp["chan_pos"])
        aw_ch, _ = decode(inp["awaddr"], inp["chan_pos"])
        out["arready"] = int(self.live
                             and (self.running(inp) or self.w_pending())
                             and self.rd_total < RD_OUTSTANDING
                             and self._id_ok(self.rd_id, inp["arid"], ar_ch)
                             and len(self.queues[ar_ch][SUB_AR]) < SRC_DEPTH)
        out["awready"] = int(self.live
                             and self.running(inp)
                             and self.wr_total < WR_OUTSTANDING
                             and self._id_ok(self.wr_id, inp["awid"], aw_ch)
                             and len(self.queues[aw_ch][SUB_AW]) < SRC_DEPTH
                             and len(self.route) < ROUTE_DEPTH)
        if self.live and self.route:
            closing = len(self.held) == FLIT_BEATS - 1 or inp["wlast"]
            ch = self.route[0]
            out["wready"] = int(not closing or len(self.queues[ch][SUB_W]) < SRC_DEPTH)
        else:
            out["wready"] = 0

        # read data port
        pick = self.r_owner if self.r_hold else self._rotate_pick(self.rbuf, self.r_rotate)
        out["r_pick"] = pick
        if pick is not None:
            flit = self.rbuf[pick][0]
            data, resp = flit["beats"][self.r_beat]
            out["rvalid"] = 1
            out["rid"] = flit["id"]
            out["rdata"] = data
            out["rresp"] = resp
            out["rlast"] = int(flit["last"] and self.r_beat == len(flit["beats"]) - 1)
            out["r_flit_end"] = self.r_beat == len(flit["beats"]) - 1
        else:
            out["rvalid"] = 0
        pick = self.b_owner if self.b_hold else self._rotate_pick(self.bbuf, self.b_rotate)
        out["b_pick"] = pick
        if pick is not None:
            out["bvalid"] = 1
            out["bid"] = self.bbuf[pick][0]["id"]
            out["bresp"] = self.bbuf[pick][0]["resp"]
        else:
            out["bvalid"] = 0

        out["inject_flit"] = self.flit
        out["slot"] = self.slot
        out["idle"] = int(self.idle())
        return out

    def idle(self):
        return (self.rd_total == 0 and self.wr_total == 0 and not self.route and not self.held
                and all(not queue for queues in self.queues for queue in queues)
                and all(not buf for buf in self.rbuf) and all(not buf for buf in self.bbuf)
                and all(count == DST_DEPTH for credits in self.credits for count in credits)
                and all(count == 0 for owed in self.owed for count in owed))

    def step(self, inp, out):
        """Advance by one cycle. Returns the events of the cycle."""
        events = {}
        pos = inp["chan_pos"]

        # inject decision, from the state held in this cycle
        entry = (self.slot + 1) % self.period if self.slot + 1 < self.period else 0
        ch = self.table[entry]
        next_flit = 0
        pops = None
        if ch is not None and ch < NUM_CH:
            eligible = [bool(self.queues[ch][sub]) and self.credits[ch][sub] > 0 for sub in range(3)]
            winner = None
            for step in range(3):
                sub = (self.sub_rr[ch] + step) % 3
                if eligible[sub]:
                    winner = sub
                    break
            owed = list(self.owed[ch]) + [0]
            if winner is not None:
                self.sub_rr[ch] = (winner + 1) % 3
                payload = self.queues[ch][winner][0]
                pops = (ch, winner)
                self.credits[ch][winner] -= 1
                next_flit = pack_flit(REQ_KINDS[winner], mem_node(ch), self.node, owed, payload)
                self.owed[ch] = [0, 0]
                events["sent"] = (ch, winner)
            elif any(owed):
                next_flit = pack_flit(KIND_CREDIT, mem_node(ch), self.node, owed, 0)
                self.owed[ch] = [0, 0]
                events["sent"] = (ch, None)

        # AXI handshakes
        if inp["arvalid"] and out["arready"]:
            ar_ch, ctrl = decode(inp["araddr"], pos)
            req = {name: inp["ar" + name] for name, _, _ in ADDR_FIELDS if name != "addr"}
            req["addr"] = ctrl
            self.queues[ar_ch][SUB_AR].append(pack_addr(req))
            self.rd_total += 1
            self.rd_id[inp["arid"]] = [self.rd_id[inp["arid"]][0] + 1, ar_ch]
            events["ar"] = ar_ch
        if inp["awvalid"] and out["awready"]:
            aw_ch, ctrl = decode(inp["awaddr"], pos)
            req = {name: inp["aw" + name] for name, _, _ in ADDR_FIELDS if name != "addr"}
            req["addr"] = ctrl
            self.queues[aw_ch][SUB_AW].append(pack_addr(req))
            self.wr_total += 1
            self.wr_id[inp["awid"]] = [self.wr_id[inp["awid"]][0] + 1, aw_ch]
            events["aw"] = aw_ch
            aw_route = aw_ch
        else:
            aw_route = None
        if inp["wvalid"] and out["wready"]:
            beat = (inp["wdata"], inp["wstrb"])
            if len(self.held) == FLIT_BEATS - 1 or inp["wlast"]:
                ch_w = self.route[0]
                self.queues[ch_w][SUB_W].append(pack_wdata(self.held + [beat], inp["wlast"]))
                self.held = []
                events["w_flit"] = ch_w
            else:
                self.held.append(beat)
            if inp["wlast"]:
                self.route.pop(0)
        if aw_route is not None:
            self.route.append(aw_route)
        if out["rvalid"]:
            pick = out["r_pick"]
            if inp["rready"]:
                if out["rlast"]:
                    self.rd_total -= 1
                    self.rd_id[out["rid"]][0] -= 1
                if out["r_flit_end"]:
                    self.rbuf[pick].pop(0)
                    self.owed[pick][SUB_R] += 1
                    self.r_rotate = (pick + 1) % NUM_CH
                    self.r_hold = False
                    self.r_beat = 0
                else:
                    self.r_hold = True
                    self.r_owner = pick
                    self.r_beat += 1
            else:
                self.r_hold = True
                self.r_owner = pick
        if out["bvalid"]:
            pick = out["b_pick"]
            if inp["bready"]:
                self.wr_total -= 1
                self.wr_id[out["bid"]][0] -= 1
                self.bbuf[pick].pop(0)
                self.owed[pick][SUB_B] += 1
                self.b_rotate = (pick + 1) % NUM_CH
                self.b_hold = False
            else:
                self.b_hold = True
                self.b_owner = pick

        # pop the sent head
        if pops is not None:
            self.queues[pops[0]][pops[1]].pop(0)

        # flit from the router: buffer write and returned credits
        arrived = unpack_flit(inp["router_flit"])
        if arrived is not None:
            src_ch = arrived["src"] - MEM_ROW * NX
            events["arrived"] = (src_ch, arrived["kind"])
            if arrived["kind"] == KIND_R:
                self.rbuf[src_ch].append(unpack_rdata(arrived["payload"]))
            elif arrived["kind"] == KIND_B:
                self.bbuf[src_ch].append(unpack_bresp(arrived["payload"]))
            for sub in range(3):
                self.credits[src_ch][sub] += arrived["credits"][sub]

        # slot counter, start and flit register
        if inp["start"]:
            self.slot = 0
        else:
            self.slot = self.slot + 1 if self.slot + 1 < self.period else 0
        if inp["start"] or not inp["run"]:
            self.started = bool(inp["start"])
        self.flit = next_flit
        self.live = True
        return events
