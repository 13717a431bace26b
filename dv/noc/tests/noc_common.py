"""Shared pieces of the NoC top-level tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType

from noc.env import schedules
from noc.env.noc_env import NocEnv
from noc.model.mesh import Mesh

SEED = 20260101
LINE = 64
MESH = Mesh()
REGION = 1 << 20


def address(req, ch, offset, chan_pos=12):
    """Requestor address of a byte in requestor req's own region of channel ch"""
    ctrl = req * REGION + offset
    low = ctrl & ((1 << chan_pos) - 1)
    return ((ctrl >> chan_pos) << (chan_pos + 2)) | (ch << chan_pos) | low


async def setup(dut, schedule_name="reset", seed=SEED, max_cycles=60_000, **kwargs):
    env = NocEnv(dut, schedules.reset_schedule(), seed=seed, max_cycles=max_cycles, **kwargs)
    await env.start()
    if schedule_name != "reset":
        schedule = schedules.case(schedule_name)
        await env.load_schedule(schedule)
        await env.run()
    env.log.info("running schedule %s, period %d", env.schedule.name, env.schedule.period)
    return env


def pattern(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


class Shadow:
    """Expected contents of every byte a requestor wrote, background from the memory model otherwise"""

    def __init__(self, env):
        self.env = env
        self.bytes = {}
        self.checked = 0

    def wrote(self, addr, data):
        for index, value in enumerate(data):
            self.bytes[addr + index] = value

    def expect(self, addr, length):
        env = self.env
        model = env.model
        out = bytearray()
        for index in range(length):
            byte = addr + index
            if byte in self.bytes:
                out.append(self.bytes[byte])
                continue
            ch = model.channel(byte)
            ctrl = model.ctrl_addr(byte)
            word, _ = env.mem.read_word(ch, ctrl)
            out.append((word >> (8 * (ctrl % 16))) & 0xFF)
        return bytes(out)

    def check(self, addr, data, what):
        want = self.expect(addr, len(data))
        assert bytes(data) == want, f"{what}: read 0x{addr:x} returned {bytes(data).hex()}, expected {want.hex()}"
        self.checked += len(data)


async def write_read(env, shadow, req, addr, data, **kwargs):
    response = await env.axi[req].write(addr, data, **kwargs)
    assert response.resp == 0, f"requestor {req}: BRESP {response.resp} at 0x{addr:x}"
    shadow.wrote(addr, data)
    response = await env.axi[req].read(addr, len(data), **kwargs)
    assert response.resp == 0, f"requestor {req}: RRESP {response.resp} at 0x{addr:x}"
    shadow.check(addr, response.data, f"requestor {req}")


class RandomTraffic:
    """Random reads and writes of one requestor over the channels, in its own address region"""

    def __init__(self, env, shadow, req, rng, count, channels=range(4), workers=4, write_rate=0.4,
                 lengths=(16, 64, 64, 128, 256)):
        self.env = env
        self.shadow = shadow
        self.req = req
        self.rng = rng
        self.count = count
        self.channels = list(channels)
        self.workers = workers
        self.write_rate = write_rate
        self.lengths = lengths
        self.issued = 0
        self.done = 0
        self.busy = set()

    async def worker(self, index):
        master = self.env.axi[self.req]
        while self.issued < self.count:
            self.issued += 1
            ch = self.rng.choice(self.channels)
            length = self.rng.choice(self.lengths)

            # Give each worker its own lines, so that no read races a write of another worker
            offset = (index * 64 + self.rng.randrange(64)) * 256
            addr = address(self.req, ch, offset)
            if self.rng.random() < self.write_rate:
                data = pattern(self.rng, length)
                response = await master.write(addr, data)
                assert response.resp == 0, f"requestor {self.req}: BRESP {response.resp}"
                self.shadow.wrote(addr, data)
            else:
                response = await master.read(addr, length)
                assert response.resp == 0, f"requestor {self.req}: RRESP {response.resp}"
                self.shadow.check(addr, response.data, f"requestor {self.req}")
            self.done += 1

    def start(self):
        self.tasks = [cocotb.start_soon(self.worker(index)) for index in range(self.workers)]
        return self

    async def join(self):
        for task in self.tasks:
            await task


async def run_random(env, shadow, count, seed, requestors=range(8), **kwargs):
    rng = random.Random(seed)
    traffic = [RandomTraffic(env, shadow, req, random.Random(rng.getrandbits(32)), count, **kwargs).start()
               for req in requestors]
    start = env.cycle
    for item in traffic:
        await item.join()
    env.log.info("random traffic of %d requestors x %d bursts took %d cycles", len(traffic), count,
                 env.cycle - start)
    return traffic


def print_latencies(env, title):
    env.log.info("%s: flow, flits, worst latency, bound, share of the bound", title)
    for flow, count, worst, bound in env.latency_table():
        env.log.info("  %2d %-12s %5d %5d %5s %5.1f%%", flow, MESH.flow_name(flow), count, worst, bound,
                     100.0 * worst / bound if bound else 0.0)


def burst_type(name):
    return {"FIXED": AxiBurstType.FIXED, "INCR": AxiBurstType.INCR, "WRAP": AxiBurstType.WRAP}[name]


async def settle(env, cycles=100):
    await ClockCycles(env.dut.clk, cycles)
