"""Cycle model of one inject unit, written from the Butterfly NoC interface specification.

The model follows the sections Slot tables and slot counters, Sending a
flit, Credits and buffers, and Flow bound and monitor. It sees the unit's
inputs of one cycle and gives what the unit shows in that cycle: the slot
counter, the flit at the router's local input, the head pops, the monitor
outputs (one cycle after their event) and the idle flag.
"""

NX = 4
NY = 3
SLOTS = 32
DEPTH = 4
LAT_MAX = 4095
MAX_SUBS = 3

KIND_CREDIT, KIND_AR, KIND_AW, KIND_W, KIND_R, KIND_B = range(6)
KIND_NAMES = {KIND_CREDIT: "credit", KIND_AR: "AR", KIND_AW: "AW", KIND_W: "W", KIND_R: "R", KIND_B: "B"}

# flit fields, least significant first
PAYLOAD_W = 579
CREDIT_W = 3
NODE_W = 4
XY_W = 2
KIND_W_BITS = 3
CREDITS_LSB = PAYLOAD_W
SRC_LSB = CREDITS_LSB + MAX_SUBS * CREDIT_W
DST_Y_LSB = SRC_LSB + NODE_W
DST_X_LSB = DST_Y_LSB + XY_W
KIND_LSB = DST_X_LSB + XY_W
VALID_LSB = KIND_LSB + KIND_W_BITS
FLIT_W = VALID_LSB + 1


def mem_row(ny=NY):
    return ny // 2


def node_is_mem(node, nx=NX, ny=NY):
    return node // nx == mem_row(ny)


def req_node(req, nx=NX, ny=NY):
    row = req // nx
    return (row if row < mem_row(ny) else row + 1) * nx + req % nx


def mem_node(ch, nx=NX, ny=NY):
    return mem_row(ny) * nx + ch


def path_delay(src, dst, nx=NX):
    hops = abs(src % nx - dst % nx) + abs(src // nx - dst // nx)
    return hops + 2


def pack_flit(kind, dst, src, credits, payload, nx=NX):
    value = 1 << VALID_LSB
    value |= kind << KIND_LSB
    value |= (dst % nx) << DST_X_LSB
    value |= (dst // nx) << DST_Y_LSB
    value |= src << SRC_LSB
    for sub, count in enumerate(credits):
        value |= count << (CREDITS_LSB + CREDIT_W * sub)
    return value | payload


def unpack_flit(value, nx=NX):
    if not (value >> VALID_LSB) & 1:
        return {"valid": 0, "rest": value}
    return {
        "valid": 1,
        "kind": KIND_NAMES.get((value >> KIND_LSB) & 7, "bad"),
        "dst": ((value >> DST_Y_LSB) & 3) * nx + ((value >> DST_X_LSB) & 3),
        "src": (value >> SRC_LSB) & 0xF,
        "credits": [(value >> (CREDITS_LSB + CREDIT_W * sub)) & 7 for sub in range(MAX_SUBS)],
        "payload": hex(value & ((1 << PAYLOAD_W) - 1)),
    }


class Inputs:
    """Inputs of one cycle, per connection c, sub-queue s and received sub-channel r."""

    def __init__(self, conns, subs, rsubs):
        self.table = [None] * SLOTS      # peer or None per entry
        self.period = SLOTS
        self.start = False
        self.head_valid = [[False] * subs for _ in range(conns)]
        self.head_payload = [[0] * subs for _ in range(conns)]
        self.free = [[False] * rsubs for _ in range(conns)]
        self.credit_valid = False
        self.credit_peer = 0
        self.credits = [0] * MAX_SUBS
        self.mon_en = True
        self.bound = [LAT_MAX] * conns


class InjectModel:
    def __init__(self, node, nx=NX, ny=NY):
        self.node = node
        self.nx = nx
        self.is_mem = node_is_mem(node, nx, ny)
        self.conns = nx * (ny - 1) if self.is_mem else nx
        self.subs = 2 if self.is_mem else 3
        self.rsubs = 3 if self.is_mem else 2
        self.kinds = [KIND_R, KIND_B] if self.is_mem else [KIND_AR, KIND_AW, KIND_W]
        self.dest = [req_node(c, nx, ny) if self.is_mem else mem_node(c, nx, ny) for c in range(self.conns)]
        self.delay = [path_delay(node, dst, nx) for dst in self.dest]
        self.reset()

    def reset(self):
        self.slot = 0
        self.credit = [[DEPTH] * self.subs for _ in range(self.conns)]
        self.owed = [[0] * self.rsubs for _ in range(self.conns)]
        self.pointer = [0] * self.conns
        # age in the next cycle of a head that was eligible and unsent, else None
        self.carry_age = [[None] * self.subs for _ in range(self.conns)]
        self.flit = 0
        self.lat = None
        self.viol = [0] * self.conns

    def idle(self):
        full = all(count == DEPTH for row in self.credit for count in row)
        return full and all(count == 0 for row in self.owed for count in row)

    def threshold(self, conn, bound):
        """Violation age T: the bound less the path delay, or 0 when the bound does not exceed it."""
        return max(bound - self.delay[conn], 0)

    def step(self, inp):
        """Advance one cycle. Returns what the unit shows in this cycle."""
        shown = {
            "slot": self.slot,
            "flit": self.flit,
            "lat": self.lat,
            "viol": list(self.viol),
            "idle": self.idle(),
        }

        eligible = [[inp.head_valid[c][s] and self.credit[c][s] > 0 for s in range(self.subs)]
                    for c in range(self.conns)]
        age = [[None] * self.subs for _ in range(self.conns)]
        for c in range(self.conns):
            for s in range(self.subs):
                if eligible[c][s]:
                    carried = self.carry_age[c][s]
                    age[c][s] = 0 if carried is None else carried

        # read the entry of the next slot
        decided = self.slot + 1 if self.slot + 1 < inp.period else 0
        peer = inp.table[decided]
        conn = peer if peer is not None and peer < self.conns else None

        pops = [[False] * self.subs for _ in range(self.conns)]
        flit = 0
        lat = None
        carried_conn = None
        if conn is not None:
            choices = [s for s in range(self.subs) if eligible[conn][s]]
            owed = self.owed[conn]
            credits = owed + [0] * (MAX_SUBS - self.rsubs)
            if choices:
                order = [(self.pointer[conn] + k) % self.subs for k in range(self.subs)]
                winner = next(s for s in order if eligible[conn][s])
                pops[conn][winner] = True
                flit = pack_flit(self.kinds[winner], self.dest[conn], self.node, credits,
                                 inp.head_payload[conn][winner], self.nx)
                self.pointer[conn] = (winner + 1) % self.subs
                if inp.mon_en:
                    lat = (conn, min(age[conn][winner] + 1 + self.delay[conn], LAT_MAX))
                carried_conn = conn
            elif any(owed):
                flit = pack_flit(KIND_CREDIT, self.dest[conn], self.node, credits, 0, self.nx)
                carried_conn = conn

        # count heads at their violation age
        viol = [0] * self.conns
        if inp.mon_en:
            for c in range(self.conns):
                limit = self.threshold(c, inp.bound[c])
                viol[c] = sum(1 for s in range(self.subs) if eligible[c][s] and age[c][s] == limit)

        # update credits, owed counts and ages for the next cycle
        for c in range(self.conns):
            for s in range(self.subs):
                self.credit[c][s] -= int(pops[c][s])
                if inp.credit_valid and inp.credit_peer == c:
                    self.credit[c][s] += inp.credits[s]
                if eligible[c][s] and not pops[c][s]:
                    self.carry_age[c][s] = min(age[c][s] + 1, LAT_MAX)
                else:
                    self.carry_age[c][s] = None
            for r in range(self.rsubs):
                if c == carried_conn:
                    self.owed[c][r] = 0
                self.owed[c][r] += int(inp.free[c][r])

        self.slot = 0 if inp.start else decided
        self.flit = flit
        self.lat = lat
        self.viol = viol
        shown["pops"] = pops
        return shown
