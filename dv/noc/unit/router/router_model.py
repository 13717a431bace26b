"""Cycle model of one NoC router."""

from dataclasses import dataclass

# router ports, the lowest input wins a collision
LOCAL, EAST, WEST, SOUTH, NORTH = range(5)
NUM_PORT = 5
PORT_NAMES = ("local", "east", "west", "south", "north")

# flit fields, most significant first
BEAT_W = 128 + 16
PAYLOAD_W = 4 * BEAT_W + 2 + 1
FIELDS = (("valid", 1), ("kind", 3), ("dst_x", 2), ("dst_y", 2), ("src", 4),
          ("credits", 9), ("payload", PAYLOAD_W))
FLIT_W = sum(width for _, width in FIELDS)


@dataclass(frozen=True)
class Flit:
    valid: int = 0
    kind: int = 0
    dst_x: int = 0
    dst_y: int = 0
    src: int = 0
    credits: int = 0
    payload: int = 0

    def pack(self):
        word = 0
        for name, width in FIELDS:
            word = (word << width) | (getattr(self, name) & ((1 << width) - 1))
        return word

    @classmethod
    def unpack(cls, word):
        values = {}
        for name, width in reversed(FIELDS):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return cls(**values)


IDLE = Flit()


def route_port(x, y, dst_x, dst_y):
    """XY routing: the column first, then the row, then the local port."""
    if dst_x > x:
        return EAST
    if dst_x < x:
        return WEST
    if dst_y > y:
        return SOUTH
    if dst_y < y:
        return NORTH
    return LOCAL


def pack_ports(flits):
    word = 0
    for port, flit in enumerate(flits):
        word |= flit.pack() << (port * FLIT_W)
    return word


def unpack_ports(word):
    return [Flit.unpack((word >> (port * FLIT_W)) & ((1 << FLIT_W) - 1)) for port in range(NUM_PORT)]


class RouterModel:
    """Registered outputs one cycle after the inputs, lowest input first."""

    def __init__(self, x, y):
        self.x = x
        self.y = y
        self.reset()

    def reset(self):
        self.outputs = [IDLE] * NUM_PORT
        self.coll = False
        self.coll_port = None

    def step(self, inputs):
        """Take the inputs of one cycle; the outputs hold the result in the next."""
        requests = [[] for _ in range(NUM_PORT)]
        for port, flit in enumerate(inputs):
            if flit.valid:
                requests[route_port(self.x, self.y, flit.dst_x, flit.dst_y)].append(port)
        self.outputs = [inputs[ins[0]] if ins else IDLE for ins in requests]
        colliding = [port for port, ins in enumerate(requests) if len(ins) > 1]
        self.coll = bool(colliding)
        self.coll_port = colliding[0] if colliding else None
        self.winners = [ins[0] if ins else None for ins in requests]
        self.losers = [port for ins in requests for port in ins[1:]]
        return self.outputs
