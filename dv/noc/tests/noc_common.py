"""Shared pieces of the NoC top-level tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType

from noc.env import schedules
from noc.env.noc_env import (CTRL_IE_CHECK, CTRL_IE_VIOL, CTRL_MON_EN, CTRL_RUN, ERR_CHECK, REG, STATUS_CHECK_BUSY,
                             STATUS_IDLE, STATUS_RUNNING, NocEnv, mesh_of)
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
    env = NocEnv(dut, schedules.reset_schedule(mesh_of(dut)), seed=seed, max_cycles=max_cycles, **kwargs)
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

    def place(self, byte):
        # Key by the decoded channel and controller address, because two addresses share a byte where the mesh
        # has fewer channels than the field names
        model = self.env.model
        return model.channel(byte), model.ctrl_addr(byte)

    def wrote(self, addr, data):
        for index, value in enumerate(data):
            self.bytes[self.place(addr + index)] = value

    def expect(self, addr, length):
        env = self.env
        out = bytearray()
        for index in range(length):
            place = self.place(addr + index)
            if place in self.bytes:
                out.append(self.bytes[place])
                continue
            ch, ctrl = place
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


async def run0_write_during_walk(env, ch, offset=0x40):
    """Start with an AR of requestor 0 waiting and a CTRL write of RUN 0 inside the walk, which must not cancel it"""
    master = env.axi[0]
    shadow = Shadow(env)
    addr = address(0, ch, offset)
    fields = CTRL_IE_VIOL | CTRL_IE_CHECK | CTRL_MON_EN

    # Stop and wait for idle
    await env.stop()
    await env.wait_status(STATUS_IDLE, STATUS_IDLE)
    status = await env.read_reg(REG["STATUS"])
    assert status == STATUS_IDLE, f"STATUS 0x{status:x} after the stop, expected 0x{STATUS_IDLE:x} (stopped and idle)"

    # Note requestor 0's AR valid and ready and the slot counters
    seen = {}

    def watch(cycle, obs):
        if "handshake" in seen or not obs.req_valid["ar"] & 1:
            return
        seen.setdefault("valid", cycle)
        if obs.req_ready["ar"] & 1:
            seen["handshake"] = cycle
            seen["slots"] = list(obs.slots)

    env.cycle_listeners.append(watch)

    # Start, present the AR, then write the other fields with RUN 0
    first, last = await env.write_start()
    period = env.start_schedule[0].period
    earliest, latest = env.walk_end
    env.log.info("start written in cycles %d to %d, period %d, walk of %d cycles ends in cycle %d to %d", first, last,
                 period, env.walk_cycles(period), earliest, latest)
    read = cocotb.start_soon(master.read(addr, LINE, arid=2))
    await env.write_ctrl(fields)
    second = env.apb.window
    assert env.walk_end is not None and second[1] <= earliest, (
        f"CTRL write 0x{fields:x} in cycles {second[0]} to {second[1]} does not land inside the walk ending in "
        f"{earliest} to {latest}")

    # Read CTRL and STATUS until both show the NoC running, or well past T0
    reads = []
    limit = latest + 4 + 200
    ctrl = status = 0
    while env.cycle < limit and not (ctrl & CTRL_RUN and status & STATUS_RUNNING):
        ctrl = await env.read_reg(REG["CTRL"])
        reads.append(("CTRL", ctrl) + env.apb.window)
        status = await env.read_reg(REG["STATUS"])
        reads.append(("STATUS", status) + env.apb.window)
    err = await env.read_reg(REG["ERR"])
    assert not err & ERR_CHECK, f"ERR 0x{err:x}: the start was refused"
    assert ctrl & CTRL_RUN and status & STATUS_RUNNING, (
        f"RUN never set: CTRL reads 0x{ctrl:x} and STATUS 0x{status:x} in cycle {env.cycle}, {env.cycle - latest} "
        f"cycles after the walk's latest end, and requestor 0's AR was "
        f"{'accepted in cycle %d' % seen['handshake'] if 'handshake' in seen else 'never accepted'}")

    # The AR waits with its ready low until the ports open in T0
    await env.wait_for(lambda: "handshake" in seen, 200, "handshake of requestor 0's AR")
    t0 = seen["handshake"]
    env.log.info("AR presented in cycle %d, accepted in cycle %d, slot counters %s there, restart seen in cycle %s",
                 seen["valid"], t0, seen["slots"], env.restart_cycle)
    assert earliest + 4 <= t0 <= latest + 4, (
        f"AR accepted in cycle {t0}, outside T0 = E + 4 = {earliest + 4} to {latest + 4}")
    assert seen["valid"] < t0, f"AR first presented in cycle {seen['valid']}, not before T0 = {t0}"
    assert seen["slots"] == [0] * env.mesh.num_node, f"slot counters {seen['slots']} in T0 = {t0}, expected 0"
    assert env.restart_cycle in (None, t0), f"slot counters restarted in cycle {env.restart_cycle}, T0 = {t0}"

    # RUN and RUNNING read 0 in the walk and 1 from E + 1, the other fields are the second write's
    walk_end = t0 - 4
    inside = after = 0
    for name, value, low, high in reads:
        if high <= walk_end:
            inside += 1
            want = fields if name == "CTRL" else STATUS_CHECK_BUSY
            mask = 0xFFFFFFFF if name == "CTRL" else STATUS_RUNNING | STATUS_CHECK_BUSY
        elif low > walk_end:
            after += 1
            want = fields | CTRL_RUN if name == "CTRL" else STATUS_RUNNING
            mask = 0xFFFFFFFF if name == "CTRL" else STATUS_RUNNING | STATUS_CHECK_BUSY
        else:
            continue
        assert value & mask == want, (
            f"{name} read in cycles {low} to {high} returned 0x{value:x}, expected 0x{want:x} in bits 0x{mask:x} "
            f"(E = {walk_end})")
    env.log.info("%d reads inside the walk and %d from E + 1 = %d matched", inside, after, walk_end + 1)
    assert inside and after, f"{inside} reads inside the walk and {after} after it, the test needs both"
    env.cycle_listeners.remove(watch)
    env.take_schedule()
    env.start_window = False
    env.walk_end = None

    # The AR completes with its data
    response = await read
    assert response.resp == 0, f"RRESP {response.resp} for the AR accepted in T0"
    shadow.check(addr, response.data, "read accepted in T0")
    ctrl = await env.read_reg(REG["CTRL"])
    assert ctrl == fields | CTRL_RUN, f"CTRL 0x{ctrl:x} while running, expected 0x{fields | CTRL_RUN:x}"

    # A RUN 0 write after the walk stops the NoC, and an AW waits
    await env.write_ctrl(fields)
    ctrl = await env.read_reg(REG["CTRL"])
    status = await env.read_reg(REG["STATUS"])
    assert ctrl == fields, f"CTRL 0x{ctrl:x} after the stop, expected 0x{fields:x}"
    assert not status & STATUS_RUNNING, f"STATUS 0x{status:x} after the stop, RUNNING still set"
    data = pattern(random.Random(ch), LINE)
    write_addr = address(0, ch, offset + 0x400)
    write = cocotb.start_soon(master.write(write_addr, data, awid=3))
    await ClockCycles(env.dut.clk, 200)
    assert not write.done(), "an AW was accepted while stopped"
    await env.wait_status(STATUS_IDLE, STATUS_IDLE)

    # Restart, and the waiting write completes
    await env.run()
    response = await write
    assert response.resp == 0, f"BRESP {response.resp} after the restart"
    shadow.wrote(write_addr, data)
    back = await master.read(write_addr, LINE, arid=3)
    shadow.check(write_addr, back.data, "write after the restart")
    await env.final_checks()
