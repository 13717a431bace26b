"""Butterfly NoC transaction-level reference model"""

from collections import deque

from . import flit as flits
from .flit import Flit
from .mesh import (KIND_AR, KIND_AW, KIND_B, KIND_CREDIT, KIND_R, KIND_W, REQ_SUBS, RSP_SUBS, SUB_AR, SUB_AW,
                   SUB_B, SUB_R, SUB_W)

DST_DEPTH = 4
SRC_DEPTH = 2
RD_OUTSTANDING = 16
WR_OUTSTANDING = 16
FLIT_BEATS = 4
LAT_SAT = 4095
VIOL_SAT = 65535
REQ_KIND_OF_SUB = (KIND_AR, KIND_AW, KIND_W)
RSP_KIND_OF_SUB = (KIND_R, KIND_B)


class Entry:
    """One flit in a source queue, from its ready cycle"""

    __slots__ = ("kind", "payload", "ready", "eligible", "counted", "tag")

    def __init__(self, kind, payload, ready, tag=None):
        self.kind = kind
        self.payload = payload
        self.ready = ready
        self.eligible = None
        self.counted = False
        self.tag = tag


class Sent:
    """A flit the model predicts at a router's local input"""

    __slots__ = ("node", "cycle", "flit", "flow", "latency", "conn")

    def __init__(self, node, cycle, flit, flow, latency, conn):
        self.node = node
        self.cycle = cycle
        self.flit = flit
        self.flow = flow
        self.latency = latency
        self.conn = conn


class Injector:
    """Source queues, credits, owed credits and slot choice of one NI"""

    def __init__(self, model, node, conns, subs, kinds):
        self.model = model
        self.node = node
        self.conns = conns
        self.subs = subs
        self.kinds = kinds
        self.queues = [[deque() for _ in range(subs)] for _ in range(conns)]
        self.credits = [[DST_DEPTH] * subs for _ in range(conns)]
        self.owed = [[0, 0, 0] for _ in range(conns)]
        self.pointer = [0] * conns
        self.leaving = {}

    def count(self, conn, sub, cycle):
        """Entries the sub-queue holds in cycle. A head chosen in this cycle is still held until its end."""
        held = sum(1 for entry in self.queues[conn][sub] if entry.ready <= cycle)
        return held + (1 if self.leaving.get((conn, sub)) == cycle else 0)

    def push(self, conn, sub, entry):
        self.queues[conn][sub].append(entry)

    def head(self, conn, sub, cycle):
        queue = self.queues[conn][sub]
        if queue and queue[0].ready <= cycle:
            return queue[0]
        return None

    def idle(self):
        return (all(not queue for queues in self.queues for queue in queues)
                and all(credit == DST_DEPTH for credits in self.credits for credit in credits)
                and all(not any(owed) for owed in self.owed))

    def track_ages(self, cycle):
        """Mark first eligible cycles and count violations at the age BOUND - D"""
        model = self.model
        for conn in range(self.conns):
            flow = model.flow_of(self.node, conn)
            delay = model.delays[flow]
            for sub in range(self.subs):
                entry = self.head(conn, sub, cycle)
                if entry is None or self.credits[conn][sub] <= 0:
                    continue
                if entry.eligible is None:
                    entry.eligible = cycle
                limit = max(model.bound_regs[flow] - delay, 0)
                if not entry.counted and min(cycle - entry.eligible, LAT_SAT) == limit:
                    entry.counted = True
                    model.violation(flow, cycle)

    def decide(self, cycle, slot):
        """Choice in the cycle before slot; returns a Sent or None"""
        model = self.model
        peer = model.schedule.entry(self.node, slot)
        if peer is None:
            return None
        if self.node_is_mem:
            if peer >= model.mesh.num_req:
                return None
        elif peer >= model.mesh.num_ch:
            return None
        conn = peer
        flow = model.flow_of(self.node, conn)
        winner = None
        for step in range(self.subs):
            sub = (self.pointer[conn] + step) % self.subs
            if self.head(conn, sub, cycle) is not None and self.credits[conn][sub] > 0:
                winner = sub
                break
        credits = tuple(self.owed[conn])
        if winner is None and not any(credits):
            return None
        dst = model.peer_node(self.node, conn)
        dst_x, dst_y = model.mesh.xy(dst)
        latency = None
        if winner is None:
            kind, payload = KIND_CREDIT, 0
        else:
            entry = self.queues[conn][winner].popleft()
            self.leaving[(conn, winner)] = cycle
            self.credits[conn][winner] -= 1
            self.pointer[conn] = (winner + 1) % self.subs
            kind, payload = entry.kind, entry.payload
            latency = min(cycle - entry.eligible, LAT_SAT) + 1 + model.delays[flow]
            latency = min(latency, LAT_SAT)
        self.owed[conn] = [0, 0, 0]
        flit = Flit(kind, dst_x, dst_y, self.node, credits, payload)
        return Sent(self.node, cycle + 1, flit, flow, latency, conn)


class ReqNI:
    """Requestor NI: AXI slave, request sub-queues, R and B return"""

    def __init__(self, model, req):
        self.model = model
        self.req = req
        self.node = model.mesh.req_node(req)
        channels = model.mesh.num_ch
        self.inject = Injector(model, self.node, channels, REQ_SUBS, REQ_KIND_OF_SUB)
        self.inject.node_is_mem = False
        self.r_buffer = [deque() for _ in range(channels)]
        self.b_buffer = [deque() for _ in range(channels)]
        self.r_port = None
        self.r_beat = 0
        self.r_pointer = 0
        self.b_port = None
        self.b_pointer = 0
        self.aw_order = deque()
        self.packer = []
        self.reads = []
        self.writes = []

    # acceptance

    def outstanding_at_other(self, bursts, ident, ch):
        return any(other_id == ident and other_ch != ch for other_id, other_ch in bursts)

    def ar_ready(self, cycle, addr, ident):
        model = self.model
        ch = model.channel(addr)
        if cycle < model.live_cycle or not model.open_for_ar(self):
            return False
        return (len(self.reads) < RD_OUTSTANDING and not self.outstanding_at_other(self.reads, ident, ch)
                and self.inject.count(ch, SUB_AR, cycle) < SRC_DEPTH)

    def aw_ready(self, cycle, addr, ident):
        model = self.model
        ch = model.channel(addr)
        if cycle < model.live_cycle or not model.open_for_aw():
            return False
        return (len(self.writes) < WR_OUTSTANDING and not self.outstanding_at_other(self.writes, ident, ch)
                and self.inject.count(ch, SUB_AW, cycle) < SRC_DEPTH)

    def w_ready(self, cycle, last):
        """True or False, or None when the beat's burst has its AW in this cycle"""
        if not self.aw_order:
            return None
        ch, _, beats = self.aw_order[0]
        closes = last or len(self.packer) == FLIT_BEATS - 1
        return not closes or self.inject.count(ch, SUB_W, cycle) < SRC_DEPTH

    def incomplete_write(self):
        return bool(self.aw_order)

    # handshakes

    def on_ar(self, cycle, fields):
        model = self.model
        ch = model.channel(fields["addr"])
        payload = flits.addr_payload(model.ctrl_addr(fields["addr"]), fields["id"], fields["len"], fields["size"],
                                     fields["burst"], fields.get("lock", 0), fields.get("cache", 0),
                                     fields.get("prot", 0), fields.get("qos", 0))
        self.inject.push(ch, SUB_AR, Entry(KIND_AR, payload, cycle + 1, tag=cycle))
        self.reads.append((fields["id"], ch))
        model.note_request(self.req, ch, "ar", cycle, fields)

    def on_aw(self, cycle, fields):
        model = self.model
        ch = model.channel(fields["addr"])
        payload = flits.addr_payload(model.ctrl_addr(fields["addr"]), fields["id"], fields["len"], fields["size"],
                                     fields["burst"], fields.get("lock", 0), fields.get("cache", 0),
                                     fields.get("prot", 0), fields.get("qos", 0))
        self.inject.push(ch, SUB_AW, Entry(KIND_AW, payload, cycle + 1, tag=cycle))
        self.writes.append((fields["id"], ch))
        self.aw_order.append([ch, fields["len"] + 1, 0])
        model.note_request(self.req, ch, "aw", cycle, fields)

    def on_w(self, cycle, data, strb, last):
        model = self.model
        if not self.aw_order:
            model.error(cycle, f"requestor {self.req}: W beat accepted with no AW accepted before it")
            return
        burst = self.aw_order[0]
        ch = burst[0]
        burst[2] += 1
        self.packer.append((data, strb))
        if burst[2] == burst[1] and not last:
            model.error(cycle, f"requestor {self.req}: beat {burst[2]} of a {burst[1]}-beat burst without WLAST")
        if last or len(self.packer) == FLIT_BEATS:
            self.inject.push(ch, SUB_W, Entry(KIND_W, flits.w_payload(self.packer, last), cycle + 1, tag=cycle))
            self.packer = []
        if last:
            self.aw_order.popleft()

    # response return

    def choose_r(self, cycle):
        if self.r_port is not None:
            return
        channels = self.model.mesh.num_ch
        for step in range(channels):
            ch = (self.r_pointer + step) % channels
            if self.r_buffer[ch] and self.r_buffer[ch][0][0] <= cycle:
                self.r_port = ch
                self.r_beat = 0
                self.r_pointer = (ch + 1) % channels
                return

    def choose_b(self, cycle):
        if self.b_port is not None:
            return
        channels = self.model.mesh.num_ch
        for step in range(channels):
            ch = (self.b_pointer + step) % channels
            if self.b_buffer[ch] and self.b_buffer[ch][0][0] <= cycle:
                self.b_port = ch
                self.b_pointer = (ch + 1) % channels
                return

    def r_expect(self):
        """(id, data, resp, last) of the R beat presented, or None"""
        if self.r_port is None:
            return None
        _, payload = self.r_buffer[self.r_port][0]
        ident, beats, last = flits.r_beats(payload)
        data, resp = beats[self.r_beat]
        return ident, data, resp, int(bool(last) and self.r_beat == len(beats) - 1)

    def b_expect(self):
        if self.b_port is None:
            return None
        _, payload = self.b_buffer[self.b_port][0]
        return payload >> 2, payload & 3

    def on_r(self, cycle):
        ch = self.r_port
        _, payload = self.r_buffer[ch][0]
        ident, beats, last = flits.r_beats(payload)
        self.r_beat += 1
        if self.r_beat == len(beats):
            self.r_buffer[ch].popleft()
            self.inject.owed[ch][SUB_R] += 1
            self.r_port = None
            if last:
                self.reads.remove((ident, ch))

    def on_b(self, cycle):
        ch = self.b_port
        _, payload = self.b_buffer[ch].popleft()
        self.inject.owed[ch][SUB_B] += 1
        self.b_port = None
        self.writes.remove((payload >> 2, ch))

    def idle(self):
        return (self.inject.idle() and not self.packer and not self.aw_order and not self.reads and not self.writes
                and all(not buffer for buffer in self.r_buffer) and all(not buffer for buffer in self.b_buffer))


class MemNI:
    """Memory NI: eight AXI masters toward one controller"""

    def __init__(self, model, ch):
        self.model = model
        self.ch = ch
        self.node = model.mesh.mem_node(ch)
        reqs = model.mesh.num_req
        self.inject = Injector(model, self.node, reqs, RSP_SUBS, RSP_KIND_OF_SUB)
        self.inject.node_is_mem = True
        self.ar_buffer = [deque() for _ in range(reqs)]
        self.aw_buffer = [deque() for _ in range(reqs)]
        self.w_buffer = [deque() for _ in range(reqs)]
        self.w_beat = [0] * reqs
        self.r_packer = [[] for _ in range(reqs)]
        self.r_packer_id = [None] * reqs

    def head(self, buffer, cycle):
        if buffer and buffer[0][0] <= cycle:
            return buffer[0][1]
        return None

    def ar_expect(self, req, cycle):
        payload = self.head(self.ar_buffer[req], cycle)
        return None if payload is None else flits.addr_fields(payload)

    def aw_expect(self, req, cycle):
        payload = self.head(self.aw_buffer[req], cycle)
        return None if payload is None else flits.addr_fields(payload)

    def w_expect(self, req, cycle):
        payload = self.head(self.w_buffer[req], cycle)
        if payload is None:
            return None
        beats, last = flits.w_beats(payload)
        data, strb = beats[self.w_beat[req]]
        return data, strb, int(bool(last) and self.w_beat[req] == len(beats) - 1)

    def r_ready(self, req, cycle):
        return cycle >= self.model.live_cycle and self.inject.count(req, SUB_R, cycle) < SRC_DEPTH

    def b_ready(self, req, cycle):
        return cycle >= self.model.live_cycle and self.inject.count(req, SUB_B, cycle) < SRC_DEPTH

    def on_ar(self, req, cycle):
        self.ar_buffer[req].popleft()
        self.inject.owed[req][SUB_AR] += 1

    def on_aw(self, req, cycle):
        self.aw_buffer[req].popleft()
        self.inject.owed[req][SUB_AW] += 1

    def on_w(self, req, cycle):
        _, payload = self.w_buffer[req][0]
        beats, _ = flits.w_beats(payload)
        self.w_beat[req] += 1
        if self.w_beat[req] == len(beats):
            self.w_buffer[req].popleft()
            self.w_beat[req] = 0
            self.inject.owed[req][SUB_W] += 1

    def on_r(self, req, cycle, ident, data, resp, last):
        packer = self.r_packer[req]
        if packer and self.r_packer_id[req] != ident:
            self.model.error(cycle, f"channel {self.ch} port of requestor {req}: RID {ident} inside a flit of "
                                    f"RID {self.r_packer_id[req]}")
        self.r_packer_id[req] = ident
        packer.append((data, resp))
        if last or len(packer) == FLIT_BEATS:
            self.inject.push(req, SUB_R, Entry(KIND_R, flits.r_payload(ident, packer, last), cycle + 1, tag=cycle))
            self.r_packer[req] = []

    def on_b(self, req, cycle, ident, resp):
        self.inject.push(req, SUB_B, Entry(KIND_B, flits.b_payload(ident, resp), cycle + 1, tag=cycle))

    def idle(self):
        return (self.inject.idle() and all(not packer for packer in self.r_packer)
                and all(not buffer for buffer in self.ar_buffer + self.aw_buffer + self.w_buffer))


class NocModel:
    """Cycle-level prediction of every flit and every NoC output from the port handshakes.

    step(cycle, handshakes) runs one cycle: arrivals, output predictions
    (self.expect), slot choices (self.sends, flits at the local inputs in the
    next cycle), then the observed handshakes of the cycle.
    """

    def __init__(self, mesh, schedule, bound_regs=None, chan_pos=12):
        self.mesh = mesh
        self.schedule = schedule
        self.chan_pos = chan_pos
        self.delays = [mesh.flow_delay(flow) for flow in range(mesh.num_flow)]
        self.bound_regs = list(bound_regs) if bound_regs else [LAT_SAT] * mesh.num_flow
        self.errors = []
        self.max_errors = 400
        self.mon_en = True
        self.reset(0)

    # configuration and run state

    def reset(self, first_cycle):
        """Core reset ending so that first_cycle is the first core cycle, slot counters at 0"""
        mesh = self.mesh
        self.reqs = [ReqNI(self, req) for req in range(mesh.num_req)]
        self.mems = [MemNI(self, ch) for ch in range(mesh.num_ch)]
        self.injectors = {ni.node: ni.inject for ni in self.reqs + self.mems}
        self.arrivals = {}
        self.slot_origin = first_cycle
        # every ready output opens one cycle after the first core cycle
        self.live_cycle = first_cycle + 1
        self.running = True
        self.run_known = True
        self.sends = []
        self.sent_log = []
        self.clear_monitor()
        self.flow_latency = [[] for _ in range(mesh.num_flow)]
        self.flow_sent = [[] for _ in range(mesh.num_flow)]

    def clear_monitor(self):
        self.maxlat = [0] * self.mesh.num_flow
        self.viol_cnt = [0] * self.mesh.num_flow
        self.viol_cycles = []

    def restart(self, first_cycle, schedule=None):
        """Slot counters read 0 in first_cycle, with a new schedule"""
        if schedule is not None:
            self.schedule = schedule
        self.slot_origin = first_cycle
        self.running = True
        self.run_known = True

    def stop(self):
        self.running = False
        self.run_known = True

    def run_unknown(self):
        """A CTRL write is in its crossing: acceptance is not predicted until stop() or restart()"""
        self.run_known = False

    def slot(self, cycle):
        return (cycle - self.slot_origin) % self.schedule.period

    def open_for_ar(self, ni):
        return self.running or ni.incomplete_write()

    def open_for_aw(self):
        return self.running

    # numbering

    def flow_of(self, node, conn):
        if self.mesh.is_mem(node):
            return self.mesh.flow(self.mesh.conn(conn, self.mesh.unit(node)), True)
        return self.mesh.flow(self.mesh.conn(self.mesh.unit(node), conn), False)

    def peer_node(self, node, conn):
        if self.mesh.is_mem(node):
            return self.mesh.req_node(conn)
        return self.mesh.mem_node(conn)

    def channel(self, addr):
        # The 2 by 2 mesh ignores the upper bit of the field, so every address still reaches a channel
        return (addr >> self.chan_pos) & (self.mesh.num_ch - 1)

    def ctrl_addr(self, addr):
        pos = self.chan_pos
        return ((addr >> (pos + 2)) << pos) | (addr & ((1 << pos) - 1))

    # reports

    def error(self, cycle, text):
        if len(self.errors) < self.max_errors:
            self.errors.append(f"cycle {cycle}: {text}")

    def violation(self, flow, cycle):
        if self.mon_en:
            self.viol_cnt[flow] = min(self.viol_cnt[flow] + 1, VIOL_SAT)
            self.viol_cycles.append((cycle, flow))

    def note_request(self, req, ch, kind, cycle, fields):
        pass

    def idle(self):
        return (all(ni.idle() for ni in self.reqs) and all(ni.idle() for ni in self.mems) and not self.arrivals)

    # one cycle

    def step(self, cycle, handshakes):
        """handshakes: {"req": {q: {"ar": fields, ...}}, "mem": {k: {"ar": fields, ...}}} of this cycle"""
        self.begin(cycle)
        self.end(cycle, handshakes)

    def begin(self, cycle):
        """Arrivals, output predictions and slot choices of the cycle"""
        self.arrive(cycle)
        self.expect = self.predict(cycle)
        for injector in self.injectors.values():
            injector.track_ages(cycle)
        slot = (self.slot(cycle) + 1) % self.schedule.period
        self.sends = []
        for node in sorted(self.injectors):
            sent = self.injectors[node].decide(cycle, slot)
            if sent is None:
                continue
            self.sends.append(sent)
            self.schedule_arrival(sent)
            if sent.latency is not None:
                self.flow_latency[sent.flow].append(sent.latency)
                self.flow_sent[sent.flow].append((sent.latency, self.schedule))
                if self.mon_en:
                    self.maxlat[sent.flow] = max(self.maxlat[sent.flow], sent.latency)
        return self.expect

    def end(self, cycle, handshakes):
        self.apply(cycle, handshakes)

    def schedule_arrival(self, sent):
        delay = self.delays[sent.flow]
        self.arrivals.setdefault(sent.cycle + delay, []).append(sent)
        self.sent_log.append(sent)

    def arrive(self, cycle):
        for sent in self.arrivals.pop(cycle, []):
            flit = sent.flit
            dst = self.mesh.node(flit.dst_x, flit.dst_y)
            src_unit = self.mesh.unit(sent.node)
            if self.mesh.is_mem(dst):
                ni = self.mems[self.mesh.unit(dst)]
                conn = src_unit
                for sub in range(RSP_SUBS):
                    ni.inject.credits[conn][sub] += flit.credits[sub]
                if flit.kind == KIND_AR:
                    ni.ar_buffer[conn].append((cycle, flit.payload))
                elif flit.kind == KIND_AW:
                    ni.aw_buffer[conn].append((cycle, flit.payload))
                elif flit.kind == KIND_W:
                    ni.w_buffer[conn].append((cycle, flit.payload))
                buffers = (ni.ar_buffer[conn], ni.aw_buffer[conn], ni.w_buffer[conn])
            else:
                ni = self.reqs[self.mesh.unit(dst)]
                conn = src_unit
                for sub in range(REQ_SUBS):
                    ni.inject.credits[conn][sub] += flit.credits[sub]
                if flit.kind == KIND_R:
                    ni.r_buffer[conn].append((cycle, flit.payload))
                elif flit.kind == KIND_B:
                    ni.b_buffer[conn].append((cycle, flit.payload))
                buffers = (ni.r_buffer[conn], ni.b_buffer[conn])
            for buffer in buffers:
                if len(buffer) > DST_DEPTH:
                    self.error(cycle, f"destination buffer of node {dst} connection {conn} holds {len(buffer)} flits")
            for sub, credit in enumerate(ni.inject.credits[conn]):
                if credit > DST_DEPTH:
                    self.error(cycle, f"node {dst} connection {conn} sub-channel {sub} has {credit} credits")

    def predict(self, cycle):
        """Outputs the specification fixes for this cycle"""
        expect = {"mem": {}, "req": {}}
        mesh = self.mesh
        for ch, ni in enumerate(self.mems):
            for req in range(mesh.num_req):
                port = mesh.mst(req, ch)
                expect["mem"][port] = {
                    "ar": ni.ar_expect(req, cycle),
                    "aw": ni.aw_expect(req, cycle),
                    "w": ni.w_expect(req, cycle),
                    "rready": ni.r_ready(req, cycle),
                    "bready": ni.b_ready(req, cycle),
                }
        for req, ni in enumerate(self.reqs):
            ni.choose_r(cycle)
            ni.choose_b(cycle)
            expect["req"][req] = {"r": ni.r_expect(), "b": ni.b_expect()}
        return expect

    def apply(self, cycle, handshakes):
        mesh = self.mesh
        for req, events in handshakes.get("req", {}).items():
            ni = self.reqs[req]
            if "r" in events:
                ni.on_r(cycle)
            if "b" in events:
                ni.on_b(cycle)
            if "ar" in events:
                ni.on_ar(cycle, events["ar"])
            if "aw" in events:
                ni.on_aw(cycle, events["aw"])
            if "w" in events:
                beat = events["w"]
                ni.on_w(cycle, beat["data"], beat["strb"], beat["last"])
        for port, events in handshakes.get("mem", {}).items():
            ch, req = divmod(port, mesh.num_req)
            ni = self.mems[ch]
            if "ar" in events:
                ni.on_ar(req, cycle)
            if "aw" in events:
                ni.on_aw(req, cycle)
            if "w" in events:
                ni.on_w(req, cycle)
            if "r" in events:
                beat = events["r"]
                ni.on_r(req, cycle, beat["id"], beat["data"], beat["resp"], beat["last"])
            if "b" in events:
                ni.on_b(req, cycle, events["b"]["id"], events["b"]["resp"])


CHANNELS = ("ar", "aw", "w", "b", "r")


class ModelChecker:
    """Compares the model's predictions with the observed ports and router local inputs.

    feed(cycle, obs) takes an observation with valid and ready masks per AXI
    channel (obs.req_valid["ar"] bit q, obs.mem_valid["ar"] bit k, ...), field
    readers obs.req_fields(channel, q) and obs.mem_fields(channel, k), and
    the router local input and local output of every node (obs.local_in[n],
    obs.local_out[n], flit values, 0 when empty).
    """

    def __init__(self, model):
        self.model = model
        self.pending_sends = {}
        self.pending_arrivals = {}
        self.counts = {"sends": 0, "arrivals": 0, "req_beats": 0, "mem_beats": 0}
        self.in_reset = False

    def error(self, cycle, text):
        self.model.error(cycle, text)

    def feed(self, cycle, obs):
        model = self.model
        mesh = model.mesh
        handshakes = {"req": {}, "mem": {}}

        # Gather this cycle's handshakes with the fields they carry
        for channel in CHANNELS:
            fire = obs.req_valid[channel] & obs.req_ready[channel]
            while fire:
                req = (fire & -fire).bit_length() - 1
                fire &= fire - 1
                handshakes["req"].setdefault(req, {})[channel] = obs.req_fields(channel, req)
            fire = obs.mem_valid[channel] & obs.mem_ready[channel]
            while fire:
                port = (fire & -fire).bit_length() - 1
                fire &= fire - 1
                handshakes["mem"].setdefault(port, {})[channel] = obs.mem_fields(channel, port)

        expect = model.begin(cycle)
        self.check_req(cycle, obs, expect, handshakes)
        self.check_mem(cycle, obs, expect, handshakes)
        self.check_local(cycle, obs)
        for sent in model.sends:
            self.pending_sends[(sent.cycle, sent.node)] = sent
            dst = mesh.node(sent.flit.dst_x, sent.flit.dst_y)
            self.pending_arrivals[(sent.cycle + model.delays[sent.flow] - 1, dst)] = sent
        model.apply(cycle, handshakes)

    # requestor ports

    def check_req(self, cycle, obs, expect, handshakes):
        model = self.model
        for req, ni in enumerate(model.reqs):
            bit = 1 << req
            events = handshakes["req"].get(req, {})

            # acceptance of AR, AW and W
            if model.run_known:
                if obs.req_valid["ar"] & bit:
                    fields = events.get("ar") or obs.req_fields("ar", req)
                    want = ni.ar_ready(cycle, fields["addr"], fields["id"])
                    if want != bool(obs.req_ready["ar"] & bit):
                        self.error(cycle, f"requestor {req}: req_arready {int(not want)} for ARID {fields['id']} "
                                          f"addr 0x{fields['addr']:x}, expected {int(want)} ({self.ar_state(ni, cycle, fields)})")
                if obs.req_valid["aw"] & bit:
                    fields = events.get("aw") or obs.req_fields("aw", req)
                    want = ni.aw_ready(cycle, fields["addr"], fields["id"])
                    if want != bool(obs.req_ready["aw"] & bit):
                        self.error(cycle, f"requestor {req}: req_awready {int(not want)} for AWID {fields['id']} "
                                          f"addr 0x{fields['addr']:x}, expected {int(want)}")
            if obs.req_valid["w"] & bit:
                fields = events.get("w") or obs.req_fields("w", req)
                want = ni.w_ready(cycle, fields["last"])
                if want is None and "aw" not in events:
                    want = False
                if want is not None and want != bool(obs.req_ready["w"] & bit):
                    self.error(cycle, f"requestor {req}: req_wready {int(not want)}, expected {int(want)}")

            # R and B presented
            for channel, seen_fields in (("r", ("id", "data", "resp", "last")), ("b", ("id", "resp"))):
                want = expect["req"][req][channel]
                valid = bool(obs.req_valid[channel] & bit)
                if want is None and valid:
                    self.error(cycle, f"requestor {req}: req_{channel}valid high with nothing to return")
                elif want is not None and not valid:
                    self.error(cycle, f"requestor {req}: req_{channel}valid low, expected "
                                      f"{dict(zip(seen_fields, want))}")
                elif want is not None:
                    fields = events.get(channel) or obs.req_fields(channel, req)
                    seen = tuple(fields[name] for name in seen_fields)
                    if seen != tuple(want):
                        self.error(cycle, f"requestor {req}: {channel.upper()} {self.show(seen_fields, seen)}, "
                                          f"expected {self.show(seen_fields, want)}")
                    if channel == "r" and channel in events:
                        self.counts["req_beats"] += 1

    def ar_state(self, ni, cycle, fields):
        ch = self.model.channel(fields["addr"])
        return (f"channel {ch}, {len(ni.reads)} reads outstanding, AR queue {ni.inject.count(ch, SUB_AR, cycle)}, "
                f"running {self.model.running}")

    @staticmethod
    def show(names, values):
        return " ".join(f"{name} 0x{value:x}" if name == "data" else f"{name} {value}"
                        for name, value in zip(names, values))

    # master ports

    def check_mem(self, cycle, obs, expect, handshakes):
        model = self.model
        for port in range(model.mesh.num_conn):
            bit = 1 << port
            want = expect["mem"][port]
            events = handshakes["mem"].get(port, {})
            for channel in ("ar", "aw", "w"):
                valid = bool(obs.mem_valid[channel] & bit)
                if want[channel] is None and valid:
                    self.error(cycle, f"master port {port}: mem_{channel}valid high with nothing buffered")
                elif want[channel] is not None and not valid:
                    self.error(cycle, f"master port {port}: mem_{channel}valid low, expected {self.brief(want[channel])}")
                elif want[channel] is not None:
                    fields = events.get(channel) or obs.mem_fields(channel, port)
                    if channel == "w":
                        seen = (fields["data"], fields["strb"], fields["last"])
                        if seen != want["w"]:
                            self.error(cycle, f"master port {port}: W {self.show(('data', 'strb', 'last'), seen)}, "
                                              f"expected {self.show(('data', 'strb', 'last'), want['w'])}")
                        if "w" in events:
                            self.counts["mem_beats"] += 1
                    else:
                        mismatch = {name: (fields[name], value) for name, value in want[channel].items()
                                    if fields.get(name, 0) != value}
                        if mismatch:
                            self.error(cycle, f"master port {port}: {channel.upper()} fields (seen, expected) {mismatch}")
            for channel in ("r", "b"):
                ready = bool(obs.mem_ready[channel] & bit)
                if ready != want[channel + "ready"]:
                    self.error(cycle, f"master port {port}: mem_{channel}ready {int(ready)}, expected "
                                      f"{int(want[channel + 'ready'])}")

    @staticmethod
    def brief(value):
        if isinstance(value, dict):
            return f"addr 0x{value['addr']:x} id {value['id']} len {value['len']}"
        return "a W beat"

    # router local ports

    def check_local(self, cycle, obs):
        model = self.model
        for node in range(model.mesh.num_node):
            sent = self.pending_sends.pop((cycle, node), None)
            seen = obs.local_in[node]
            want = flits.encode(sent.flit) if sent is not None else 0
            if seen != want:
                self.error(cycle, f"node {node} local input: {flits.describe(flits.decode(seen))}, expected "
                                  f"{flits.describe(sent.flit) if sent else 'empty'} (slot {model.slot(cycle)})")
            elif sent is not None:
                self.counts["sends"] += 1
            arrival = self.pending_arrivals.pop((cycle, node), None)
            if obs.local_out is None:
                continue
            seen = obs.local_out[node]
            want = flits.encode(arrival.flit) if arrival is not None else 0
            if seen != want:
                self.error(cycle, f"node {node} local output: {flits.describe(flits.decode(seen))}, expected "
                                  f"{flits.describe(arrival.flit) if arrival else 'empty'}")
            elif arrival is not None:
                self.counts["arrivals"] += 1
