"""NoC reference model against hand-worked cases of the specification"""

from noc.env.schedules import reset_schedule
from noc.model import flit as flits
from noc.model.bound_calc import bounds
from noc.model.mesh import KIND_AR, KIND_AW, KIND_CREDIT, KIND_R, KIND_W, Mesh, Schedule
from noc.model.noc_model import NocModel

MESH = Mesh()


def ar(addr, ident=0, length=3):
    return {"addr": addr, "id": ident, "len": length, "size": 4, "burst": 1}


def run(model, cycles, events=None, reacts=None):
    """Steps the model; events[cycle] are handshakes, reacts(model, cycle) may add more; returns sends by cycle"""
    sends = {}
    for cycle in range(cycles):
        model.begin(cycle)
        handshakes = dict(events.get(cycle, {})) if events else {}
        if reacts:
            handshakes = reacts(model, cycle, handshakes)
        model.end(cycle, handshakes)
        for sent in model.sends:
            sends.setdefault(sent.cycle, []).append(sent)
    return sends


def test_single_read_timing():
    """q1 reads from channel 1: AR at 0, sent in request slot 3, buffered at 6, credit back on slot 15"""
    model = NocModel(MESH, reset_schedule(), bounds(reset_schedule()))
    port = MESH.mst(1, 1)
    seen = {}

    def reacts(model, cycle, handshakes):
        if model.expect["mem"][port]["ar"] is not None and "ar" not in seen:
            seen["ar"] = cycle
            handshakes.setdefault("mem", {})[port] = {"ar": {}}
        return handshakes

    events = {0: {"req": {1: {"ar": ar(0x1000)}}}}
    sends = run(model, 40, events, reacts)
    first = sends[3][0]
    assert first.node == MESH.req_node(1) and first.flit.kind == KIND_AR
    assert first.latency == 1 + 1 + 3
    assert flits.addr_fields(first.flit.payload)["addr"] == 0
    assert seen["ar"] == 6

    # the owed AR credit rides the next response slot of connection 5 (15), credit only
    credit = [sent for sent in sends.get(15, []) if sent.node == MESH.mem_node(1)]
    assert credit and credit[0].flit.kind == KIND_CREDIT and credit[0].flit.credits == (1, 0, 0)
    assert model.reqs[1].inject.credits[1] == [4, 4, 4]


def test_round_robin_and_bound_reached():
    """AR, AW and W heads eligible together leave in three slots in that order; the last takes the whole bound"""
    schedule = reset_schedule()
    model = NocModel(MESH, schedule, bounds(schedule))
    req, ch = 0, 0
    flow = MESH.flow(MESH.conn(req, ch), False)
    # request slots of connection 0: 10, 21, 31; heads ready in cycle 11 wait for 21, 31 and 42
    events = {
        10: {"req": {req: {"ar": ar(0x0), "aw": ar(0x0, length=0)}}},
        11: {"req": {req: {"w": {"data": 5, "strb": 0xFFFF, "last": 1}}}},
    }
    sends = run(model, 60, events)
    mine = [(cycle, sent.flit.kind, sent.latency) for cycle, items in sorted(sends.items()) for sent in items
            if sent.flow == flow]
    assert [kind for _, kind, _ in mine] == [KIND_AR, KIND_AW, KIND_W]
    assert [cycle for cycle, _, _ in mine] == [21, 31, 42]
    assert mine[-1][2] == 42 - 12 + 3
    assert max(latency for _, _, latency in mine) <= bounds(schedule)[flow]


def test_credits_stop_a_fifth_read():
    """With the master port never ready, four ARs use the four credits and the fifth waits"""
    schedule = reset_schedule()
    model = NocModel(MESH, schedule, bounds(schedule))
    events = {cycle: {"req": {2: {"ar": ar(0x2000 + 0x10 * cycle, ident=cycle)}}} for cycle in (0, 1)}
    sends = {}

    def reacts(model, cycle, handshakes):
        # Refill the AR queue whenever it has room, five ARs in all
        ni = model.reqs[2]
        if cycle >= 2 and len(ni.reads) < 5 and ni.ar_ready(cycle, 0x2000, 40 + cycle):
            handshakes = {"req": {2: {"ar": ar(0x2000, ident=1)}}}
        return handshakes

    sends = run(model, 200, events, reacts)
    kinds = [sent.flit.kind for items in sends.values() for sent in items if sent.node == MESH.req_node(2)]
    assert kinds.count(KIND_AR) == 4
    assert model.reqs[2].inject.credits[2][0] == 0
    assert len(model.mems[2].ar_buffer[2]) == 4


def test_chosen_head_holds_its_entry_in_the_decision_cycle():
    """Two ARs fill connection 0's AR queue; a third waits through the decision cycle of slot 10 and is
    accepted in the cycle after it"""
    schedule = reset_schedule()
    model = NocModel(MESH, schedule, bounds(schedule))
    ni = model.reqs[0]
    ready = {}

    def reacts(model, cycle, handshakes):
        if cycle in (0, 1):
            return {"req": {0: {"ar": ar(0x10 * cycle, ident=cycle)}}}
        ready[cycle] = ni.ar_ready(cycle, 0x40, 7)
        if ready[cycle] and len(ni.reads) < 3:
            return {"req": {0: {"ar": ar(0x40, ident=7)}}}
        return handshakes

    run(model, 12, None, reacts)
    assert not ready[9], "the head chosen in cycle 9 for slot 10 still holds its entry in cycle 9"
    assert ready[10]


def test_r_interleaves_at_flit_boundaries():
    """A long burst on channel 1 and a one-flit burst on channel 0 share q0's R port flit by flit"""
    schedule = reset_schedule()
    model = NocModel(MESH, schedule, bounds(schedule))
    ni = model.reqs[0]
    ni.reads += [(1, 1), (2, 0)]
    long_flits = [flits.r_payload(1, [(beat, 0)] * 4, last=index == 3) for index, beat in enumerate(range(4))]
    for payload in long_flits:
        ni.r_buffer[1].append((0, payload))
    ni.r_buffer[0].append((2, flits.r_payload(2, [(9, 0)] * 4, last=True)))
    order = []
    for cycle in range(40):
        expect = model.predict(cycle)
        beat = expect["req"][0]["r"]
        handshakes = {}
        if beat is not None:
            order.append(beat[0])
            handshakes = {"req": {0: {"r": {}}}}
        model.apply(cycle, handshakes)
    assert order == [1] * 4 + [2] * 4 + [1] * 12


def test_violation_counted_once():
    """A bound below the path delay makes every sent flit a violation, counted once each"""
    schedule = reset_schedule()
    flow = MESH.flow(MESH.conn(3, 3), False)
    regs = bounds(schedule)
    regs[flow] = 2
    model = NocModel(MESH, schedule, regs)
    events = {5: {"req": {3: {"ar": ar(0x3000)}}}, 40: {"req": {3: {"ar": ar(0x3000)}}}}
    run(model, 120, events)
    assert model.viol_cnt[flow] == 2
    assert sum(model.viol_cnt) == 2


def test_request_without_slot_never_leaves():
    schedule = Schedule.empty(MESH, 8)
    model = NocModel(MESH, schedule, [100] * 64)
    sends = run(model, 50, {0: {"req": {4: {"ar": ar(0x3000)}}}})
    assert not sends
    assert model.reqs[4].inject.count(3, 0, 49) == 1


def test_w_packs_four_beats_and_closes_at_wlast():
    schedule = reset_schedule()
    model = NocModel(MESH, schedule, bounds(schedule))
    events = {0: {"req": {6: {"aw": ar(0x1000, length=5)}}}}
    for beat in range(6):
        events.setdefault(1 + beat, {"req": {6: {}}})["req"][6]["w"] = {"data": beat, "strb": 0xFFFF,
                                                                        "last": int(beat == 5)}
    sends = run(model, 80, events)
    w_flits = [sent.flit for items in sends.values() for sent in items if sent.flit.kind == KIND_W]
    assert [flits.w_beats(flit.payload) for flit in w_flits] == [
        ([(0, 0xFFFF), (1, 0xFFFF), (2, 0xFFFF), (3, 0xFFFF)], 0),
        ([(4, 0xFFFF), (5, 0xFFFF)], 1),
    ]
    aw_flit = [sent.flit for items in sends.values() for sent in items if sent.flit.kind == KIND_AW][0]
    assert (aw_flit.dst_x, aw_flit.dst_y) == (1, 1)


def test_channel_position_and_address():
    model = NocModel(MESH, reset_schedule(), chan_pos=20)
    addr = (0x5 << 22) | (2 << 20) | 0x1234
    assert model.channel(addr) == 2
    assert model.ctrl_addr(addr) == (0x5 << 20) | 0x1234


def test_r_flit_from_master_beats():
    """R beats of one burst pack four to a flit at the memory NI and close at RLAST"""
    schedule = reset_schedule()
    model = NocModel(MESH, schedule, bounds(schedule))
    port = MESH.mst(0, 0)
    events = {}
    for beat in range(6):
        events[beat] = {"mem": {port: {"r": {"id": 7, "data": beat, "resp": 0, "last": int(beat == 5)}}}}
    sends = run(model, 80, events)
    r_flits = [sent.flit for items in sends.values() for sent in items if sent.flit.kind == KIND_R]
    assert [flits.r_beats(flit.payload) for flit in r_flits] == [
        (7, [(0, 0), (1, 0), (2, 0), (3, 0)], 0),
        (7, [(4, 0), (5, 0)], 1),
    ]


def test_encode_round_trip():
    flit = flits.Flit(KIND_AW, 3, 1, 9, (1, 2, 3), flits.addr_payload(0x1_2345_6789, 5, 7, 4, 1, 0, 3, 2, 1))
    value = flits.encode(flit)
    assert value >> 599 == 1
    assert flits.decode(value) == flit
    assert flits.decode(0) is None
