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


async def settle(env, probe, limit=20_000):
    """Wait until the model holds no access and no DFI data is in flight."""
    start = env.cycle
    while not probe.model.idle() or any(access.completion >= env.cycle for access in probe.model.completed[-16:]):
        if env.cycle - start > limit:
            raise AssertionError(f"model not idle {limit} cycles after the traffic ended")
        await ClockCycles(env.dut.clk, 10)
    await ClockCycles(env.dut.clk, 20)


async def model_checks(env, probe, bounds, expect_no_violation=True):
    """Model comparison, bounds on every access, and the monitor registers against the model."""
    await settle(env, probe)
    problems = []
    env.log.info(probe.report())
    env.log.info("largest latency per class (open read, closed read, open write, closed write), model/bound:\n%s",
                 probe.latency_summary(bounds))
    if probe.mismatch_count:
        problems.append(probe.report())
    over = probe.over_bound(bounds)
    if expect_no_violation and over:
        problems.append(f"{len(over)} accesses over their bound, first {over[0]}")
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
