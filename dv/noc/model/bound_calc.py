"""Butterfly NoC flow bounds and schedule check"""

import sys

from .mesh import LOCAL, NUM_PORT, PORT_NAMES, REQ_SUBS, RSP_SUBS, ROUTE_LEAD

CHECK_NONE, CHECK_COLLISION, CHECK_NO_REQUEST, CHECK_NO_RESPONSE = range(4)
CHECK_NAMES = ("none", "collision", "no request slot", "no response slot")
LAT_MAX = (1 << 12) - 1


class CheckResult:
    """First refused case of a schedule, in the checker's walk order"""

    def __init__(self, kind=CHECK_NONE, slot=0, node=0, port=0, conn=0):
        self.kind = kind
        self.slot = slot
        self.node = node
        self.port = port
        self.conn = conn

    @property
    def passed(self):
        return self.kind == CHECK_NONE

    def fields(self):
        """CHECK_INFO fields that the case defines"""
        if self.kind == CHECK_COLLISION:
            return {"kind": self.kind, "slot": self.slot, "node": self.node, "port": self.port}
        if self.kind in (CHECK_NO_REQUEST, CHECK_NO_RESPONSE):
            return {"kind": self.kind, "conn": self.conn}
        return {"kind": self.kind}

    def __repr__(self):
        if self.kind == CHECK_COLLISION:
            return f"collision in slot {self.slot} at node {self.node} {PORT_NAMES[self.port]}"
        if self.kind != CHECK_NONE:
            return f"{CHECK_NAMES[self.kind]} for connection {self.conn}"
        return "pass"


def decode_check_info(value):
    return {
        "kind": value & 0x3,
        "slot": (value >> 8) & 0x1F,
        "node": (value >> 16) & 0xF,
        "port": (value >> 20) & 0x7,
        "conn": (value >> 24) & 0x1F,
    }


def occupancy(schedule, flow, slot):
    """(node, port, cycle mod period) of every router output a flit of the flow sent in slot holds"""
    mesh = schedule.mesh
    src, dst, _ = mesh.flow_ends(flow)
    return [(node, port, (slot + k + ROUTE_LEAD) % schedule.period)
            for k, (node, port) in enumerate(mesh.path(src, dst))]


def check(schedule):
    """Walk slot-major, node-minor, marking router outputs; then every connection's slots"""
    mesh = schedule.mesh
    marked = set()
    for slot in range(schedule.period):
        for node in range(mesh.num_node):
            flow = schedule.flow_at(node, slot)
            if flow is None:
                continue
            for out_node, port, cycle in occupancy(schedule, flow, slot):
                if (out_node, port, cycle) in marked:
                    return CheckResult(CHECK_COLLISION, slot, out_node, port)
                marked.add((out_node, port, cycle))

    for conn in range(mesh.num_conn):
        if not schedule.slots_of(mesh.flow(conn, False)):
            return CheckResult(CHECK_NO_REQUEST, conn=conn)
        if not schedule.slots_of(mesh.flow(conn, True)):
            return CheckResult(CHECK_NO_RESPONSE, conn=conn)
    return CheckResult()


def link_loads(schedule):
    """Slots per period in which each router output holds a flit"""
    loads = {}
    for flow in range(schedule.mesh.num_flow):
        for slot in schedule.slots_of(flow):
            for node, port, _ in occupancy(schedule, flow, slot):
                loads[(node, port)] = loads.get((node, port), 0) + 1
    return loads


def sub_queues(schedule, flow):
    return RSP_SUBS if flow >= schedule.mesh.num_conn else REQ_SUBS


def worst_wait(schedule, flow, subs=None):
    """Largest distance from an eligible cycle e to the subs-th slot of the flow at or after e + 1, and the e giving it"""
    slots = schedule.slots_of(flow)
    if not slots:
        return None, None
    subs = subs or sub_queues(schedule, flow)
    period = schedule.period
    worst, worst_e = -1, None
    for eligible in range(period):
        count = 0
        cycle = eligible
        while count < subs:
            cycle += 1
            if cycle % period in slots:
                count += 1
        if cycle - eligible > worst:
            worst, worst_e = cycle - eligible, eligible
    return worst, worst_e


def flow_bound(schedule, flow):
    """Eligible cycle to destination buffer, worst over the period; None without a slot"""
    wait, _ = worst_wait(schedule, flow)
    if wait is None:
        return None
    return wait + schedule.mesh.flow_delay(flow)


def bounds(schedule):
    return [flow_bound(schedule, flow) for flow in range(schedule.mesh.num_flow)]


def worst_eligible(schedule, flow):
    """Slot counter value at which an eligible head of the flow waits longest"""
    return worst_wait(schedule, flow)[1]


def slot_gap(schedule, flow):
    """Largest distance between consecutive slots of the flow, around the period"""
    slots = schedule.slots_of(flow)
    if not slots:
        return None
    period = schedule.period
    return max((slots[(index + 1) % len(slots)] - slot - 1) % period + 1 for index, slot in enumerate(slots))


class Composed:
    """End-to-end bound of one connection under a schedule"""

    def __init__(self, schedule, conn):
        mesh = schedule.mesh
        self.conn = conn
        self.delay = mesh.flow_delay(mesh.flow(conn, False))
        self.b_req = flow_bound(schedule, mesh.flow(conn, False))
        self.b_rsp = flow_bound(schedule, mesh.flow(conn, True))
        self.gap = slot_gap(schedule, mesh.flow(conn, False))
        self.channels = mesh.num_ch
        self.hold = max(self.b_rsp - self.delay, 4 * self.channels,
                        -(-(2 * self.delay + 4 * self.channels + self.gap) // 4))

    def read(self, lines_bound, ahead=0, flits_ahead=0, line_beats=4, flit_beats=4):
        """Last R beat at most this many cycles after the AR handshake; lines_bound is the sum of K(l)"""
        return (self.b_req + ahead * (self.b_req - self.delay) + 3 + lines_bound + 4 + line_beats + self.b_rsp
                + flits_ahead * self.hold + 4 * (self.channels - 1) + flit_beats)

    def write(self, lines_bound, ahead=0, flits_ahead=0, flit_beats=4):
        """B at most this many cycles after the later of the AW and the WLAST handshake"""
        return (self.b_req + ahead * (self.b_req - self.delay) + flit_beats + 3 + lines_bound + 2 + self.b_rsp
                + flits_ahead * self.hold + (self.channels - 1))


def report(schedule, out=sys.stdout):
    mesh = schedule.mesh
    result = check(schedule)
    print(f"{schedule.name}: period {schedule.period}, check {result}", file=out)
    for flow, bound in enumerate(bounds(schedule)):
        print(f"  flow {flow:2d} {mesh.flow_name(flow):12s} slots {schedule.slots_of(flow)} bound {bound}", file=out)
    loads = link_loads(schedule)
    busiest = max(loads.values()) if loads else 0
    print(f"  busiest router output {busiest} of {schedule.period} slots", file=out)


__all__ = ["CheckResult", "check", "bounds", "flow_bound", "worst_wait", "link_loads", "decode_check_info",
           "CHECK_NONE", "CHECK_COLLISION", "CHECK_NO_REQUEST", "CHECK_NO_RESPONSE", "LOCAL", "NUM_PORT", "LAT_MAX"]
