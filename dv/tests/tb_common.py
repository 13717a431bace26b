"""Shared pieces of the top-level tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType

from env import params as param_sets
from env.address import owned_banks, unmap
from env.top_env import Env
from model.bound_calc import bounds as model_bounds

SEED = 20260101
LINE = 64



def bound_table(params, part=None):
    """BOUND register values from the bound calculator"""
    return model_bounds(params, part)


async def setup(dut, set_name="ddr4_2933_jedec", seed=SEED, bounds=True, max_cycles=200_000, **kwargs):
    params = param_sets.load(set_name)
    env = Env(dut, params, seed=seed, max_cycles=max_cycles, **kwargs)
    await env.start()
    table = bound_table(params) if bounds else None
    if table is not None:
        env.log.info("bounds %s", table)
    await env.bring_up(bounds=table)
    return env


def line_addr(env, port, bank_index, row, col):
    mask = env.part[port]
    bank = owned_banks(mask)[bank_index]
    return unmap(mask, bank, row, col)


def pattern(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


async def write(env, port, addr, data, **kwargs):
    response = await env.axi[port].write(addr, data, **kwargs)
    return response.resp


async def read(env, port, addr, length, **kwargs):
    response = await env.axi[port].read(addr, length, **kwargs)
    return response


class TrafficPort:
    """Random whole-line traffic of one port with a row-hit share and a write share"""

    def __init__(self, env, port, rng, count, hit_rate=0.5, write_rate=0.2, lines=(1, 1, 1, 2), workers=4, rows=64):
        self.env = env
        self.port = port
        self.rng = rng
        self.count = count
        self.hit_rate = hit_rate
        self.write_rate = write_rate
        self.lines = lines
        self.workers = workers
        self.rows = rows
        self.open_rows = {}
        self.issued = 0
        self.done = 0
        self.responses = {}
        self.tasks = []

    def next_address(self):
        mask = self.env.part[self.port]
        banks = owned_banks(mask)
        bank = self.rng.choice(banks)
        if bank in self.open_rows and self.rng.random() < self.hit_rate:
            row = self.open_rows[bank]
        else:
            row = self.rng.randrange(self.rows)
            while row == self.open_rows.get(bank) and self.rows > 1:
                row = self.rng.randrange(self.rows)
        self.open_rows[bank] = row
        lines = self.rng.choice(self.lines)
        col = self.rng.randrange(128 - lines + 1)
        return unmap(mask, bank, row, col), lines

    async def _worker(self):
        master = self.env.axi[self.port]
        while self.issued < self.count:
            self.issued += 1
            addr, lines = self.next_address()
            if self.rng.random() < self.write_rate:
                response = await master.write(addr, pattern(self.rng, lines * LINE))
            else:
                response = await master.read(addr, lines * LINE)
            self.responses[response.resp] = self.responses.get(response.resp, 0) + 1
            self.done += 1

    def start(self):
        self.tasks = [cocotb.start_soon(self._worker()) for _ in range(self.workers)]
        return self

    def cancel(self):
        for task in self.tasks:
            task.cancel()

    async def join(self):
        for task in self.tasks:
            await task


async def run_traffic(env, ports, count, seed, limit_cycles, **kwargs):
    rng = random.Random(seed)
    traffic = [TrafficPort(env, port, random.Random(rng.getrandbits(32)), count, **kwargs).start() for port in ports]
    start = env.cycle
    for port in traffic:
        await port.join()
    env.log.info("traffic of %d ports x %d bursts took %d cycles", len(ports), count, env.cycle - start)
    assert env.cycle - start < limit_cycles
    return traffic


def random_pause(rng, busy):
    """Pause generator for cocotbext-axi channels: paused with probability busy"""
    while True:
        yield rng.random() < busy


def set_backpressure(env, rng, busy=0.3, ports=range(8)):
    for port in ports:
        master = env.axi[port]
        for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                        master.read_if.ar_channel, master.read_if.r_channel):
            channel.set_pause_generator(random_pause(random.Random(rng.getrandbits(32)), busy))


def clear_backpressure(env):
    for master in env.axi:
        for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                        master.read_if.ar_channel, master.read_if.r_channel):
            channel.clear_pause_generator()
            channel.pause = False


class CommandLog:
    """Every DFI command with its clock, for directed checks"""

    def __init__(self, env):
        self.commands = []
        env.add_listener(self.feed)

    def feed(self, cycle, phase, command):
        self.commands.append((4 * cycle + phase, command))

    def of(self, name, since=0):
        return [(clock, command) for clock, command in self.commands if command["cmd"] == name and clock >= since]


def burst_type(name):
    return {"FIXED": AxiBurstType.FIXED, "INCR": AxiBurstType.INCR, "WRAP": AxiBurstType.WRAP}[name]


async def wait_until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise AssertionError(f"{what} not reached within {limit} cycles")
        await ClockCycles(env.dut.clk, 1)

