"""Bursts that AXI4 forbids, at the top level"""

import random

import cocotb
from cocotb.triggers import Event
from cocotbext.axi import AxiProt, AxiResp
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd

from env.address import INCR, WRAP
from tb_common import CommandLog, line_addr, pattern, setup

RESERVED = 3
BEAT_BYTES = 16
NO_ACCESS_DELAY = 2

# burst type, AxSIZE, beats; every one must end SLVERR without a DRAM access
FORBIDDEN = [
    ("reserved burst type", RESERVED, 4, 4),
    ("32-byte beats", INCR, 5, 2),
    ("128-byte beats", INCR, 7, 1),
    ("WRAP of 3 beats", WRAP, 4, 3),
    ("WRAP of 32 beats", WRAP, 4, 32),
]


class HandshakeLog:
    """Handshakes of one port, taken over from its scoreboard while forbidden bursts run"""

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

    handshakes = HandshakeLog(env, port)
    start = 4 * env.cycle
    problems = []
    for name, burst, size, beats in FORBIDDEN:
        env.log.info("%s: read and write, %d beats of size %d", name, beats, size)
        response = await raw_read(master, 3, addr, beats, size, burst)
        if response.resp != AxiResp.SLVERR:
            problems.append(f"{name}: read answered {response.resp}, expected SLVERR")
        response = await raw_write(master, 4, addr, size, burst, pattern(rng, beats * BEAT_BYTES))
        if response.resp != AxiResp.SLVERR:
            problems.append(f"{name}: write answered {response.resp}, expected SLVERR")
    handshakes.restore()

    env.log.info("checking every handshake against the specification")
    r_beats = handshakes.of("r")
    w_beats = handshakes.of("w")
    expected_beats = sum(beats for _, _, _, beats in FORBIDDEN)
    if len(r_beats) != expected_beats or len(w_beats) != expected_beats:
        problems.append(f"{len(r_beats)} R beats and {len(w_beats)} W beats, expected {expected_beats} of each")
    for cycle, (rid, rdata, rresp, _) in r_beats:
        if rresp != AxiResp.SLVERR or rdata or rid != 3:
            problems.append(f"cycle {cycle}: R beat rid {rid} rresp {rresp} rdata 0x{rdata:x}, expected rid 3, SLVERR, zero")
    firsts = [sum(beats for _, _, _, beats in FORBIDDEN[:index]) for index in range(len(FORBIDDEN))]
    first_beats = [r_beats[index] for index in firsts if index < len(r_beats)]
    for (ar_cycle, _), (r_cycle, _) in zip(handshakes.of("ar"), first_beats):
        if r_cycle < ar_cycle + NO_ACCESS_DELAY:
            problems.append(f"first R beat in cycle {r_cycle}, earlier than {NO_ACCESS_DELAY} cycles after the AR in {ar_cycle}")
    last_w = [cycle for cycle, fields in w_beats if fields[2]]
    for w_cycle, (b_cycle, (bid, bresp)) in zip(last_w, handshakes.of("b")):
        if bresp != AxiResp.SLVERR or bid != 4:
            problems.append(f"cycle {b_cycle}: B bid {bid} bresp {bresp}, expected bid 4 and SLVERR")
        if b_cycle < w_cycle + NO_ACCESS_DELAY:
            problems.append(f"B in cycle {b_cycle}, earlier than {NO_ACCESS_DELAY} cycles after the last W beat in {w_cycle}")
    columns = [clock for clock, command in log.commands if clock >= start and command["cmd"] in ("ACT", "RD", "WR", "PRE")]
    if columns:
        problems.append(f"{len(columns)} DRAM commands issued during the forbidden bursts, expected none")

    env.log.info("the port still serves a normal burst, and the line kept its data")
    response = await master.read(addr, 64)
    if response.resp != AxiResp.OKAY or response.data != data:
        problems.append("the line written before the forbidden bursts reads back wrong")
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
