"""Router unit tests against the cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from router_model import (FLIT_W, IDLE, LOCAL, NUM_PORT, PORT_NAMES, Flit, RouterModel, pack_ports,
                          route_port, unpack_ports)

X = int(os.environ.get("ROUTER_X", "1"))
Y = int(os.environ.get("ROUTER_Y", "1"))
WATCHDOG = 20000


class RouterBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RouterModel(X, Y)
        self.errors = []
        self.cycle = 0
        self.collisions = 0
        self.coll_ports = set()
        self.wins = set()
        self.forwarded = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.link_router_flit.value = 0
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        await self.check("after reset")
        await FallingEdge(self.dut.clk)

    def flit(self, dst_x=None, dst_y=None):
        return Flit(valid=1, kind=self.rng.randrange(6),
                    dst_x=self.rng.randrange(4) if dst_x is None else dst_x,
                    dst_y=self.rng.randrange(4) if dst_y is None else dst_y,
                    src=self.rng.randrange(16), credits=self.rng.getrandbits(9),
                    payload=self.rng.getrandbits(579))

    def flit_to(self, out_port):
        """A random flit that routes to out_port at this router, or None if none can."""
        choices = [(dx, dy) for dx in range(4) for dy in range(4) if route_port(X, Y, dx, dy) == out_port]
        if not choices:
            return None
        dst_x, dst_y = self.rng.choice(choices)
        return self.flit(dst_x, dst_y)

    async def cycle_with(self, inputs, what):
        """Drive one cycle of inputs at the falling edge, then compare the next outputs."""
        self.cycle += 1
        if self.cycle > WATCHDOG:
            raise RuntimeError(f"watchdog: {WATCHDOG} cycles")
        self.dut.link_router_flit.value = pack_ports(inputs)
        self.model.step(inputs)
        await RisingEdge(self.dut.clk)
        await self.check(what)
        await FallingEdge(self.dut.clk)

    async def check(self, what):
        await ReadOnly()
        seen = unpack_ports(int(self.dut.router_link_flit.value))
        for port in range(NUM_PORT):
            expected = self.model.outputs[port]
            got = seen[port]
            if got.valid != expected.valid or (expected.valid and got != expected):
                self.errors.append(f"{what}: cycle {self.cycle} {PORT_NAMES[port]} output "
                                   f"valid {got.valid} dst ({got.dst_x}, {got.dst_y}) src {got.src}, "
                                   f"expected valid {expected.valid} dst ({expected.dst_x}, "
                                   f"{expected.dst_y}) src {expected.src}")
            if expected.valid:
                self.forwarded += 1
        coll = int(self.dut.router_regs_coll.value)
        if coll != int(self.model.coll):
            self.errors.append(f"{what}: cycle {self.cycle} collision {coll}, expected {int(self.model.coll)}")
        elif coll and int(self.dut.router_regs_coll_port.value) != self.model.coll_port:
            self.errors.append(f"{what}: cycle {self.cycle} collision port "
                               f"{int(self.dut.router_regs_coll_port.value)}, expected {self.model.coll_port}")
        if coll:
            self.collisions += 1
            self.coll_ports.add(self.model.coll_port)
        empty = int(self.dut.router_regs_empty.value)
        if empty != int(not any(flit.valid for flit in self.model.outputs)):
            self.errors.append(f"{what}: cycle {self.cycle} empty {empty}")
        for port, winner in enumerate(getattr(self.model, "winners", [])):
            if winner is not None:
                self.wins.add((winner, port))

    def finish(self, label):
        self.dut._log.info(f"router: {label}: {self.cycle} cycles, {self.forwarded} flits forwarded, "
                           f"{self.collisions} collision cycles, {len(self.errors)} errors")
        for error in self.errors[:20]:
            self.dut._log.error(f"router: {error}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def reachable_outputs():
    return [port for port in range(NUM_PORT)
            if any(route_port(X, Y, dx, dy) == port for dx in range(4) for dy in range(4))]


@cocotb.test()
async def test_every_input_to_every_output(dut):
    """One flit at a time from every input to every output it can reach."""
    bench = RouterBench(dut, 1)
    await bench.start()
    for in_port in range(NUM_PORT):
        for out_port in reachable_outputs():
            inputs = [IDLE] * NUM_PORT
            inputs[in_port] = bench.flit_to(out_port)
            dut._log.info(f"router: {PORT_NAMES[in_port]} input to {PORT_NAMES[out_port]} output")
            await bench.cycle_with(inputs, f"{PORT_NAMES[in_port]} to {PORT_NAMES[out_port]}")
            await bench.cycle_with([IDLE] * NUM_PORT, "idle after one flit")
    if bench.forwarded != NUM_PORT * len(reachable_outputs()):
        bench.errors.append(f"{bench.forwarded} flits forwarded, expected {NUM_PORT * len(reachable_outputs())}")
    if bench.collisions:
        bench.errors.append(f"{bench.collisions} collisions reported for single flits")
    bench.finish("every input to every output")


@cocotb.test()
async def test_full_permutations(dut):
    """Five flits in one cycle to five different outputs, back to back."""
    bench = RouterBench(dut, 2)
    await bench.start()
    outputs = reachable_outputs()
    if len(outputs) < NUM_PORT:
        dut._log.info(f"router: only {len(outputs)} outputs reachable at ({X}, {Y})")
    for round_index in range(40):
        order = outputs[:]
        bench.rng.shuffle(order)
        inputs = [IDLE] * NUM_PORT
        for in_port, out_port in zip(range(NUM_PORT), order):
            inputs[in_port] = bench.flit_to(out_port)
        await bench.cycle_with(inputs, f"permutation {round_index}")
    if bench.collisions:
        bench.errors.append(f"{bench.collisions} collisions reported for disjoint outputs")
    bench.finish("permutations")


@cocotb.test()
async def test_collision_lowest_input_wins(dut):
    """Every set of two or more inputs on one output: the lowest input wins and the output is reported."""
    bench = RouterBench(dut, 3)
    await bench.start()
    for out_port in reachable_outputs():
        for mask in range(1, 1 << NUM_PORT):
            ins = [port for port in range(NUM_PORT) if mask >> port & 1]
            if len(ins) < 2:
                continue
            inputs = [IDLE] * NUM_PORT
            for port in ins:
                inputs[port] = bench.flit_to(out_port)
            await bench.cycle_with(inputs, f"inputs {ins} to {PORT_NAMES[out_port]}")
            if not int(dut.router_regs_coll.value):
                bench.errors.append(f"inputs {ins} to {PORT_NAMES[out_port]}: no collision reported")
    expected = len(reachable_outputs()) * (2 ** NUM_PORT - 1 - NUM_PORT)
    if bench.collisions != expected:
        bench.errors.append(f"{bench.collisions} collision cycles, expected {expected}")
    bench.finish("collisions")


@cocotb.test()
async def test_collision_lowest_output_reported(dut):
    """Two outputs collide in one cycle: the lower output is reported and both winners pass."""
    bench = RouterBench(dut, 4)
    await bench.start()
    outputs = reachable_outputs()
    pairs = [(first, second) for first in outputs for second in outputs if first < second]
    for first, second in pairs:
        for _ in range(3):
            ports = list(range(NUM_PORT))
            bench.rng.shuffle(ports)
            inputs = [IDLE] * NUM_PORT
            inputs[ports[0]] = bench.flit_to(first)
            inputs[ports[1]] = bench.flit_to(first)
            inputs[ports[2]] = bench.flit_to(second)
            inputs[ports[3]] = bench.flit_to(second)
            await bench.cycle_with(inputs, f"collisions on {PORT_NAMES[first]} and {PORT_NAMES[second]}")
            if int(dut.router_regs_coll_port.value) != first:
                bench.errors.append(f"{PORT_NAMES[first]} and {PORT_NAMES[second]}: port "
                                    f"{int(dut.router_regs_coll_port.value)} reported")
    bench.finish("two outputs")


@cocotb.test()
async def test_random_traffic(dut):
    """Random flits on every input at several loads, compared cycle by cycle."""
    bench = RouterBench(dut, int(os.environ.get("ROUTER_SEED", "5")))
    await bench.start()
    for load in (0.1, 0.3, 0.6, 1.0):
        dut._log.info(f"router: random traffic at load {load}")
        for _ in range(1500):
            inputs = [bench.flit() if bench.rng.random() < load else IDLE for _ in range(NUM_PORT)]
            await bench.cycle_with(inputs, f"random load {load}")
    outputs = reachable_outputs()
    missing = [(in_port, out_port) for in_port in range(NUM_PORT) for out_port in outputs
               if (in_port, out_port) not in bench.wins]
    if missing:
        bench.errors.append(f"input-output pairs never forwarded: {missing}")
    if bench.coll_ports != set(outputs):
        bench.errors.append(f"collisions reported on {sorted(bench.coll_ports)}, expected every output {outputs}")
    bench.finish("random traffic")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Core reset between edges empties every output at once, and traffic resumes after it."""
    bench = RouterBench(dut, 6)
    await bench.start()
    for round_index in range(5):
        for _ in range(50 + 17 * round_index):
            inputs = [bench.flit() if bench.rng.random() < 0.7 else IDLE for _ in range(NUM_PORT)]
            await bench.cycle_with(inputs, f"before reset {round_index}")
        # Assert the reset away from any clock edge, inputs still busy.
        await Timer(500, unit="ps")
        dut.link_router_flit.value = pack_ports([bench.flit() for _ in range(NUM_PORT)])
        dut.rst_n.value = 0
        await Timer(100, unit="ps")
        await ReadOnly()
        if int(dut.router_regs_empty.value) != 1 or int(dut.router_regs_coll.value) != 0:
            bench.errors.append(f"reset {round_index}: outputs not cleared at once")
        for _ in range(2 + round_index % 2):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.router_regs_empty.value) != 1 or int(dut.router_regs_coll.value) != 0:
                bench.errors.append(f"reset {round_index}: a flit registered during reset")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.model.reset()
        await bench.check(f"after reset {round_index}")
        await FallingEdge(dut.clk)
    for _ in range(200):
        inputs = [bench.flit() if bench.rng.random() < 0.7 else IDLE for _ in range(NUM_PORT)]
        await bench.cycle_with(inputs, "after the last reset")
    bench.finish("reset in traffic")


@cocotb.test()
async def test_flit_width(dut):
    """The model's flit layout has the width of the router's ports."""
    bench = RouterBench(dut, 7)
    await bench.start()
    width = len(dut.router_link_flit.value)
    if width != NUM_PORT * FLIT_W:
        bench.errors.append(f"port width {width}, model {NUM_PORT} x {FLIT_W}")
    # Walk a single one through every field of a flit on the local input.
    for bit in range(FLIT_W - 1):
        word = (1 << (FLIT_W - 1)) | (1 << bit)
        flit = Flit.unpack(word)
        inputs = [IDLE] * NUM_PORT
        inputs[LOCAL] = flit
        await bench.cycle_with(inputs, f"bit {bit}")
    bench.finish("flit width")

