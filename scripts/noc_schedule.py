#!/usr/bin/env python3
"""Reset schedule of the Butterfly NoC"""

import argparse
import random
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PACKAGE = ROOT / "rtl" / "noc" / "bfy_noc_pkg.sv"
BEGIN = "// BEGIN GENERATED"
END = "// END GENERATED"

SEED = 20263
STEP_BUDGET = 20_000
TIME_BUDGET = 30.0

# router ports, the lowest input wins a collision
LOCAL, EAST, WEST, SOUTH, NORTH = range(5)
NUM_PORT = 5
PORT_NAMES = ("local", "east", "west", "south", "north")

# checker result kinds
CHECK_NONE, CHECK_COLLISION, CHECK_NO_REQUEST, CHECK_NO_RESPONSE = range(4)
KIND_NAMES = ("none", "collision", "no request slot", "no response slot")

# fixed delays of the NoC
ROUTE_LEAD = 1
EJECT_DELAY = 1
ENTRY_W = 4
PEER_W = 3
LAT_W = 12
TABLE_SLOTS = 32

# sub-channels and consumer cycles per flit with an always ready consumer
REQ_SUBS = (("AR", 1), ("AW", 1), ("W", 4))
RSP_SUBS = (("R", 4), ("B", 1))
DST_DEPTH = 4


class Mesh:
    """Node map, connections and XY paths of an NX x NY mesh."""

    def __init__(self, nx, ny):
        self.nx = nx
        self.ny = ny
        self.num_node = nx * ny
        self.mem_row = ny // 2
        self.num_req = nx * (ny - 1)
        self.num_ch = nx
        self.num_conn = self.num_req * self.num_ch
        self.num_flow = 2 * self.num_conn

    def req_node(self, req):
        row = req // self.nx
        return (row if row < self.mem_row else row + 1) * self.nx + req % self.nx

    def mem_node(self, ch):
        return self.mem_row * self.nx + ch

    def is_mem(self, node):
        return node // self.nx == self.mem_row

    def unit(self, node):
        row = node // self.nx
        if row == self.mem_row:
            return node % self.nx
        return (row if row < self.mem_row else row - 1) * self.nx + node % self.nx

    def peer_count(self, node):
        return self.num_req if self.is_mem(node) else self.num_ch

    def conn(self, node, peer):
        """Connection and response flag of a table entry of a node."""
        if self.is_mem(node):
            return peer * self.num_ch + self.unit(node), True
        return self.unit(node) * self.num_ch + peer, False

    def flow_ends(self, flow):
        """Source node, destination node and table peer of a flow."""
        conn = flow % self.num_conn
        req, ch = divmod(conn, self.num_ch)
        if flow < self.num_conn:
            return self.req_node(req), self.mem_node(ch), ch
        return self.mem_node(ch), self.req_node(req), req

    def dest(self, node, peer):
        return self.req_node(peer) if self.is_mem(node) else self.mem_node(peer)

    def path(self, src, dst):
        """Router and output port of every step k of the XY path."""
        x, y = src % self.nx, src // self.nx
        dst_x, dst_y = dst % self.nx, dst // self.nx
        steps = []
        while True:
            if dst_x > x:
                port = EAST
            elif dst_x < x:
                port = WEST
            elif dst_y > y:
                port = SOUTH
            elif dst_y < y:
                port = NORTH
            else:
                port = LOCAL
            steps.append((y * self.nx + x, port))
            if port == LOCAL:
                return steps
            x += {EAST: 1, WEST: -1}.get(port, 0)
            y += {SOUTH: 1, NORTH: -1}.get(port, 0)

    def path_delay(self, src, dst):
        return len(self.path(src, dst)) - 1 + ROUTE_LEAD + EJECT_DELAY


# spread patterns

def slot_sets(period, slots, max_gap):
    """Every set of slots whose cyclic gaps are at most max_gap, most even first."""
    found = {}
    for first in range(period):
        for combo in _gap_tuples(period, slots, max_gap):
            chosen = []
            slot = first
            for gap in combo:
                chosen.append(slot % period)
                slot += gap
            key = tuple(sorted(chosen))
            spread = max(combo) - min(combo)
            if key not in found or spread < found[key]:
                found[key] = spread
    return sorted(found, key=lambda key: (found[key], key))


def _gap_tuples(period, slots, max_gap):
    if slots == 1:
        if period <= max_gap:
            yield (period,)
        return
    for gap in range(1, max_gap + 1):
        for rest in _gap_tuples(period - gap, slots - 1, max_gap):
            yield (gap,) + rest


# search

class Search:
    """Depth-first search over the slot sets of every flow, fewest options first."""

    def __init__(self, mesh, period, slots, max_gap, rng):
        self.mesh = mesh
        self.period = period
        self.flows = list(range(mesh.num_flow))
        self.options = {}
        sets = slot_sets(period, slots, max_gap)
        for flow in self.flows:
            src, dst, _ = mesh.flow_ends(flow)
            steps = mesh.path(src, dst)
            order = list(sets)
            rng.shuffle(order)
            masks = []
            for chosen in order:
                mask = 0
                for slot in chosen:
                    mask |= 1 << self.inject_bit(src, slot)
                    for k, (router, port) in enumerate(steps):
                        mask |= 1 << self.output_bit(router, port, (slot + k + ROUTE_LEAD) % period)
                masks.append((mask, chosen))
            self.options[flow] = masks
        self.visited = 0

    def inject_bit(self, node, slot):
        return node * self.period + slot

    def output_bit(self, router, port, cycle):
        base = self.mesh.num_node * self.period
        return base + (router * NUM_PORT + port) * self.period + cycle

    def run(self, budget, deadline):
        assignment = {}
        self.deadline = deadline
        outcome = self._descend(0, assignment, budget)
        return outcome, assignment

    def _descend(self, used, assignment, budget):
        if len(assignment) == len(self.flows):
            return "found"
        self.visited += 1
        if self.visited > budget or time.monotonic() > self.deadline:
            return "budget"
        best = None
        for flow in self.flows:
            if flow in assignment:
                continue
            fits = [option for option in self.options[flow] if not option[0] & used]
            if best is None or len(fits) < len(best[1]):
                best = (flow, fits)
                if not fits:
                    return "dead"
        flow, fits = best
        for mask, chosen in fits:
            assignment[flow] = chosen
            outcome = self._descend(used | mask, assignment, budget)
            if outcome != "dead":
                return outcome
            del assignment[flow]
        return "dead"


def load_limit(mesh, period, slots):
    """Busiest inject register or router output in slots per period, a bound no schedule beats."""
    load = {}
    for flow in range(mesh.num_flow):
        src, dst, _ = mesh.flow_ends(flow)
        for key in [("inject", src)] + mesh.path(src, dst):
            load[key] = load.get(key, 0) + slots
    return max(load.values())


def find_schedule(mesh, period, slots, rng, deadline):
    """Slot sets by flow with the most even spread that works, or None and whether none exists."""
    if load_limit(mesh, period, slots) > period:
        print(f"noc_schedule: {slots} slots load one output {load_limit(mesh, period, slots)} "
              f"times per period of {period}", flush=True)
        return None, True
    even_gap = -(-period // slots)
    widest = period - slots + 1
    for max_gap in range(even_gap, widest + 1):
        search = Search(mesh, period, slots, max_gap, rng)
        started = time.monotonic()
        outcome, assignment = search.run(STEP_BUDGET, deadline)
        print(f"noc_schedule: {slots} slots, largest gap {max_gap}: {outcome} after "
              f"{search.visited} steps, {time.monotonic() - started:.1f} s", flush=True)
        if outcome == "found":
            return assignment, False
        if outcome == "dead" and max_gap == widest:
            return None, True
        if time.monotonic() > deadline:
            break
    return None, False


def tables_of(mesh, period, assignment):
    tables = [[None] * period for _ in range(mesh.num_node)]
    for flow, chosen in assignment.items():
        src, _, peer = mesh.flow_ends(flow)
        for slot in chosen:
            if tables[src][slot] is not None:
                raise RuntimeError(f"node {src} slot {slot} taken twice")
            tables[src][slot] = peer
    return tables


# independent checks

def check_tables(mesh, period, tables):
    """Walk slot-major as the hardware checker does; return (kind, slot, node, port, conn), cycles."""
    marks = set()
    result = None
    has_request = [False] * mesh.num_conn
    has_response = [False] * mesh.num_conn
    for slot in range(period):
        for node in range(mesh.num_node):
            peer = tables[node][slot]
            if peer is None or peer >= mesh.peer_count(node):
                continue
            conn, response = mesh.conn(node, peer)
            if response:
                has_response[conn] = True
            else:
                has_request[conn] = True
            for k, (router, port) in enumerate(mesh.path(node, mesh.dest(node, peer))):
                key = (router, port, (slot + k + ROUTE_LEAD) % period)
                if key in marks and result is None:
                    result = (CHECK_COLLISION, slot, router, port, conn)
                marks.add(key)
    if result is None:
        for conn in range(mesh.num_conn):
            if not has_request[conn]:
                result = (CHECK_NO_REQUEST, 0, 0, 0, conn)
                break
            if not has_response[conn]:
                result = (CHECK_NO_RESPONSE, 0, 0, 0, conn)
                break
    if result is None:
        result = (CHECK_NONE, 0, 0, 0, 0)
    return result, period * mesh.num_node + 2


def flow_slots(mesh, tables, flow):
    src, _, peer = mesh.flow_ends(flow)
    return [slot for slot, entry in enumerate(tables[src]) if entry == peer]


def flow_bound(mesh, period, tables, flow):
    """Largest wait from eligibility to the m-th slot of the flow, plus the path delay."""
    src, dst, _ = mesh.flow_ends(flow)
    slots = flow_slots(mesh, tables, flow)
    if not slots:
        return None
    needed = len(REQ_SUBS) if flow < mesh.num_conn else len(RSP_SUBS)
    worst = 0
    for eligible in range(period):
        seen = 0
        cycle = eligible + 1
        while True:
            if cycle % period in slots:
                seen += 1
                if seen == needed:
                    break
            cycle += 1
        worst = max(worst, cycle - eligible)
    return worst + mesh.path_delay(src, dst)


def credit_wait(mesh, period, tables, flow, consumer_cycles, depth, periods=40):
    """First slot at which a saturated sub-channel finds no credit, or None.

    A flit sent in slot s is in the destination buffer from s + D, its consumer
    frees it consumer_cycles later, the credit rides the first slot of the
    other flow decided after the free, and counts at the sender from that
    flit's own s' + D'.
    """
    conn = flow % mesh.num_conn
    other = conn if flow >= mesh.num_conn else conn + mesh.num_conn
    src, dst, _ = mesh.flow_ends(flow)
    forward = set(flow_slots(mesh, tables, flow))
    backward = set(flow_slots(mesh, tables, other))
    delay_forward = mesh.path_delay(src, dst)
    delay_backward = mesh.path_delay(dst, src)
    if not forward or not backward:
        return 0
    credits = depth
    returns = {}
    consumer_free = -1
    for cycle in range(periods * period):
        credits += returns.pop(cycle, 0)
        if (cycle + 1) % period not in forward:
            continue
        if credits == 0:
            return cycle + 1
        credits -= 1
        arrival = cycle + 1 + delay_forward
        start = max(arrival, consumer_free + 1)
        freed = start + consumer_cycles - 1
        consumer_free = freed
        carrier = freed + 2
        while carrier % period not in backward:
            carrier += 1
        counted = carrier + delay_backward
        returns[counted] = returns.get(counted, 0) + 1
    return None


def credit_rule(mesh, period, tables):
    """Smallest depth without a credit wait, by flow and sub-channel."""
    needed = {}
    for flow in range(mesh.num_flow):
        subs = REQ_SUBS if flow < mesh.num_conn else RSP_SUBS
        for name, cycles in subs:
            depth = 1
            while depth <= 16 and credit_wait(mesh, period, tables, flow, cycles, depth) is not None:
                depth += 1
            needed[(flow, name)] = depth
    return needed


# package text

def render(mesh, period, tables, bounds):
    lines = [
        f"  localparam logic [NOC_PERIOD_W-1:0] NOC_PERIOD_RESET = {NOC_PERIOD_W_TEXT}'d{period};",
        "",
        "  // slot j of node n in bits [4j+3:4j] of entry n, valid and peer",
        "  localparam bfy_noc_table_t [NOC_NUM_NODE-1:0] NOC_TABLE_RESET = '{",
    ]
    for node in reversed(range(mesh.num_node)):
        digits = ""
        for slot in reversed(range(TABLE_SLOTS)):
            entry = tables[node][slot] if slot < period else None
            digits += "0" if entry is None else f"{(1 << PEER_W) | entry:x}"
        text = "_".join(digits[index:index + 8] for index in range(0, len(digits), 8))
        comma = "," if node else ""
        lines.append(f"      {node}: bfy_noc_table_t'({ENTRY_W * TABLE_SLOTS}'h{text}){comma}")
    lines.append("  };")
    lines.append("")
    lines.append("  // bound of every flow in cycles, request flows first")
    lines.append("  localparam logic [NOC_NUM_FLOW-1:0][NOC_LAT_W-1:0] NOC_BOUND_RESET = '{")
    for flow in reversed(range(mesh.num_flow)):
        comma = "," if flow else ""
        lines.append(f"      {flow}: {LAT_W}'d{bounds[flow]}{comma}")
    lines.append("  };")
    return lines


NOC_PERIOD_W_TEXT = "6"


def split_package(text):
    lines = text.splitlines()
    begin = [index for index, line in enumerate(lines) if line.strip().startswith(BEGIN)]
    end = [index for index, line in enumerate(lines) if line.strip().startswith(END)]
    if len(begin) != 1 or len(end) != 1 or end[0] < begin[0]:
        raise ValueError("package must hold exactly one pair of generated markers")
    return lines[:begin[0] + 1], lines[begin[0] + 1:end[0]], lines[end[0]:]


def parse_region(mesh, region):
    """Period, tables and bounds from the generated lines of the package."""
    text = "\n".join(region)
    period_match = re.search(r"NOC_PERIOD_RESET\s*=\s*\d+'d(\d+);", text)
    table_match = re.search(r"NOC_TABLE_RESET\s*=\s*'\{(.*?)\};", text, re.S)
    bound_match = re.search(r"NOC_BOUND_RESET\s*=\s*'\{(.*?)\};", text, re.S)
    if not (period_match and table_match and bound_match):
        raise ValueError("generated region lacks NOC_PERIOD_RESET, NOC_TABLE_RESET or NOC_BOUND_RESET")
    period = int(period_match.group(1))
    tables = [None] * mesh.num_node
    for node, value in re.findall(r"(\d+):\s*bfy_noc_table_t'\(\d+'h([0-9a-fA-F_]+)\)", table_match.group(1)):
        word = int(value.replace("_", ""), 16)
        table = []
        for slot in range(period):
            entry = (word >> (ENTRY_W * slot)) & ((1 << ENTRY_W) - 1)
            table.append(entry & ((1 << PEER_W) - 1) if entry >> PEER_W else None)
        if word >> (ENTRY_W * period):
            raise ValueError(f"node {node} holds entries past the period")
        tables[int(node)] = table
    bounds = [None] * mesh.num_flow
    for flow, value in re.findall(r"(\d+):\s*\d+'d(\d+)", bound_match.group(1)):
        bounds[int(flow)] = int(value)
    if None in tables or None in bounds:
        raise ValueError("generated region lacks a node table or a flow bound")
    return period, tables, bounds


# report

def report(mesh, period, tables, bounds, needed, depth):
    failures = []
    result, cycles = check_tables(mesh, period, tables)
    kind, slot, node, port, conn = result
    if kind != CHECK_NONE:
        failures.append(f"checker refuses the schedule: {KIND_NAMES[kind]} at slot {slot}, "
                        f"node {node}, {PORT_NAMES[port]} output, connection {conn}")
    print(f"noc_schedule: checker walk {'passes' if kind == CHECK_NONE else 'fails'}, "
          f"busy {cycles} cycles", flush=True)

    for name, flows in (("request", range(mesh.num_conn)),
                        ("response", range(mesh.num_conn, mesh.num_flow))):
        values = [bounds[flow] for flow in flows]
        print(f"noc_schedule: {name} bounds {min(values)} to {max(values)} cycles", flush=True)

    for flow in range(mesh.num_flow):
        expected = flow_bound(mesh, period, tables, flow)
        if bounds[flow] != expected:
            failures.append(f"flow {flow} bound {bounds[flow]}, schedule gives {expected}")
        if bounds[flow] is not None and bounds[flow] >= 1 << LAT_W:
            failures.append(f"flow {flow} bound {bounds[flow]} does not fit {LAT_W} bits")

    worst = max(needed.values())
    short = sorted(key for key, value in needed.items() if value > depth)
    print(f"noc_schedule: credit rule needs at most {worst} credits per sub-channel, "
          f"{depth} provided", flush=True)
    for flow, name in short:
        failures.append(f"flow {flow} {name} waits for a credit with {depth} credits "
                        f"(needs {needed[(flow, name)]})")

    for failure in failures:
        print(f"noc_schedule: FAIL {failure}", flush=True)
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="re-derive the reset schedule from the package and compare")
    parser.add_argument("--nx", type=int, default=4)
    parser.add_argument("--ny", type=int, default=3)
    parser.add_argument("--period", type=int, default=32)
    parser.add_argument("--slots", type=int, default=3, help="slots per connection and direction")
    parser.add_argument("--package", type=Path, default=PACKAGE, help="package that holds the reset schedule")
    parser.add_argument("--print", dest="show", action="store_true",
                        help="print the tables instead of writing the package")
    args = parser.parse_args()

    mesh = Mesh(args.nx, args.ny)
    reset_map = (args.nx, args.ny, args.period, args.slots) == (4, 3, 32, 3)
    if not 1 <= args.period <= TABLE_SLOTS:
        print(f"noc_schedule: period {args.period} outside 1..{TABLE_SLOTS}")
        return 1
    if args.check and not reset_map:
        print("noc_schedule: --check applies to the reset map only")
        return 1

    print(f"noc_schedule: {args.nx} x {args.ny} mesh, {mesh.num_conn} connections, "
          f"{mesh.num_flow} flows, period {args.period}, {args.slots} slots per flow", flush=True)
    rng = random.Random(SEED)
    slots = args.slots
    while slots > 0:
        deadline = time.monotonic() + TIME_BUDGET
        assignment, proven = find_schedule(mesh, args.period, slots, rng, deadline)
        if assignment is not None:
            break
        why = "none exists" if proven else "none found within the search budget, which does not prove that none exists"
        print(f"noc_schedule: no schedule with {slots} slots per flow, {why}", flush=True)
        slots -= 1
    if assignment is None:
        print("noc_schedule: no schedule found with even one slot per flow")
        return 1
    if slots != args.slots:
        print(f"noc_schedule: largest slot count that works is {slots}, {args.slots} asked")
        return 1

    tables = tables_of(mesh, args.period, assignment)
    bounds = [flow_bound(mesh, args.period, tables, flow) for flow in range(mesh.num_flow)]
    needed = credit_rule(mesh, args.period, tables)
    passed = report(mesh, args.period, tables, bounds, needed, DST_DEPTH)

    if args.show or not reset_map:
        for node in range(mesh.num_node):
            row = " ".join("." if entry is None else str(entry) for entry in tables[node])
            print(f"node {node:2d}: {row}")
        return 0 if passed else 1

    package = args.package.resolve()
    text = package.read_text(encoding="utf-8")
    try:
        head, region, tail = split_package(text)
    except ValueError as error:
        print(f"noc_schedule: FAIL {error}")
        return 1
    generated = render(mesh, args.period, tables, bounds)

    if args.check:
        try:
            period, stored_tables, stored_bounds = parse_region(mesh, region)
        except ValueError as error:
            print(f"noc_schedule: FAIL {error}")
            return 1
        print("noc_schedule: checking the schedule held in the package", flush=True)
        stored_needed = credit_rule(mesh, period, stored_tables)
        stored_passed = report(mesh, period, stored_tables, stored_bounds, stored_needed, DST_DEPTH)
        same = region == generated
        if not same:
            print("noc_schedule: FAIL the package differs from the generated schedule")
        print(f"noc_schedule: {'PASS' if same and stored_passed and passed else 'FAIL'}")
        return 0 if same and stored_passed and passed else 1

    if not passed:
        print("noc_schedule: FAIL, package left unchanged")
        return 1
    package.write_text("\n".join(head + generated + tail) + "\n", encoding="utf-8")
    print(f"noc_schedule: wrote {package.name}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
