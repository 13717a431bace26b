"""Reference model setup shared by the model tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from env import params as param_sets
from env.address import owned_banks, unmap
from env.top_env import Env
from model.bound_calc import BoundCalculator
from model.probe import ModelProbe
from tb_common import LINE, pattern

SEED = 20260101


async def model_setup(dut, set_name="ddr4_2933_jedec", seed=SEED, max_cycles=200_000, train_en=True):
    """Testbench with the reference model attached from reset, bounds from the calculator programmed."""
    params = param_sets.load(set_name)
    env = Env(dut, params, seed=seed, max_cycles=max_cycles, train_en=train_en)
    await env.start()
    probe = ModelProbe(env).start()
    bounds = BoundCalculator(params, env.part).table()
    env.log.info("%s: bounds from the calculator %s", set_name, bounds)
    await env.bring_up(bounds=bounds)
    env.log.info("model: T0 predicted %s, seen ARREADY from cycle %s", probe.model.t0, probe.ready_cycle)
    return env, probe, bounds


async def settle(env, probe, limit=5_000):
    """Wait until the model holds no access and no DFI data is in flight; False if it never gets there."""
    start = env.cycle
    while not probe.model.idle() or any(access.completion >= env.cycle for access in probe.model.completed[-16:]):
        if env.cycle - start > limit:
            return False
        await ClockCycles(env.dut.clk, 10)
    await ClockCycles(env.dut.clk, 20)
    return True


async def model_checks(env, probe, bounds, name, compare=True):
    """Monitor registers against the bounds; with compare, also the model's commands and the registers against the model."""
    idle = await settle(env, probe)
    probe.dump(f"model_trace_{name}.json")
    problems = []
    if not idle:
        env.log.info("model: still holding accesses 5000 cycles after the traffic ended")
        if compare:
            problems.append("the model still holds accesses 5000 cycles after the traffic ended")
    env.log.info(probe.report())
    env.log.info("largest latency per class (open read, closed read, open write, closed write), model/bound:\n%s",
                 probe.latency_summary(bounds))
    maxlat = [[await env.read_reg(f"MAXLAT[{req}][{klass}]") for klass in range(4)] for req in range(8)]
    counts = [await env.read_reg(f"VIOL_CNT[{req}]") for req in range(8)]
    env.log.info("design's monitor: MAXLAT %s, VIOL_CNT %s", maxlat, counts)
    for req in range(8):
        for klass in range(4):
            if maxlat[req][klass] > bounds[req][klass]:
                problems.append(f"MAXLAT[{req}][{klass}] {maxlat[req][klass]} over its bound {bounds[req][klass]}")
    if any(counts):
        problems.append(f"VIOL_CNT {counts}, expected no violation")
    over = probe.over_bound(bounds)
    if over:
        env.log.info("model: %d accesses over their bound, first %s", len(over), over[0])
    if compare:
        if probe.mismatch_count:
            problems.append(probe.report())
        if over:
            problems.append(f"model: {len(over)} accesses over their bound, first {over[0]}")
        problems += await probe.check_monitor(bounds)
    completed = len(probe.model.completed)
    env.log.info("model: %d accesses completed, %d refreshes, REF_MAX %d", completed,
                 len(probe.model.refreshes), probe.model.ref_max())
    if not completed:
        problems.append("no access completed, so nothing was compared")
    return problems


class Hammer:
    """Interferer that alternates reads and writes, each to a new row, so every access needs PRE and ACT"""

    def __init__(self, env, port, rng, count, workers=4):
        self.env = env
        self.port = port
        self.rng = rng
        self.count = count
        self.workers = workers
        self.issued = 0
        self.rows = {}
        self.tasks = []

    async def _worker(self):
        master = self.env.axi[self.port]
        banks = owned_banks(self.env.part[self.port])
        while self.issued < self.count:
            index = self.issued
            self.issued += 1
            bank = banks[index % len(banks)]
            self.rows[bank] = (self.rows.get(bank, 0) + 1 + self.rng.randrange(5)) & 0xFFFF
            addr = unmap(self.env.part[self.port], bank, self.rows[bank], self.rng.randrange(128))
            if index % 2:
                await master.write(addr, pattern(self.rng, LINE))
            else:
                await master.read(addr, LINE)

    def start(self):
        self.tasks = [cocotb.start_soon(self._worker()) for _ in range(self.workers)]
        return self

    async def join(self):
        for task in self.tasks:
            await task


def rng_for(seed, name):
    return random.Random(f"{seed}-{name}")
