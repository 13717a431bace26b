"""Inject unit testbench: stimulus, the other NI's side, and the per-cycle compare.

Cycle t is the clock period that begins at a rising edge. Inputs of cycle t
are driven at its falling edge, and every output is sampled after them and
compared with the model in the same cycle. The testbench plays the rest of
the node and the far end of every connection: it offers source-queue heads,
frees entries of this node's destination buffers, and returns credits for
the flits sent, on arriving flits that may carry a payload for this node.
"""

import os
import random
from collections import Counter, deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from inject_model import (DEPTH, KIND_NAMES, LAT_MAX, MAX_SUBS, PAYLOAD_W, SLOTS, Inputs,
                          InjectModel, unpack_flit)

CLOCK_PS = 2728
ENTRY_W = 4
LAT_W = 12
PEER_W = 3
MAX_ERRORS = 10


def pack_table(table):
    value = 0
    for index, peer in enumerate(table):
        if peer is not None:
            value |= (8 | peer) << (ENTRY_W * index)
    return value


def spread_table(conns, period, per_conn):
    """Every connection gets per_conn slots, spread over the period, the rest empty."""
    table = [None] * SLOTS
    slots = conns * per_conn
    if slots > period:
        raise ValueError(f"{slots} slots do not fit period {period}")
    for k in range(slots):
        table[(k * period) // slots] = k % conns
    return table


def uneven_table(rng, conns, period, empty=0.2):
    """Random peers with uneven counts, every connection at least once when the period allows."""
    table = [None] * SLOTS
    order = list(range(period))
    rng.shuffle(order)
    first = min(conns, period)
    for k in range(first):
        table[order[k]] = k
    weights = [rng.choice([1, 1, 2, 4, 8]) for _ in range(conns)]
    for index in order[first:]:
        if rng.random() >= empty:
            table[index] = rng.choices(range(conns), weights=weights)[0]
    return table


class InjectBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.log = dut._log
        self.node = int(os.environ["INJECT_NODE"])
        self.model = InjectModel(self.node)
        self.conns = self.model.conns
        self.subs = self.model.subs
        self.rsubs = self.model.rsubs
        self.rng = random.Random(seed)
        self.errors = []
        self.stats = Counter()
        self.cycle = 0
        self.in_reset = True
        self.release_pending = False

        self.config = Inputs(self.conns, self.subs, self.rsubs)
        self.config.table = spread_table(self.conns, SLOTS, 3)
        self.config.bound = [LAT_MAX] * self.conns
        self.start_next = False

        # stimulus knobs
        self.offer = True
        self.remote_send = True
        self.head_rate = 0.3
        self.free_rate = 0.3
        self.arrive_rate = 0.3
        self.return_wait = 8
        self.mon_toggle = 0.0
        self.clear_side()

    def clear_side(self):
        self.heads = [[deque() for _ in range(self.subs)] for _ in range(self.conns)]
        self.occupied = [[0] * self.rsubs for _ in range(self.conns)]
        self.remote_credit = [[DEPTH] * self.rsubs for _ in range(self.conns)]
        # cycles from which the far end may return the credit of each sent flit
        self.returnable = [[[] for _ in range(self.subs)] for _ in range(self.conns)]

    # ------------------------------------------------------------------ clock and reset

    async def start(self, reset_cycles=4):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.drive_idle()
        self.dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(self.dut.clk)
        self.release_pending = True

    async def reset(self, cycles=3):
        """Assert the reset at a falling edge, in the middle of whatever runs."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.clear_side()
        self.start_next = False
        self.stats["resets"] += 1
        self.log.info(f"{self.name}: reset asserted in cycle {self.cycle}")
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
        # The release comes at the falling edge of the next tick, and the cycle
        # it opens is compared as the first cycle after the reset.
        self.release_pending = True

    def drive_idle(self):
        dut = self.dut
        dut.regs_inj_table.value = pack_table(self.config.table)
        dut.regs_inj_period.value = self.config.period % 64
        dut.regs_inj_start.value = 0
        dut.ni_inj_head_valid.value = 0
        dut.ni_inj_head_payload.value = 0
        dut.ni_inj_free.value = 0
        dut.ej_inj_credit_valid.value = 0
        dut.ej_inj_credit_peer.value = 0
        dut.ej_inj_credits.value = 0
        dut.regs_inj_mon_en.value = 1
        dut.regs_inj_bound.value = self.pack_bound(self.config.bound)

    def pack_bound(self, bound):
        value = 0
        for conn, limit in enumerate(bound):
            value |= (limit & LAT_MAX) << (LAT_W * conn)
        return value

    # ------------------------------------------------------------------ one cycle

    def scheduled(self):
        return {peer for peer in self.config.table[:self.config.period] if peer is not None}

    def make_inputs(self):
        rng = self.rng
        inp = Inputs(self.conns, self.subs, self.rsubs)
        inp.table = list(self.config.table)
        inp.period = self.config.period
        inp.bound = list(self.config.bound)
        if self.mon_toggle and rng.random() < self.mon_toggle:
            self.config.mon_en = not self.config.mon_en
        inp.mon_en = self.config.mon_en
        inp.start = self.start_next
        self.start_next = False

        # offer heads on scheduled connections
        live = self.scheduled()
        for c in range(self.conns):
            for s in range(self.subs):
                queue = self.heads[c][s]
                if self.offer and c in live and len(queue) < 2 and rng.random() < self.head_rate:
                    queue.append(rng.getrandbits(PAYLOAD_W))
                if queue:
                    inp.head_valid[c][s] = True
                    inp.head_payload[c][s] = queue[0]

        # free entries of this node's buffers
        for c in range(self.conns):
            for r in range(self.rsubs):
                if self.occupied[c][r] and rng.random() < self.free_rate:
                    inp.free[c][r] = True
                    self.occupied[c][r] -= 1
                    self.stats["frees"] += 1

        # a flit of the far end arrives, with the credits it owes and maybe a payload
        if rng.random() < self.arrive_rate:
            c = rng.randrange(self.conns)
            credits = [0] * MAX_SUBS
            for s in range(self.subs):
                ready = [when for when in self.returnable[c][s] if when <= self.cycle]
                credits[s] = len(ready)
                for when in ready:
                    self.returnable[c][s].remove(when)
            open_subs = [r for r in range(self.rsubs) if self.remote_credit[c][r]]
            payload = self.remote_send and c in live and open_subs and rng.random() < 0.7
            if payload:
                r = rng.choice(open_subs)
                self.remote_credit[c][r] -= 1
                self.occupied[c][r] += 1
            if payload or any(credits) or rng.random() < 0.1:
                inp.credit_valid = True
                inp.credit_peer = c
                inp.credits = credits
                self.stats["arrivals"] += 1
                self.stats["returned"] += sum(credits)
        return inp

    def drive(self, inp):
        dut = self.dut
        valid = 0
        payload = 0
        for c in range(self.conns):
            for s in range(self.subs):
                index = c * self.subs + s
                if inp.head_valid[c][s]:
                    valid |= 1 << index
                    payload |= inp.head_payload[c][s] << (PAYLOAD_W * index)
        free = 0
        for c in range(self.conns):
            for r in range(self.rsubs):
                if inp.free[c][r]:
                    free |= 1 << (c * self.rsubs + r)
        credits = 0
        for s, count in enumerate(inp.credits):
            credits |= count << (3 * s)
        dut.regs_inj_table.value = pack_table(inp.table)
        dut.regs_inj_period.value = inp.period
        dut.regs_inj_start.value = int(inp.start)
        dut.ni_inj_head_valid.value = valid
        dut.ni_inj_head_payload.value = payload
        dut.ni_inj_free.value = free
        dut.ej_inj_credit_valid.value = int(inp.credit_valid)
        dut.ej_inj_credit_peer.value = inp.credit_peer
        dut.ej_inj_credits.value = credits
        dut.regs_inj_mon_en.value = int(inp.mon_en)
        dut.regs_inj_bound.value = self.pack_bound(inp.bound)

    def sample(self):
        dut = self.dut
        pop_bits = dut.inj_ni_head_pop.value.to_unsigned()
        lat = dut.inj_regs_lat.value.to_unsigned()
        viol_bits = dut.inj_regs_viol_inc.value.to_unsigned()
        return {
            "slot": dut.inj_regs_slot.value.to_unsigned(),
            "flit": dut.inj_router_flit.value.to_unsigned(),
            "pops": [[bool((pop_bits >> (c * self.subs + s)) & 1) for s in range(self.subs)]
                     for c in range(self.conns)],
            "lat": ((lat >> LAT_W) & ((1 << PEER_W) - 1), lat & LAT_MAX) if (lat >> (LAT_W + PEER_W)) & 1
            else None,
            "viol": [(viol_bits >> (2 * c)) & 3 for c in range(self.conns)],
            "idle": bool(int(dut.inj_regs_idle.value)),
        }

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.log.error(f"{self.name}: cycle {self.cycle}: {text}")

    def compare(self, shown, seen):
        for key in ("slot", "pops", "lat", "viol", "idle"):
            if shown[key] != seen[key]:
                self.error(f"{key} is {seen[key]}, expected {shown[key]}")
        if shown["flit"] != seen["flit"]:
            self.error(f"flit is {unpack_flit(seen['flit'])}, expected {unpack_flit(shown['flit'])}")

    def account(self, inp, seen):
        """Follow the unit's pops and flits on the testbench side."""
        for c in range(self.conns):
            for s in range(self.subs):
                if seen["pops"][c][s]:
                    if not self.heads[c][s]:
                        self.error(f"pop of connection {c} sub-queue {s} without a head")
                    else:
                        self.heads[c][s].popleft()
                    self.stats["pops"] += 1
        flit = unpack_flit(seen["flit"])
        if flit["valid"]:
            conn = self.model.dest.index(flit["dst"]) if flit["dst"] in self.model.dest else None
            if conn is None:
                self.error(f"flit to node {flit['dst']}, which no connection reaches")
                return
            self.stats[f"flit_{flit['kind']}"] += 1
            for r in range(self.rsubs):
                self.remote_credit[conn][r] += flit["credits"][r]
                self.stats["carried"] += flit["credits"][r]
            if flit["kind"] != "credit":
                sub = [KIND_NAMES[kind] for kind in self.model.kinds].index(flit["kind"])
                ready = self.cycle + self.model.delay[conn] + self.rng.randrange(self.return_wait + 1)
                self.returnable[conn][sub].append(ready)
        if seen["lat"] is not None:
            self.stats["latencies"] += 1
        self.stats["violations"] += sum(seen["viol"])

    async def tick(self):
        await FallingEdge(self.dut.clk)
        if self.release_pending:
            self.release_pending = False
            self.dut.rst_n.value = 1
            self.in_reset = False
            self.model.reset()
            self.log.info(f"{self.name}: reset released in cycle {self.cycle}")
        inp = self.make_inputs()
        self.drive(inp)
        await ReadOnly()
        seen = self.sample()
        if not self.in_reset:
            self.stats["credit_blocked"] += sum(
                1 for c in range(self.conns) for s in range(self.subs)
                if inp.head_valid[c][s] and self.model.credit[c][s] == 0)
            shown = self.model.step(inp)
            if len(self.errors) < MAX_ERRORS:
                self.compare(shown, seen)
            self.account(inp, seen)
        self.cycle += 1
        return seen

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()
            if len(self.errors) >= MAX_ERRORS:
                return

    # ------------------------------------------------------------------ scenarios

    def drained(self):
        heads = any(queue for row in self.heads for queue in row)
        occupied = any(count for row in self.occupied for count in row)
        returns = any(pending for row in self.returnable for pending in row)
        return not heads and not occupied and not returns and self.model.idle()

    async def drain(self, limit=2000):
        """Stop new work and run until every credit is home, as software does before a restart."""
        self.offer = False
        self.remote_send = False
        saved = (self.free_rate, self.arrive_rate)
        self.free_rate = max(self.free_rate, 0.3)
        self.arrive_rate = max(self.arrive_rate, 0.3)
        waited = 0
        while not self.drained():
            await self.tick()
            waited += 1
            if waited >= limit or len(self.errors) >= MAX_ERRORS:
                self.error(f"not drained after {waited} cycles")
                break
        self.free_rate, self.arrive_rate = saved
        seen = await self.tick()
        if not seen["idle"]:
            self.error("unit not idle after the drain")
        self.log.info(f"{self.name}: drained in {waited} cycles")

    async def restart(self, table=None, period=None, settle=3):
        """Load a schedule while nothing is in flight, then pulse the start."""
        if table is not None:
            self.config.table = table
        if period is not None:
            self.config.period = period
        await self.run(settle)
        self.start_next = True
        await self.tick()
        self.stats["restarts"] += 1
        self.offer = True
        self.remote_send = True
        self.log.info(f"{self.name}: restart in cycle {self.cycle - 1}, period {self.config.period}")

    def expect(self, what, condition):
        self.log.info(f"{self.name}: check {what}: {'ok' if condition else 'FAILED'}")
        if not condition:
            self.errors.append(f"check failed: {what}")

    def finish(self):
        self.log.info(f"{self.name}: {self.cycle} cycles, {dict(self.stats)}")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
