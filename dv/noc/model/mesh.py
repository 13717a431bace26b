"""Butterfly NoC node map, routes and schedules"""

import json
import os
import re

NX = 4
NY = 3
NUM_CH = NX
NUM_REQ = NX * (NY - 1)
NUM_CONN = NUM_REQ * NUM_CH
NUM_FLOW = 2 * NUM_CONN
NUM_NODE = NX * NY
SLOTS = 32

LOCAL, EAST, WEST, SOUTH, NORTH = range(5)
PORT_NAMES = ("local", "east", "west", "south", "north")
NUM_PORT = 5

# slot to router output lead and router output to destination buffer
ROUTE_LEAD = 1
EJECT_DELAY = 1

# sub-channels of a request flow and of a response flow
SUB_AR, SUB_AW, SUB_W = 0, 1, 2
SUB_R, SUB_B = 0, 1
REQ_SUBS = 3
RSP_SUBS = 2

KIND_CREDIT, KIND_AR, KIND_AW, KIND_W, KIND_R, KIND_B = range(6)
KIND_NAMES = ("credit", "ar", "aw", "w", "r", "b")
REQ_KINDS = (KIND_AR, KIND_AW, KIND_W)
RSP_KINDS = (KIND_R, KIND_B)

CASES_DIR = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases")
PACKAGE = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))),
                       "rtl", "noc", "bfy_noc_pkg.sv")


class Mesh:
    """Node map of an nx by ny mesh, memory NIs on row ny / 2"""

    def __init__(self, nx=NX, ny=NY):
        self.nx = nx
        self.ny = ny
        self.mem_row = ny // 2
        self.num_node = nx * ny
        self.num_ch = nx
        self.num_req = nx * (ny - 1)
        self.num_conn = self.num_req * self.num_ch
        self.num_flow = 2 * self.num_conn
        self._paths = {}

    # numbering

    def xy(self, node):
        return node % self.nx, node // self.nx

    def node(self, x, y):
        return y * self.nx + x

    def is_mem(self, node):
        return node // self.nx == self.mem_row

    def unit(self, node):
        x, y = self.xy(node)
        if y == self.mem_row:
            return x
        return (y if y < self.mem_row else y - 1) * self.nx + x

    def req_node(self, req):
        row = req // self.nx
        return self.node(req % self.nx, row if row < self.mem_row else row + 1)

    def mem_node(self, ch):
        return self.node(ch, self.mem_row)

    def conn(self, req, ch):
        return req * self.num_ch + ch

    def conn_parts(self, conn):
        return conn // self.num_ch, conn % self.num_ch

    def flow(self, conn, response):
        return conn + (self.num_conn if response else 0)

    def mst(self, req, ch):
        return ch * self.num_req + req

    def flow_ends(self, flow):
        """(source node, destination node, peer named in the source's table) of a flow"""
        response = flow >= self.num_conn
        req, ch = self.conn_parts(flow % self.num_conn)
        if response:
            return self.mem_node(ch), self.req_node(req), req
        return self.req_node(req), self.mem_node(ch), ch

    def flow_of_entry(self, node, peer):
        """Flow sent by node in a slot whose table entry names peer, or None for a peer that does not exist"""
        if self.is_mem(node):
            if peer >= self.num_req:
                return None
            return self.flow(self.conn(peer, self.unit(node)), True)
        if peer >= self.num_ch:
            return None
        return self.flow(self.conn(self.unit(node), peer), False)

    # routes

    def route_port(self, node, dst):
        x, y = self.xy(node)
        dx, dy = self.xy(dst)
        if dx > x:
            return EAST
        if dx < x:
            return WEST
        if dy > y:
            return SOUTH
        if dy < y:
            return NORTH
        return LOCAL

    def neighbour(self, node, port):
        x, y = self.xy(node)
        x, y = {EAST: (x + 1, y), WEST: (x - 1, y), SOUTH: (x, y + 1), NORTH: (x, y - 1)}[port]
        if not (0 <= x < self.nx and 0 <= y < self.ny):
            return None
        return self.node(x, y)

    def hops(self, src, dst):
        sx, sy = self.xy(src)
        dx, dy = self.xy(dst)
        return abs(sx - dx) + abs(sy - dy)

    def path(self, src, dst):
        """Router outputs (node, port) held by a flit from src to dst, router 0 first"""
        key = (src, dst)
        if key not in self._paths:
            outputs = []
            node = src
            while True:
                port = self.route_port(node, dst)
                outputs.append((node, port))
                if port == LOCAL:
                    break
                node = self.neighbour(node, port)
            self._paths[key] = tuple(outputs)
        return self._paths[key]

    def path_delay(self, src, dst):
        return self.hops(src, dst) + ROUTE_LEAD + EJECT_DELAY

    def flow_delay(self, flow):
        src, dst, _ = self.flow_ends(flow)
        return self.path_delay(src, dst)

    def flow_name(self, flow):
        req, ch = self.conn_parts(flow % self.num_conn)
        return f"{'rsp' if flow >= self.num_conn else 'req'} q{req} ch{ch}"


class Schedule:
    """Slot tables of every node and the period; entry None or a peer index"""

    def __init__(self, mesh, period, tables, name=""):
        self.mesh = mesh
        self.period = period
        self.tables = [list(table) + [None] * (SLOTS - len(table)) for table in tables]
        self.name = name
        if not 1 <= period <= SLOTS:
            raise ValueError(f"period {period} outside 1..{SLOTS}")
        if len(self.tables) != mesh.num_node:
            raise ValueError(f"{len(self.tables)} tables for {mesh.num_node} nodes")

    @classmethod
    def empty(cls, mesh, period, name=""):
        return cls(mesh, period, [[None] * SLOTS for _ in range(mesh.num_node)], name)

    def copy(self, name=None):
        return Schedule(self.mesh, self.period, [list(table) for table in self.tables], name or self.name)

    def entry(self, node, slot):
        return self.tables[node][slot % self.period]

    def flow_at(self, node, slot):
        peer = self.entry(node, slot)
        if peer is None:
            return None
        return self.mesh.flow_of_entry(node, peer)

    def slots_of(self, flow):
        """Slots in 0..period-1 that the flow's source table gives it"""
        src, _, peer = self.mesh.flow_ends(flow)
        return [slot for slot in range(self.period) if self.tables[src][slot] == peer]

    def assign(self, flow, slot):
        src, _, peer = self.mesh.flow_ends(flow)
        self.tables[src][slot] = peer

    # register images

    def table_words(self, node):
        """TABLE[node][w] values, entry j in bits 4j+3:4j as {valid, peer}"""
        words = []
        for word in range(SLOTS // 8):
            value = 0
            for index in range(8):
                peer = self.tables[node][8 * word + index]
                if peer is not None:
                    value |= (0x8 | peer) << (4 * index)
            words.append(value)
        return words

    @classmethod
    def from_words(cls, mesh, period, words, name=""):
        tables = []
        for node in range(mesh.num_node):
            table = []
            for word in range(SLOTS // 8):
                for index in range(8):
                    nibble = (words[node][word] >> (4 * index)) & 0xF
                    table.append(nibble & 0x7 if nibble & 0x8 else None)
            tables.append(table)
        return cls(mesh, period, tables, name)

    # files

    def to_dict(self):
        return {
            "name": self.name,
            "nx": self.mesh.nx,
            "ny": self.mesh.ny,
            "period": self.period,
            "tables": [["-" if peer is None else peer for peer in table[:self.period]] for table in self.tables],
        }

    @classmethod
    def from_dict(cls, data):
        mesh = Mesh(data.get("nx", NX), data.get("ny", NY))
        tables = [[None if peer == "-" else int(peer) for peer in table] for table in data["tables"]]
        return cls(mesh, data["period"], tables, data.get("name", ""))

    def save(self, path):
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(self.to_dict(), handle, indent=1)
            handle.write("\n")

    def __repr__(self):
        return f"Schedule({self.name or 'unnamed'}, period {self.period})"


def load_schedule(name_or_path):
    path = name_or_path
    if not os.path.exists(path):
        path = os.path.join(CASES_DIR, name_or_path if name_or_path.endswith(".json") else name_or_path + ".json")
    with open(path, encoding="utf-8") as handle:
        return Schedule.from_dict(json.load(handle))
