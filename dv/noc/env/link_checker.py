"""Router output checker of the Butterfly NoC"""

from noc.model.flit import VALID_BIT, decode
from noc.model.mesh import LOCAL, NUM_PORT, PORT_NAMES, ROUTE_LEAD

OPPOSITE = {1: 2, 2: 1, 3: 4, 4: 3}


class LinkChecker:
    """Follows every flit from router to router, one hop per cycle.

    feed(cycle, outputs, local_in, slots): outputs[n][p] and local_in[n] are
    flit values (0 when empty) held in this cycle, slots[n] the slot
    counters. Reports collisions (two flits for one output in one cycle),
    flits off their XY path, flits lost or held, arrivals that differ from
    the path delay, sends in a slot that the table does not give to the
    flow, and slot counters that differ or skip. The other bits of a
    register whose valid bit is clear carry no meaning, so such a register
    is judged as empty and only noted in idle_bits (first cycle per
    register).
    """

    def __init__(self, mesh, schedule, max_errors=400):
        self.mesh = mesh
        self.schedule = schedule
        self.max_errors = max_errors
        self.idle_bits = {}
        self.errors = []
        self.collisions = []
        self.counts = {"hops": 0, "sends": 0, "arrivals": 0}
        self.restart_allowed = True
        self.reset()

    def reset(self):
        self.previous = None
        self.previous_local = None
        self.previous_slots = None
        self.first_seen = {}
        self.restart_allowed = True

    def allow_restart(self, schedule=None):
        """The next slot counter jump to 0 is a start, possibly with a new schedule"""
        if schedule is not None:
            self.pending_schedule = schedule
        self.restart_allowed = True

    def expect_period(self, schedule):
        """A PERIOD write is under way; the counters may go on to the new period from any cycle"""
        self.period_schedule = schedule

    def error(self, cycle, text):
        if len(self.errors) < self.max_errors:
            self.errors.append(f"cycle {cycle}: {text}")

    def feed(self, cycle, outputs, local_in, slots):
        mesh = self.mesh
        self.check_slots(cycle, slots)

        # Flits that must hold each output in this cycle, with their input port
        claims = {}
        if self.previous is not None:
            for node in range(mesh.num_node):
                for port in range(1, NUM_PORT):
                    value = self.previous[node][port]
                    if not value:
                        continue
                    flit = decode(value)
                    if flit is None:
                        continue
                    nxt = mesh.neighbour(node, port)
                    if nxt is None:
                        self.error(cycle - 1, f"router {node} {PORT_NAMES[port]} output drives off the mesh")
                        continue
                    dst = mesh.node(flit.dst_x, flit.dst_y)
                    out = mesh.route_port(nxt, dst)
                    claims.setdefault((nxt, out), []).append((OPPOSITE[port], value))
                value = self.previous_local[node] if self.previous_local else 0
                if value:
                    flit = decode(value)
                    if flit is None:
                        continue
                    dst = mesh.node(flit.dst_x, flit.dst_y)
                    if flit.src != node:
                        self.error(cycle - 1, f"router {node} local input carries source node {flit.src}")
                    if dst == node:
                        self.error(cycle - 1, f"router {node} local input addressed to its own node")
                        continue
                    claims.setdefault((node, mesh.route_port(node, dst)), []).append((LOCAL, value))
                    self.check_slot(cycle - 1, node, flit, dst)

        # Compare every output with its claims
        for node in range(mesh.num_node):
            for port in range(NUM_PORT):
                value = outputs[node][port]
                wanted = claims.pop((node, port), [])
                if len(wanted) > 1:
                    self.collisions.append((cycle, node, port))
                    self.error(cycle, f"collision at router {node} {PORT_NAMES[port]} output: "
                                      f"{len(wanted)} flits from inputs {[PORT_NAMES[p] for p, _ in wanted]}")
                    wanted.sort()
                winner = wanted[0][1] if wanted else 0
                if value and not (value >> VALID_BIT) & 1:
                    # Note the register once and judge the flow as if it were empty
                    self.idle_bits.setdefault((node, port), cycle)
                    value = 0
                if value != winner:
                    self.report_mismatch(cycle, node, port, value, winner)
                    continue
                if not value:
                    continue
                self.counts["hops"] += 1
                flit = decode(value)
                if wanted[0][0] == LOCAL:
                    self.first_seen[(node, port, cycle)] = cycle
                    self.counts["sends"] += 1
                if port == LOCAL:
                    self.check_arrival(cycle, node, flit)

        self.previous = [list(ports) for ports in outputs]
        self.previous_local = list(local_in)
        self.previous_slots = list(slots)

    def report_mismatch(self, cycle, node, port, value, winner):
        where = f"router {node} {PORT_NAMES[port]} output"
        if not winner:
            flit = decode(value)
            dst = self.mesh.node(flit.dst_x, flit.dst_y)
            self.error(cycle, f"{where} holds a flit from node {flit.src} to node {dst} that no input brought "
                              f"there (off its XY path or held)")
        elif not value:
            flit = decode(winner)
            self.error(cycle, f"{where} is empty, a flit from node {flit.src} was due there (lost)")
        else:
            self.error(cycle, f"{where} holds another flit than the one its input brought (changed in flight)")

    def check_slot(self, cycle, node, flit, dst):
        """A flit at the local input in cycle s must be sent in a slot of its flow"""
        if self.previous_slots is None:
            return
        slot = self.previous_slots[node]
        peer = self.schedule.entry(node, slot)
        if peer is None or self.mesh.unit(dst) != peer:
            self.error(cycle, f"node {node} sends to node {dst} in slot {slot}, whose table entry is "
                              f"{'empty' if peer is None else f'peer {peer}'}")

    def check_arrival(self, cycle, node, flit):
        src = flit.src
        if self.mesh.node(flit.dst_x, flit.dst_y) != node:
            self.error(cycle, f"router {node} local output holds a flit for ({flit.dst_x},{flit.dst_y})")
            return
        hops = self.mesh.hops(src, node)
        first = self.find_first(cycle, src, node, hops)
        if first is None:
            self.error(cycle, f"arrival at node {node} from node {src} does not match a send {hops} cycles earlier "
                              f"(path delay {hops + 2})")
            return
        self.counts["arrivals"] += 1

    def find_first(self, cycle, src, dst, hops):
        port = self.mesh.route_port(src, dst)
        key = (src, port, cycle - hops)
        if key in self.first_seen:
            del self.first_seen[key]
            return cycle - hops - ROUTE_LEAD
        return None

    def check_slots(self, cycle, slots):
        first = slots[0]
        if any(slot != first for slot in slots):
            self.error(cycle, f"slot counters differ: {list(slots)}")
        period = self.schedule.period
        if self.previous_slots is None:
            return
        expected = 0 if self.previous_slots[0] >= period - 1 else self.previous_slots[0] + 1
        pending = getattr(self, "period_schedule", None)
        if first != expected and pending is not None:
            if first == (0 if self.previous_slots[0] >= pending.period - 1 else self.previous_slots[0] + 1):
                self.schedule = pending
                self.period_schedule = None
                return
        if first != expected:
            if first == 0 and self.restart_allowed:
                self.restart_allowed = False
                if getattr(self, "pending_schedule", None) is not None:
                    self.schedule = self.pending_schedule
                    self.pending_schedule = None
            else:
                self.error(cycle, f"slot counter reads {first} after {self.previous_slots[0]} (period {period})")

    def summary(self):
        return (f"link checker: {self.counts['sends']} sends, {self.counts['hops']} router outputs, "
                f"{self.counts['arrivals']} arrivals, {len(self.collisions)} collisions, {len(self.errors)} errors")
