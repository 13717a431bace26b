"""Unit tests of the memory NI with its inject and eject units."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import ni_mem_model as nm
from ni_mem_env import RAM_SIZE, NiMemEnv

PAGE = 4096


def base(req):
    return req * 0x10000


async def setup(dut, seed=1):
    env = NiMemEnv(dut, seed=seed)
    await env.start()
    env.watchdog = 400000
    return env


@cocotb.test()
async def test_every_connection(dut):
    """A write and a read back on every connection."""
    env = await setup(dut)
    for req in range(nm.NUM_REQ):
        env.write(req, base(req), 4, wid=req, cache=req & 0xF, prot=req & 7, qos=req)
    await env.drain()
    for req in range(nm.NUM_REQ):
        env.read(req, base(req), 4, rid=req + 8, cache=req & 0xF, prot=req & 7, qos=req)
    await env.drain()
    env.log.info("every connection: %d reads and %d writes done",
                 len(env.model.read_done), len(env.model.write_done))
    assert len(env.model.read_done) == nm.NUM_REQ and len(env.model.write_done) == nm.NUM_REQ
    env.check()


@cocotb.test()
async def test_burst_lengths(dut):
    """Writes and reads of every INCR length from 1 to 256 beats."""
    env = await setup(dut, seed=2)
    for length in range(1, 257):
        req = (length - 1) % nm.NUM_REQ
        env.write(req, (length - 1) * PAGE, length, wid=length % 64)
    await env.drain(limit=400000)
    env.log.info("burst lengths: writes done after cycle %d", env.cycle)
    for length in range(1, 257):
        req = (length - 1) % nm.NUM_REQ
        env.read(req, (length - 1) * PAGE, length, rid=(length + 7) % 64)
    await env.drain(limit=400000)
    env.log.info("burst lengths: reads done after cycle %d", env.cycle)
    assert len(env.model.read_done) == 256 and len(env.model.write_done) == 256
    assert env.model.stats["rready_low"] > 0, "no R beat met a full R queue"
    env.check()


@cocotb.test()
async def test_w_before_aw(dut):
    """W flits that reach the memory NI before their AW."""
    env = await setup(dut, seed=3)
    for req in range(nm.NUM_REQ):
        for index, length in enumerate((1, 3, 4, 5, 16)):
            env.write(req, base(req) + index * PAGE, length, wid=index, w_first=True)
        await env.cycles(3)
    await env.drain()
    for req in range(nm.NUM_REQ):
        for index, length in enumerate((1, 3, 4, 5, 16)):
            env.read(req, base(req) + index * PAGE, length, rid=index)
    await env.drain()
    assert len(env.model.write_done) == 5 * nm.NUM_REQ
    env.check()


def traffic(env, rounds, skip=None):
    for round_index in range(rounds):
        for req in range(nm.NUM_REQ):
            if req == skip:
                continue
            address = base(req) + (round_index % 8) * PAGE
            env.write(req, address, 8 + round_index % 9, wid=round_index % 4, strobe_all=True)
            env.read(req, address + PAGE // 2, 4 + round_index % 13, rid=4 + round_index % 4)


@cocotb.test()
async def test_held_master_isolation(dut):
    """Master 3 holds ARREADY, WREADY and RVALID low for 4000 cycles. The
    other connections' flits and AXI handshakes keep the timing of a run
    without the hold."""
    held = 3
    hold_cycles = 4000
    env = NiMemEnv(dut, seed=4)
    env.random.seed(4)
    env.on_release = lambda: traffic(env, 12)
    await env.start()
    env.watchdog = 400000
    await env.drain()
    free_flits = list(env.model.flits_sent)
    free_axi = list(env.model.axi_issues)
    env.check()

    # same traffic after a reset, with the hold
    env.model.flits_sent.clear()
    env.model.axi_issues.clear()
    env.shadow = [dict() for _ in range(nm.NUM_REQ)]
    env.random.seed(4)
    ram = env.rams[held]
    ram.read_if.ar_channel.pause = True
    ram.write_if.w_channel.pause = True
    ram.read_if.r_channel.pause = True
    env.on_release = lambda: traffic(env, 12)
    env.reset(3)
    await env.cycles(hold_cycles)
    ram.read_if.ar_channel.pause = False
    ram.write_if.w_channel.pause = False
    ram.read_if.r_channel.pause = False
    await env.drain()

    def others(flits):
        keep = []
        for cycle, value in flits:
            fields = nm.unpack_flit(value)
            held_xy = nm.node_xy(nm.req_node(held))
            if (fields["dst_x"], fields["dst_y"]) != held_xy:
                keep.append((cycle, value))
        return keep

    held_flits = others(env.model.flits_sent)
    expected_flits = others(free_flits)
    env.log.info("isolation: %d flits of other connections compared", len(expected_flits))
    assert len(held_flits) == len(expected_flits), (
        f"{len(held_flits)} flits of other connections with the hold, {len(expected_flits)} without")
    for (got_cycle, got), (want_cycle, want) in zip(held_flits, expected_flits):
        assert got_cycle == want_cycle and got == want, (
            f"flit at slot cycle {got_cycle} {nm.describe_flit(got)}, without the hold "
            f"{want_cycle} {nm.describe_flit(want)}")
    held_axi = [event for event in env.model.axi_issues if event[1] != held]
    expected_axi = [event for event in free_axi if event[1] != held]
    assert held_axi == expected_axi, "AXI handshakes of other masters moved"
    held_events = [event for event in env.model.axi_issues if event[1] == held]
    first_read = min(event[0] for event in held_events if event[2] == "R")
    env.log.info("isolation: first R beat of the held master in cycle %d", first_read)
    assert first_read > hold_cycles - 10
    env.check()


@cocotb.test()
async def test_slow_requestor_ports(dut):
    """Requestors 2 and 6 hold every R flit and B for 40 cycles at their
    ports, so the memory NI's R and B heads wait for credits and its R and
    B queues fill."""
    env = await setup(dut, seed=9)
    for req in (2, 6):
        env.model.conn[req].port_hold = 40
    for round_index in range(24):
        for req in range(nm.NUM_REQ):
            env.write(req, base(req) + round_index * PAGE, 1, wid=round_index % 8)
    await env.drain()
    for round_index in range(24):
        for req in range(nm.NUM_REQ):
            env.read(req, base(req) + round_index * PAGE, 8, rid=round_index % 8)
    await env.drain()
    stats = env.model.stats
    assert stats["credit_wait"] > 0, "no response head waited for a credit"
    assert stats["bready_low"] > 0, "no B met a full B queue"
    assert stats["rready_low"] > 0, "no R beat met a full R queue"
    env.check()


@cocotb.test()
async def test_error_responses(dut):
    """SLVERR from the controller reaches the flits unchanged, per R beat and on B."""
    env = await setup(dut, seed=5)
    write_errors = 0
    for req in range(nm.NUM_REQ):
        # past the end of the memory, and straddling it
        write_errors += env.write(req, RAM_SIZE + req * PAGE, 4, wid=1) == nm.SLVERR
        write_errors += env.write(req, RAM_SIZE - 2 * 16, 4, wid=2) == nm.SLVERR
    await env.drain()
    read_errors = 0
    read_okay = 0
    for req in range(nm.NUM_REQ):
        for expect in (env.read(req, RAM_SIZE + req * PAGE, 6, rid=3),
                       env.read(req, RAM_SIZE - 3 * 16, 8, rid=4)):
            read_errors += sum(1 for _data, resp in expect if resp == nm.SLVERR)
            read_okay += sum(1 for _data, resp in expect if resp == nm.OKAY)
    await env.drain()
    env.log.info("errors: %d SLVERR writes, %d SLVERR and %d OKAY read beats",
                 write_errors, read_errors, read_okay)
    assert write_errors == 2 * nm.NUM_REQ and read_errors == 11 * nm.NUM_REQ and read_okay
    assert len(env.model.read_done) == 2 * nm.NUM_REQ
    env.check()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with traffic on every connection, then a read and a write from
    the first cycle after the reset."""
    env = await setup(dut, seed=6)
    traffic(env, 12)
    await env.cycles(400)
    busy = env.busy()
    env.reset(3)

    def first_accesses():
        for req in range(nm.NUM_REQ):
            env.shadow[req].clear()
            env.write(req, base(req) + 0x8000, 5, wid=7)
            env.read(req, base(req) + 0xC000, 3, rid=9)

    env.on_release = first_accesses
    await env.cycles(4)
    await env.drain()
    assert busy, "traffic was not in flight when the reset came"
    assert len(env.model.write_done) >= nm.NUM_REQ
    for req in range(nm.NUM_REQ):
        env.read(req, base(req) + 0x8000, 5, rid=10)
    await env.drain()
    env.check()


@cocotb.test()
async def test_random_traffic(dut):
    """Random bursts on every connection with random ready and valid pauses."""
    env = await setup(dut, seed=7)
    rng = env.random

    def pauses(ratio):
        while True:
            yield rng.random() < ratio

    for ram in env.rams:
        ram.write_if.aw_channel.set_pause_generator(pauses(0.3))
        ram.write_if.w_channel.set_pause_generator(pauses(0.3))
        ram.write_if.b_channel.set_pause_generator(pauses(0.2))
        ram.read_if.ar_channel.set_pause_generator(pauses(0.3))
        ram.read_if.r_channel.set_pause_generator(pauses(0.2))
    # A read goes only to pages whose writes have had their B, because the
    # NoC keeps no order between a connection's reads and writes.
    written = [[] for _ in range(nm.NUM_REQ)]
    done = [[] for _ in range(nm.NUM_REQ)]
    for step in range(300):
        req = rng.randrange(nm.NUM_REQ)
        length = rng.choice((1, 2, 3, 4, 5, 7, 8, 12, 16, 31, 64))
        page = rng.randrange(16)
        address = base(req) + page * PAGE
        if page in done[req] and rng.random() < 0.5:
            env.read(req, address, length, rid=rng.randrange(64))
        elif page not in written[req]:
            written[req].append(page)
            env.write(req, address, length, wid=rng.randrange(64), qos=rng.randrange(16))
        if step % 40 == 39:
            await env.drain()
            done = [list(pages) for pages in written]
    await env.drain()
    for req in range(nm.NUM_REQ):
        for page in written[req]:
            env.read(req, base(req) + page * PAGE, 16, rid=page)
    await env.drain()
    env.log.info("random: %d reads, %d writes", len(env.model.read_done), len(env.model.write_done))
    env.check()


async def interleaved_slave(dut, index, bursts, beats_each):
    """AR and R channels of one master, returning the beats of several
    accepted bursts of different IDs in turn, as AXI4 allows."""
    master = dut.g_mst[index]
    master.axi_rvalid.value = 0
    master.axi_arready.value = 1
    accepted = []
    while len(accepted) < bursts:
        await ReadOnly()
        if int(master.axi_arvalid.value):
            accepted.append(int(master.axi_arid.value))
        await RisingEdge(dut.clk)
    master.axi_arready.value = 0
    for beat in range(beats_each):
        for rid in accepted:
            master.axi_rvalid.value = 1
            master.axi_rid.value = rid
            master.axi_rdata.value = (rid << 8) | beat
            master.axi_rresp.value = nm.OKAY
            master.axi_rlast.value = int(beat == beats_each - 1)
            while True:
                await ReadOnly()
                taken = int(master.axi_rready.value)
                await RisingEdge(dut.clk)
                if taken:
                    break
    master.axi_rvalid.value = 0


@cocotb.test()
async def test_rid_change_closes_flit(dut):
    """Read data of two IDs interleaved beat by beat on one master: every
    change of RID closes the flit."""
    index = 5
    env = NiMemEnv(dut, seed=8, own_read=(index,))
    dut.g_mst[index].axi_arready.value = 0
    dut.g_mst[index].axi_rvalid.value = 0
    await env.start()
    env.watchdog = 20000
    cocotb.start_soon(interleaved_slave(dut, index, 2, 3))
    env.read(index, base(index), 3, rid=1, expect=[((1 << 8) | beat, nm.OKAY) for beat in range(3)])
    env.read(index, base(index) + PAGE, 3, rid=2,
             expect=[((2 << 8) | beat, nm.OKAY) for beat in range(3)])
    await env.drain(limit=5000)
    flits = [nm.unpack_flit(value) for _cycle, value in env.model.flits_sent]
    counts = [(nm.unpack_rdata(flit["payload"])[0], len(nm.unpack_rdata(flit["payload"])[1]))
              for flit in flits if flit["kind"] == nm.KIND_R]
    env.log.info("interleaved R flits (id, beats): %s", counts)
    assert counts == [(1, 1), (2, 1)] * 3, f"R flits {counts}"
    env.check()
