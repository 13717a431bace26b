"""Link checker against an ideal mesh and planted faults"""

from noc.env.link_checker import LinkChecker
from noc.env.schedules import reset_schedule
from noc.model import flit as flits
from noc.model.mesh import EAST, KIND_AR, KIND_R, LOCAL, Mesh

MESH = Mesh()


def flit_value(src, dst, kind=KIND_AR, payload=1):
    x, y = MESH.xy(dst)
    return flits.encode(flits.Flit(kind, x, y, src, (0, 0, 0), payload))


def ideal_trace(schedule, sends, cycles):
    """Router outputs, local inputs and slot counters of an ideal mesh; sends are (cycle, src, dst, value)"""
    outputs = [[[0] * 5 for _ in range(12)] for _ in range(cycles)]
    local_in = [[0] * 12 for _ in range(cycles)]
    for cycle, src, dst, value in sends:
        local_in[cycle][src] = value
        for k, (node, port) in enumerate(MESH.path(src, dst)):
            if cycle + k + 1 < cycles:
                outputs[cycle + k + 1][node][port] = value
    slots = [[cycle % schedule.period] * 12 for cycle in range(cycles)]
    return outputs, local_in, slots


def scheduled_sends(schedule, cycles):
    sends = []
    for cycle in range(cycles - 10):
        for node in range(12):
            flow = schedule.flow_at(node, cycle % schedule.period)
            if flow is None:
                continue
            src, dst, _ = MESH.flow_ends(flow)
            kind = KIND_R if MESH.is_mem(src) else KIND_AR
            sends.append((cycle, src, dst, flit_value(src, dst, kind, payload=cycle)))
    return sends


def feed(checker, trace):
    outputs, local_in, slots = trace
    for cycle in range(len(outputs)):
        checker.feed(cycle, outputs[cycle], local_in[cycle], slots[cycle])


def test_full_schedule_is_clean():
    schedule = reset_schedule()
    checker = LinkChecker(MESH, schedule)
    sends = scheduled_sends(schedule, 100)
    feed(checker, ideal_trace(schedule, sends, 100))
    assert not checker.errors, checker.errors[:5]
    assert checker.counts["sends"] == len([send for send in sends if send[0] + 1 < 100])
    assert checker.counts["arrivals"] > 100


def test_collision_is_reported():
    """Two flits for router 1's east output in one cycle: the lower input wins and one report is made"""
    schedule = reset_schedule()
    checker = LinkChecker(MESH, schedule)
    slot_q0 = schedule.slots_of(MESH.flow(MESH.conn(0, 3), False))[0]
    first = flit_value(0, 7, payload=1)
    second = flit_value(1, 7, payload=2)
    outputs, local_in, slots = ideal_trace(schedule, [(slot_q0, 0, 7, first)], 40)
    # q1 sends in the next cycle, so both flits want (1, east) in cycle slot + 2; local (q1) wins
    local_in[slot_q0 + 1][1] = second
    for k, (node, port) in enumerate(MESH.path(1, 7)):
        outputs[slot_q0 + 2 + k][node][port] = second
    feed(checker, (outputs, local_in, slots))
    assert checker.collisions == [(slot_q0 + 2, 1, EAST)]


def test_lost_flit_and_off_path():
    schedule = reset_schedule()
    slot = schedule.slots_of(MESH.flow(MESH.conn(0, 3), False))[0]
    value = flit_value(0, 7)
    outputs, local_in, slots = ideal_trace(schedule, [(slot, 0, 7, value)], 40)
    outputs[slot + 3][2][EAST] = 0
    outputs[slot + 3][6][LOCAL] = value
    checker = LinkChecker(MESH, schedule)
    feed(checker, (outputs, local_in, slots))
    text = "\n".join(checker.errors)
    assert "lost" in text and "off its XY path" in text


def test_held_flit_changes_arrival():
    schedule = reset_schedule()
    slot = schedule.slots_of(MESH.flow(MESH.conn(0, 3), False))[0]
    value = flit_value(0, 7)
    outputs, local_in, slots = ideal_trace(schedule, [(slot, 0, 7, value)], 40)
    # the flit sits one extra cycle in router 1 and arrives one cycle late
    path = MESH.path(0, 7)
    for k in range(len(path) - 1, 0, -1):
        node, port = path[k]
        outputs[slot + k + 1][node][port] = 0
        outputs[slot + k + 2][node][port] = value
    outputs[slot + 2][1][EAST] = value
    checker = LinkChecker(MESH, schedule)
    feed(checker, (outputs, local_in, slots))
    assert checker.errors


def test_send_outside_its_slot():
    schedule = reset_schedule()
    slots_q0 = schedule.slots_of(MESH.flow(MESH.conn(0, 3), False))
    wrong = next(slot for slot in range(32) if schedule.entry(0, slot) is None)
    value = flit_value(0, 7)
    checker = LinkChecker(MESH, schedule)
    feed(checker, ideal_trace(schedule, [(wrong, 0, 7, value)], 40))
    assert any("table entry" in error for error in checker.errors)
    assert wrong not in slots_q0


def test_slot_counters_must_agree():
    schedule = reset_schedule()
    outputs, local_in, slots = ideal_trace(schedule, [], 20)
    slots[7][5] = 3
    slots[12] = [0] * 12
    checker = LinkChecker(MESH, schedule)
    checker.restart_allowed = False
    feed(checker, (outputs, local_in, slots))
    text = "\n".join(checker.errors)
    assert "differ" in text and "slot counter reads 0" in text


def test_idle_bits_noted_and_flow_still_judged():
    """A register with bits set and valid clear is noted once and judged as empty,
    so that a flit lost at that register is still reported"""
    schedule = reset_schedule()
    sends = [(3, 0, 5, flit_value(0, 5))]
    outputs, local_in, slots = ideal_trace(schedule, sends, 12)
    for cycle in range(12):
        if not outputs[cycle][3][LOCAL]:
            outputs[cycle][3][LOCAL] = 5
    outputs[4][0][EAST] = flit_value(0, 5) & ~(1 << flits.VALID_BIT)
    checker = LinkChecker(MESH, schedule)
    feed(checker, (outputs, local_in, slots))
    assert checker.idle_bits[(3, LOCAL)] == 0
    assert checker.idle_bits[(0, EAST)] == 4
    assert any("lost" in error for error in checker.errors)
    assert not any("valid clear" in error for error in checker.errors)


def test_period_write_followed():
    """After expect_period the counters may go on to the new period; without it the same trace is an error"""
    schedule = reset_schedule()
    short = schedule.copy("short")
    short.period = 8
    outputs, local_in, _ = ideal_trace(schedule, [], 30)
    slots = [[cycle if cycle < 12 else (cycle - 12) % 8] * 12 for cycle in range(30)]
    for expect, clean in ((True, True), (False, False)):
        checker = LinkChecker(MESH, schedule)
        checker.restart_allowed = False
        if expect:
            checker.expect_period(short)
        feed(checker, (outputs, local_in, slots))
        assert (not checker.errors) == clean, checker.errors[:3]
