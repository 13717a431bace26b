"""Bursts that AXI4 forbids, at the top level"""

import random

import cocotb
from cocotb.triggers import Event
from cocotbext.axi import AxiProt, AxiResp
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd

from env.address import FIXED, INCR, WRAP, capacity
from tb_common import CommandLog, line_addr, pattern, run_traffic, setup

RESERVED = 3
BEAT_BYTES = 16
NO_ACCESS_DELAY = 2

# burst type, AxSIZE, beats; each one ends SLVERR in range and DECERR out of range, without a DRAM access
FORBIDDEN = [
    ("reserved burst type", RESERVED, 4, 4),
    ("32-byte beats", INCR, 5, 2),
    ("128-byte beats", INCR, 7, 1),
    ("WRAP of 3 beats", WRAP, 4, 3),
    ("WRAP of 32 beats", WRAP, 4, 32),
]


class HandshakeLog:
    """Handshakes of one port, taken over from its scoreboard"""

    def __init__(self, env, port):
        self.monitor = env.monitors[port]
        self.saved = self.monitor.sink
        self.events = []
        self.monitor.sink = self.feed

    def feed(self, port, channel, cycle, fields):
        self.events.append((channel, cycle, fields))

    def of(self, channel):
        return [(cycle, fields) for name, cycle, fields in self.events if name == channel]

    def restore(self):
        self.monitor.sink = self.saved


class PortBeats:
    """Handshakes of one port, recorded next to its scoreboard"""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.events = []
        env.axi_listeners.append(self.feed)

    def feed(self, port, channel, cycle, fields):
        if port == self.port:
            self.events.append((channel, cycle, fields))

    def timed(self, channel, since=0):
        return [(cycle, fields) for name, cycle, fields in self.events if name == channel and cycle >= since]

    def stop(self):
        self.env.axi_listeners.remove(self.feed)


async def raw_read(master, arid, addr, beats, size, burst):
    """AR with any field values, answered through the master's own response tracking"""
    rif = master.read_if
    done = Event()
    ar = rif.ar_channel._transaction_obj()
    ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst = arid, addr, beats - 1, size, burst
    rif.in_flight_operations += 1
    rif._idle.clear()
    rif.active_id[arid] += 1
    rif.tag_context_manager.start_cmd(arid, AxiReadRespCmd(addr, beats << size, size, beats, AxiProt.NONSECURE, [beats], done))
    await rif.ar_channel.send(ar)
    await done.wait()
    return done.data


async def raw_write(master, awid, addr, size, burst, data):
    """AW with any field values and one W beat per 16 bytes of data, full strobes"""
    wif = master.write_if
    beats = len(data) // BEAT_BYTES
    done = Event()
    aw = wif.aw_channel._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, addr, beats - 1, size, burst
    wif.in_flight_operations += 1
    wif._idle.clear()
    wif.active_id[awid] += 1
    wif.tag_context_manager.start_cmd(awid, AxiWriteRespCmd(addr, beats << size, size, beats, AxiProt.NONSECURE, [beats], done))
    await wif.aw_channel.send(aw)
    for beat in range(beats):
        w = wif.w_channel._transaction_obj()
        w.wdata = int.from_bytes(data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)], "little")
        w.wstrb = 0xFFFF
        w.wlast = int(beat == beats - 1)
        await wif.w_channel.send(w)
    await done.wait()
    return done.data


def check_error_answers(handshakes, log, start_cycle, rid, bid, resp, beats, bursts=None):
    """Problems with the error answers of bursts since start_cycle and with any DRAM access they made.

    The B responses are counted only when bursts is given.
    """
    w_beats = handshakes.timed("w", start_cycle)
    r_beats = handshakes.timed("r", start_cycle)
    b_responses = handshakes.timed("b", start_cycle)
    problems = []

    # Count the handshakes
    if bursts is None:
        if len(r_beats) != beats or len(w_beats) != beats:
            problems.append(f"{len(r_beats)} R beats and {len(w_beats)} W beats, expected {beats} of each")
    elif len(r_beats) != beats or len(w_beats) != beats or len(b_responses) != bursts:
        problems.append(f"{len(r_beats)} R beats, {len(w_beats)} W beats and {len(b_responses)} B responses, "
                        f"expected {beats}, {beats} and {bursts}")

    # Check the ID, response and data of every answer
    bad_r = [(cycle, fields) for cycle, fields in r_beats if fields[0] != rid or fields[1] or fields[2] != resp]
    if bad_r:
        listing = "; ".join(f"cycle {cycle} rid {seen_rid} rresp {rresp} rdata 0x{rdata:x}"
                            for cycle, (seen_rid, rdata, rresp, _) in bad_r)
        problems.append(f"{len(bad_r)} R beats not rid {rid}, {resp.name} and zero data: {listing}")
    bad_b = [(cycle, fields) for cycle, fields in b_responses if fields != [bid, resp]]
    if bad_b:
        listing = "; ".join(f"cycle {cycle} bid {seen_bid} bresp {bresp}" for cycle, (seen_bid, bresp) in bad_b)
        problems.append(f"{len(bad_b)} B responses not bid {bid} and {resp.name}: {listing}")

    # Check that no DRAM access was made
    commands = [(clock, command["cmd"]) for clock, command in log.commands
                if clock >= 4 * start_cycle and command["cmd"] in ("ACT", "RD", "WR", "PRE")]
    if commands:
        problems.append(f"{len(commands)} DRAM commands during the bursts, expected none, first {commands[:4]}")
    return problems


@cocotb.test()
async def test_forbidden_bursts(dut):
    """Reserved burst type, beats wider than the data bus and WRAP lengths other than 2, 4, 8 and 16."""
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(301)
    port = 1
    master = env.axi[port]
    log = CommandLog(env)
    addr = line_addr(env, port, 0, row=12, col=8)
    data = pattern(rng, 64)
    assert (await master.write(addr, data)).resp == AxiResp.OKAY

    handshakes = PortBeats(env, port)
    start_cycle = env.cycle
    problems = []
    for name, burst, size, beats in FORBIDDEN:
        env.log.info("%s: read and write, %d beats of size %d", name, beats, size)
        response = await raw_read(master, 3, addr, beats, size, burst)
        if response.resp != AxiResp.SLVERR:
            problems.append(f"{name}: read answered {response.resp}, expected SLVERR")
        response = await raw_write(master, 4, addr, size, burst, pattern(rng, beats * BEAT_BYTES))
        if response.resp != AxiResp.SLVERR:
            problems.append(f"{name}: write answered {response.resp}, expected SLVERR")
    handshakes.stop()

    env.log.info("checking every handshake against the specification")
    expected_beats = sum(beats for _, _, _, beats in FORBIDDEN)
    problems += check_error_answers(handshakes, log, start_cycle, 3, 4, AxiResp.SLVERR, expected_beats)
    r_beats = handshakes.timed("r")
    w_beats = handshakes.timed("w")
    firsts = [sum(beats for _, _, _, beats in FORBIDDEN[:index]) for index in range(len(FORBIDDEN))]
    first_beats = [r_beats[index] for index in firsts if index < len(r_beats)]
    for (ar_cycle, _), (r_cycle, _) in zip(handshakes.timed("ar"), first_beats):
        if r_cycle < ar_cycle + NO_ACCESS_DELAY:
            problems.append(f"first R beat in cycle {r_cycle}, earlier than {NO_ACCESS_DELAY} cycles after the AR in {ar_cycle}")
    last_w = [cycle for cycle, fields in w_beats if fields[2]]
    for w_cycle, (b_cycle, _) in zip(last_w, handshakes.timed("b")):
        if b_cycle < w_cycle + NO_ACCESS_DELAY:
            problems.append(f"B in cycle {b_cycle}, earlier than {NO_ACCESS_DELAY} cycles after the last W beat in {w_cycle}")

    env.log.info("the port still serves a normal burst, and the line kept its data")
    response = await master.read(addr, 64)
    if response.resp != AxiResp.OKAY or response.data != data:
        problems.append("the line written before the forbidden bursts reads back wrong")
    assert not problems, "\n".join(problems)
    await env.final_checks()


async def check_out_of_range(env, port, cases):
    """Write and read every (name, burst type, AxSIZE, beats) case from starts beyond the capacity; return the problems"""
    master = env.axi[port]
    rng = random.Random(port)
    log = CommandLog(env)
    top = capacity(env.part[port])
    starts = (top, top + 0x1230, (1 << 33) - 256)
    handshakes = PortBeats(env, port)
    start_cycle = env.cycle
    problems = []

    for addr in starts:
        for name, burst, size, beats in cases:
            env.log.info("%s at 0x%x: write and read, expected DECERR", name, addr)
            response = await raw_write(master, 9, addr, size, burst, pattern(rng, beats * BEAT_BYTES))
            if response.resp != AxiResp.DECERR:
                problems.append(f"{name} at 0x{addr:x}: write answered {response.resp}, expected DECERR")
            response = await raw_read(master, 10, addr, beats, size, burst)
            if response.resp != AxiResp.DECERR:
                problems.append(f"{name} at 0x{addr:x}: read answered {response.resp}, expected DECERR")
    handshakes.stop()

    # Check every handshake of the bursts
    total = len(starts) * sum(beats for _, _, _, beats in cases)
    problems += check_error_answers(handshakes, log, start_cycle, 10, 9, AxiResp.DECERR, total, len(starts) * len(cases))
    return problems


@cocotb.test()
async def test_fixed_out_of_range(dut):
    """A FIXED burst from a start beyond the capacity ends DECERR, which takes precedence over SLVERR."""
    env = await setup(dut, "ddr4_2933_jedec")
    problems = await check_out_of_range(env, 2, [("FIXED of 4 beats", FIXED, 4, 4), ("narrow FIXED of 1 beat", FIXED, 0, 1)])
    assert not problems, "\n".join(problems)
    await env.final_checks()


@cocotb.test()
async def test_forbidden_bursts_out_of_range(dut):
    """Reserved burst type, wide beats and WRAP of other lengths from a start beyond the capacity end DECERR."""
    env = await setup(dut, "ddr4_2933_jedec")
    problems = await check_out_of_range(env, 3, FORBIDDEN)
    assert not problems, "\n".join(problems)
    await env.final_checks()


@cocotb.test()
async def test_incr_crossing_4k(dut):
    """An INCR burst that crosses a 4 KB boundary wraps its beats inside its own page."""
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(302)
    port = 6
    master = env.axi[port]
    page = line_addr(env, port, 1, row=33, col=0)
    start = page + 4096 - 32
    next_page = page + 4096
    before = (await master.read(next_page, 64)).data

    env.log.info("write 4 beats from 0x%x, the last two wrap to the start of the page", start)
    handshakes = HandshakeLog(env, port)
    data = pattern(rng, 64)
    response = await raw_write(master, 5, start, 4, INCR, data)
    problems = []
    if response.resp != AxiResp.OKAY:
        problems.append(f"crossing write answered {response.resp}, expected OKAY")

    env.log.info("read the wrapped bytes back with bursts inside the page")
    tail = await master.read(start, 32)
    head = await master.read(page, 32)
    after = await master.read(next_page, 64)
    crossing = await raw_read(master, 6, start, 4, 4, INCR)
    handshakes.restore()
    env.sb[port].forget()

    if tail.data != data[:32] or head.data != data[32:]:
        problems.append("the beats past the boundary did not land at the start of the page")
    if after.data != before:
        problems.append("the burst wrote into the next page")
    if crossing.resp != AxiResp.OKAY or crossing.data != data:
        problems.append(f"crossing read answered {crossing.resp} with other data than written")
    assert not problems, "\n".join(problems)
    await env.final_checks()


async def check_revisits(env, port, page, cases):
    """Write and read every (start offset, beats) case as one INCR burst of 16-byte beats; return the problems"""
    master = env.axi[port]
    rng = random.Random(page)
    log = CommandLog(env)
    beats_log = PortBeats(env, port)
    problems = []
    start_cycle = env.cycle

    for offset, beats in cases:
        env.log.info("write of %d beats from page offset 0x%x, expected SLVERR without a DRAM access", beats, offset)
        response = await raw_write(master, 7, page + offset, 4, INCR, pattern(rng, beats * BEAT_BYTES))
        if response.resp != AxiResp.SLVERR:
            problems.append(f"write of {beats} beats at offset 0x{offset:x} answered {response.resp}, expected SLVERR")

        env.log.info("read of %d beats from page offset 0x%x, expected SLVERR and zero data", beats, offset)
        response = await raw_read(master, 8, page + offset, beats, 4, INCR)
        if response.resp != AxiResp.SLVERR or any(response.data):
            problems.append(f"read of {beats} beats at offset 0x{offset:x} answered {response.resp}, "
                            f"{sum(1 for byte in response.data if byte)} nonzero bytes, expected SLVERR and zero data")

    # Check every handshake of the bursts
    total = sum(beats for _, beats in cases)
    problems += check_error_answers(beats_log, log, start_cycle, 8, 7, AxiResp.SLVERR, total, len(cases))
    beats_log.stop()
    return problems


async def carry_on(env, port, page, rng, before):
    """Normal traffic on the port after the bursts, the page contents, and a drain"""
    master = env.axi[port]
    problems = []

    env.log.info("the page still holds the data written before the bursts")
    response = await master.read(page, 4096)
    if response.resp != AxiResp.OKAY or response.data != before:
        problems.append(f"page read answered {response.resp}, data changed: {response.data != before}")

    env.log.info("normal writes and reads on the same port")
    for offset in (0x10, 0x7C0, 0xF80):
        data = pattern(rng, 128)
        if (await master.write(page + offset, data)).resp != AxiResp.OKAY:
            problems.append(f"write at page offset 0x{offset:x} not OKAY")
        response = await master.read(page + offset, 128)
        if response.resp != AxiResp.OKAY or response.data != data:
            problems.append(f"read back at page offset 0x{offset:x} answered {response.resp} or differs")
    traffic = await run_traffic(env, [port], 24, rng.getrandbits(32), 40_000, write_rate=0.4)
    if set(traffic[0].responses) != {AxiResp.OKAY}:
        problems.append(f"traffic responses {traffic[0].responses}, expected only OKAY")

    env.log.info("drain with CTRL.DRAIN_REQ until STATUS.DRAINED")
    await env.drain()
    await env.undrain()
    response = await master.read(page, 64)
    if response.resp != AxiResp.OKAY:
        problems.append(f"read after the drain answered {response.resp}")
    return problems


async def run_revisits(dut, seed, bank, row, cases):
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(seed)
    port = 4
    page = line_addr(env, port, bank, row=row, col=0)
    before = pattern(rng, 4096)
    assert (await env.axi[port].write(page, before)).resp == AxiResp.OKAY

    problems = await check_revisits(env, port, page, cases)
    problems += await carry_on(env, port, page, rng, before)
    assert not problems, "\n".join(problems)
    await env.final_checks()


@cocotb.test()
async def test_incr_page_revisit(dut):
    """A 256-beat INCR burst of 16-byte beats with bit 4 or 5 of its start set is answered like a FIXED burst."""
    await run_revisits(dut, 303, 0, 17, [(0x10, 256), (0x2C, 256), (0x3F, 256)])


@cocotb.test()
async def test_incr_page_revisit_short(dut):
    """INCR bursts of 254 and 255 beats of 16 bytes whose wrapped beats reach their first line again."""
    await run_revisits(dut, 304, 1, 18, [(0x20, 255), (0x30, 255), (0x30, 254)])
