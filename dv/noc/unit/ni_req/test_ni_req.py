"""Unit tests of the requestor NI against ni_req_model."""

import logging

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiMaster

import ni_req_model as model
from env.address import beat_addresses
from ni_req_env import CHAN_POS, NiReqEnv, RawMaster

FIXED, INCR, WRAP = 0, 1, 2


def chan_addr(ch, offset, pos=CHAN_POS):
    """Byte address of the requestor space that reaches channel ch."""
    low = offset & ((1 << pos) - 1)
    high = offset >> pos
    return (high << (pos + 2)) | (ch << pos) | low


async def setup(dut, seed=1):
    env = NiReqEnv(dut, seed)
    env.idle_master()
    await env.start_clock()
    await env.reset()
    await RisingEdge(dut.clk)
    return env


def axi_master(env):
    master = AxiMaster(AxiBus.from_prefix(env.dut, "s_axi"), env.dut.clk, env.dut.rst_n,
                       reset_active_level=False)
    master.write_if.log.setLevel(logging.WARNING)
    master.read_if.log.setLevel(logging.WARNING)
    return master


def expect_beats(env, addr, length, size, burst):
    beats = []
    for beat in beat_addresses(addr, length, size, burst):
        line = beat & ~15
        beats.append(int.from_bytes(env.expect_bytes(line, 16), "little"))
    return beats


async def finish(env):
    await env.drain()
    env.check()
    print(f"ni_req: {len(env.handshakes)} handshakes, {env.cycle} cycles, no mismatch", flush=True)


@cocotb.test()
async def test_read_write_each_channel(dut):
    env = await setup(dut)
    master = axi_master(env)
    for ch in range(4):
        addr = chan_addr(ch, 0x1000 * ch + 0x240)
        data = bytes(env.rng.randrange(256) for _ in range(64))
        print(f"ni_req: channel {ch} write and read at {addr:#x}", flush=True)
        await master.write(addr, data, awid=ch)
        result = await master.read(addr, 64, arid=ch + 8)
        assert result.data == data, f"channel {ch}: read data differs from written data"
        fresh = chan_addr(ch, 0x3000)
        result = await master.read(fresh, 32, arid=ch)
        assert result.data == env.expect_bytes(fresh, 32), f"channel {ch}: unwritten data differs"
    for ch in range(4):
        assert any(entry[1] == ch for entry in env.far.requests), f"no request reached channel {ch}"
    await finish(env)


@cocotb.test()
async def test_burst_types_and_sizes(dut):
    env = await setup(dut)
    raw = RawMaster(env)
    dut.s_axi_rready.value = 1
    dut.s_axi_bready.value = 1
    cases = []
    for size in range(5):
        for length in (1, 2, 3, 4, 5, 8, 9):
            cases.append((INCR, size, length))
        cases.append((FIXED, size, 3))
        for length in (2, 4, 8, 16):
            cases.append((WRAP, size, length))
    cases.append((INCR, 4, 256))
    for index, (burst, size, length) in enumerate(cases):
        ch = index % 4
        nbytes = 1 << size
        offset = 0x100 + (index * 0x40) % 0xC00
        addr = chan_addr(ch, (offset // nbytes) * nbytes + (nbytes if burst != WRAP else 0))
        if burst == INCR and length == 256:
            addr = chan_addr(ch, 0)
        beats = []
        for _ in range(length):
            beats.append((env.rng.getrandbits(128), env.rng.getrandbits(16)))
        resp = await raw.write(index % 64, addr, beats, size, burst)
        assert resp == 0, f"case {index}: BRESP {resp}"
        # build the expected memory from the write, in the requestor space
        expected = {}
        for beat_addr, (data, strb) in zip(beat_addresses(addr, length, size, burst), beats):
            line = beat_addr & ~15
            for lane in range(16):
                if (strb >> lane) & 1:
                    expected[line + lane] = (data >> (8 * lane)) & 0xFF
        for byte_addr, value in expected.items():
            got = env.expect_bytes(byte_addr, 1)[0]
            assert got == value, f"case {index}: byte {byte_addr:#x} is {got:#x}, written {value:#x}"
        result = await raw.read((index + 17) % 64, addr, length, size, burst)
        want = expect_beats(env, addr, length, size, burst)
        assert [data for data, _ in result] == want, f"case {index} burst {burst} size {size} length {length}: read beats differ"
        assert all(resp == 0 for _, resp in result)
    print(f"ni_req: {len(cases)} burst shapes written and read", flush=True)
    await finish(env)


@cocotb.test()
async def test_w_before_aw(dut):
    env = await setup(dut)
    master = axi_master(env)
    master.write_if.aw_channel.pause = True
    addr = chan_addr(2, 0x500)
    data = bytes(range(80))
    write = cocotb.start_soon(master.write(addr, data, awid=3))
    await env.cycles(40)
    assert not any(kind in ("aw", "w") for _, kind, _, _ in env.handshakes), "W taken before its AW"
    assert int(dut.s_axi_wvalid.value) == 1, "the master did not present W before AW"
    master.write_if.aw_channel.pause = False
    await write
    aw_cycle = [cycle for cycle, kind, _, _ in env.handshakes if kind == "aw"][0]
    w_cycles = [cycle for cycle, kind, _, _ in env.handshakes if kind == "w"]
    assert min(w_cycles) > aw_cycle, "a W beat was taken in or before its AW cycle"
    result = await master.read(addr, 80, arid=3)
    assert result.data == data
    await finish(env)


@cocotb.test()
async def test_same_id_two_channels(dut):
    env = await setup(dut)
    master = axi_master(env)
    env.far.hold_responses[0] = True
    first = cocotb.start_soon(master.read(chan_addr(0, 0x80), 64, arid=9))
    second = cocotb.start_soon(master.read(chan_addr(1, 0x80), 64, arid=9))
    other = cocotb.start_soon(master.read(chan_addr(1, 0x200), 16, arid=10))
    await env.cycles(200)
    ar_taken = [entry for entry in env.handshakes if entry[1] == "ar"]
    assert len(ar_taken) == 1 and ar_taken[0][2] == 9, f"ARs taken while the first is held: {ar_taken}"
    assert env.ar_refused, "the second AR was never presented"
    env.far.hold_responses[0] = False
    await first
    await second
    await other
    last_r = [cycle for cycle, kind, rid, last in env.handshakes if kind == "r" and rid == 9 and last][0]
    second_ar = [cycle for cycle, kind, arid, _ in env.handshakes if kind == "ar" and arid == 9][1]
    assert second_ar > last_r, "same-ID AR to another channel accepted before the first burst ended"

    # writes follow the same rule
    env.far.hold_responses[2] = True
    first = cocotb.start_soon(master.write(chan_addr(2, 0x40), bytes(32), awid=4))
    await env.cycles(120)
    second = cocotb.start_soon(master.write(chan_addr(3, 0x40), bytes(16), awid=4))
    await env.cycles(120)
    assert len([entry for entry in env.handshakes if entry[1] == "aw"]) == 1
    env.far.hold_responses[2] = False
    await first
    await second
    await finish(env)


@cocotb.test()
async def test_sixteen_outstanding(dut):
    env = await setup(dut)
    master = axi_master(env)
    for ch in range(4):
        env.far.hold_responses[ch] = True
    reads = []
    for index in range(20):
        addr = chan_addr(index % 4, 0x40 * index)
        reads.append((addr, cocotb.start_soon(master.read(addr, 64, arid=index))))
    await env.cycles(400)
    assert env.model.rd_total == 16, f"{env.model.rd_total} reads outstanding, 16 expected"
    assert int(dut.s_axi_arvalid.value) and not int(dut.s_axi_arready.value)
    for ch in range(4):
        env.far.hold_responses[ch] = False
    for addr, task in reads:
        result = await task
        assert result.data == env.expect_bytes(addr, 64), f"read at {addr:#x} differs"
    writes = []
    for ch in range(4):
        env.far.hold_responses[ch] = True
    for index in range(20):
        addr = chan_addr(index % 4, 0x800 + 0x40 * index)
        writes.append(cocotb.start_soon(master.write(addr, bytes([index]) * 32, awid=index)))
    await env.cycles(600)
    assert env.model.wr_total == 16, f"{env.model.wr_total} writes outstanding, 16 expected"
    assert env.aw_refused
    for ch in range(4):
        env.far.hold_responses[ch] = False
    for task in writes:
        await task
    print(f"ni_req: peak {env.rd_peak} reads outstanding", flush=True)
    await finish(env)


@cocotb.test()
async def test_ready_held_low(dut):
    env = await setup(dut)
    master = axi_master(env)
    master.read_if.r_channel.pause = True
    master.write_if.b_channel.pause = True
    reads = []
    writes = []
    for index in range(12):
        addr = chan_addr(index % 4, 0x400 + 0x100 * index)
        reads.append((addr, cocotb.start_soon(master.read(addr, 256, arid=20 + index))))
        writes.append(cocotb.start_soon(master.write(chan_addr(index % 4, 0x2000 + 0x40 * index),
                                                     bytes([index]) * 64, awid=20 + index)))
    await env.cycles(1500)
    full = [ch for ch in range(4) if len(env.model.rbuf[ch]) == model.DST_DEPTH]
    assert full, "no R buffer filled while RREADY was low"
    assert env.model.bbuf[0] or env.model.bbuf[1], "no B waited while BREADY was low"
    assert all(env.far.credits[ch][0] >= 0 for ch in range(4))
    master.read_if.r_channel.pause = False
    master.write_if.b_channel.pause = False
    for addr, task in reads:
        result = await task
        assert result.data == env.expect_bytes(addr, 256), f"read at {addr:#x} differs"
    for task in writes:
        await task
    await finish(env)


@cocotb.test()
async def test_stop_with_incomplete_write(dut):
    env = await setup(dut)
    raw = RawMaster(env)
    dut.s_axi_rready.value = 1
    dut.s_axi_bready.value = 1
    addr = chan_addr(1, 0x600)
    beats = [(0x1111 * (i + 1), 0xFFFF) for i in range(4)]
    await raw.aw(7, addr, 4)
    env.run = 0
    await env.cycles(3)
    print("ni_req: stopped with an accepted AW whose W is incomplete", flush=True)
    read = await raw.read(8, chan_addr(2, 0x600), 2)
    assert len(read) == 2, "AR refused while W data of an accepted AW was incomplete"
    second_aw = cocotb.start_soon(raw.aw(9, chan_addr(3, 0x40), 1))
    await env.cycles(30)
    assert not second_aw.done(), "AW accepted while stopped"
    await raw.w(beats)
    await env.wait_for(lambda: any(entry[1] == 7 for entry in env.b_log), 500, "B of the first write")
    blocked = cocotb.start_soon(raw.ar(10, chan_addr(0, 0x80), 1))
    await env.cycles(60)
    assert not blocked.done(), "AR accepted while stopped with all W data in"
    await env.wait_for(lambda: env.model.idle() and int(dut.ni_idle.value), 500, "idle while stopped")

    # start again: the run bit alone does not open the port, the start pulse
    # that restarts the slot counters does
    env.run = 1
    await env.cycles(3)
    assert not blocked.done(), "AR accepted before the start pulse"
    env.start = 1
    await blocked
    await second_aw
    await raw.w([(5, 0xFFFF)])
    await env.cycles(200)
    await finish(env)


@cocotb.test()
async def test_reset_in_traffic(dut):
    env = await setup(dut)
    raw = RawMaster(env)
    dut.s_axi_rready.value = 1
    dut.s_axi_bready.value = 1
    tasks = []
    for index in range(4):
        tasks.append(cocotb.start_soon(raw.read(index, chan_addr(index, 0x100), 16)))
    tasks.append(cocotb.start_soon(raw.write(30, chan_addr(1, 0x900), [(i, 0xFFFF) for i in range(8)])))
    await env.cycles(45)
    assert env.handshakes, "no traffic before the reset"
    for task in tasks:
        task.cancel()
    await env.reset(cycles=3)

    # present an AR and an AW in the first core cycle and hold them
    dut.s_axi_arid.value = 33
    dut.s_axi_araddr.value = chan_addr(3, 0x1C0)
    dut.s_axi_arlen.value = 3
    dut.s_axi_arsize.value = 4
    dut.s_axi_arburst.value = INCR
    dut.s_axi_arvalid.value = 1
    dut.s_axi_awid.value = 34
    dut.s_axi_awaddr.value = chan_addr(2, 0x2C0)
    dut.s_axi_awlen.value = 0
    dut.s_axi_awsize.value = 4
    dut.s_axi_awburst.value = INCR
    dut.s_axi_awvalid.value = 1
    dut.s_axi_wvalid.value = 0
    first_cycle = env.cycle + 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)

    # both wait out the first core cycle and are taken in the next
    for channel in ("ar", "aw"):
        taken = [entry for entry in env.handshakes if entry[1] == channel and entry[0] >= first_cycle]
        refused = env.ar_refused if channel == "ar" else env.aw_refused
        assert first_cycle in refused, f"{channel.upper()} not refused in the first core cycle"
        assert taken and taken[0][0] == first_cycle + 1, \
            f"{channel.upper()} of the first core cycle not taken in the next: {taken}"
    dut.s_axi_arvalid.value = 0
    dut.s_axi_awvalid.value = 0
    start = len(env.r_log)
    b_start = len(env.b_log)
    await raw.w([(0x5EED, 0xFFFF)])
    await env.wait_for(lambda: any(entry[1] == 33 and entry[4] for entry in env.r_log[start:]), 500,
                       "read after reset")
    await env.wait_for(lambda: any(entry[1] == 34 for entry in env.b_log[b_start:]), 500,
                       "write after reset")
    beats = [entry[2] for entry in env.r_log[start:] if entry[1] == 33]
    assert beats == expect_beats(env, chan_addr(3, 0x1C0), 4, 4, INCR)
    assert env.expect_bytes(chan_addr(2, 0x2C0), 16) == (0x5EED).to_bytes(16, "little")
    await raw.write(31, chan_addr(0, 0x40), [(0xABCD, 0xFFFF)])
    read = await raw.read(32, chan_addr(0, 0x40), 1)
    assert read[0][0] & 0xFFFF == 0xABCD
    await finish(env)


async def check_done(env, entry):
    kind, addr, length, task = entry
    result = await task
    if kind == "r":
        assert result.data == env.expect_bytes(addr, length), f"random read at {addr:#x} differs"


@cocotb.test()
async def test_random_traffic(dut):
    env = await setup(dut, seed=7)
    master = axi_master(env)
    rng = env.rng

    async def toggle_ready():
        while True:
            master.read_if.r_channel.pause = rng.random() < 0.3
            master.write_if.b_channel.pause = rng.random() < 0.3
            await env.cycles(rng.randrange(1, 20))

    toggler = cocotb.start_soon(toggle_ready())
    pending = []
    # writes stay above 0x800 of each channel page and reads below, so that
    # every read has a known expected value whatever the order
    for index in range(60):
        ch = rng.randrange(4)
        length = rng.choice((16, 32, 64, 100, 128))
        if rng.random() < 0.4:
            addr = chan_addr(ch, 0x800 + (rng.randrange(0, 0x700) & ~0xF))
            data = bytes(rng.randrange(256) for _ in range(length))
            pending.append(("w", addr, length,
                            cocotb.start_soon(master.write(addr, data, awid=rng.randrange(4)))))
        else:
            addr = chan_addr(ch, rng.randrange(0, 0x780) & ~0xF)
            pending.append(("r", addr, length,
                            cocotb.start_soon(master.read(addr, length, arid=rng.randrange(4)))))
        if len(pending) > 12:
            await check_done(env, pending.pop(0))
    for entry in pending:
        await check_done(env, entry)
    toggler.cancel()
    master.read_if.r_channel.pause = False
    master.write_if.b_channel.pause = False
    await finish(env)


@cocotb.test()
async def test_channel_position(dut):
    env = await setup(dut, seed=3)
    master = axi_master(env)
    for pos, offset in ((20, 0x5_4321_0C0), (33, 0x1_2345_6780)):
        env.run = 0
        await env.drain()
        env.chan_pos = pos
        env.run = 1
        env.start = 1
        await env.cycles(2)
        for ch in range(4):
            addr = chan_addr(ch, offset & ((1 << 33) - 1) & ~0x3F, pos)
            data = bytes(env.rng.randrange(256) for _ in range(48))
            print(f"ni_req: position {pos} channel {ch} at {addr:#x}", flush=True)
            await master.write(addr, data, awid=ch)
            result = await master.read(addr, 48, arid=ch)
            assert result.data == data, f"position {pos} channel {ch}: read data differs"
            fresh = addr + 0x400
            result = await master.read(fresh, 16, arid=ch)
            assert result.data == env.expect_bytes(fresh, 16), f"position {pos} channel {ch}: unwritten data differs"
            _, ctrl = model.decode(addr, pos)
            assert any(entry[1] == ch and entry[3]["addr"] == ctrl for entry in env.far.requests), \
                f"position {pos}: no request with controller address {ctrl:#x} reached channel {ch}"
    await finish(env)


@cocotb.test()
async def test_error_responses(dut):
    env = await setup(dut, seed=5)
    raw = RawMaster(env)
    dut.s_axi_rready.value = 1
    dut.s_axi_bready.value = 1
    addr = chan_addr(2, 0x700)
    _, ctrl = model.decode(addr, CHAN_POS)
    env.far.error_lines.add((2, (ctrl + 0x20) & ~15))
    result = await raw.read(12, addr, 4)
    assert [resp for _, resp in result] == [0, 0, 2, 0], f"RRESP per beat {[resp for _, resp in result]}"
    resp = await raw.write(13, addr + 0x20, [(0x77, 0xFFFF)])
    assert resp == 2, f"BRESP {resp}, SLVERR expected"
    await finish(env)


@cocotb.test()
async def test_interleave_at_flit_boundaries(dut):
    env = await setup(dut, seed=6)
    raw = RawMaster(env)
    dut.s_axi_rready.value = 1
    dut.s_axi_bready.value = 1
    long_read = cocotb.start_soon(raw.read(1, chan_addr(1, 0), 256))
    await env.wait_for(lambda: any(entry[1] == 1 for entry in env.r_log), 500, "first beat of the long read")
    short = await raw.read(2, chan_addr(0, 0x40), 4)
    assert not long_read.done(), "the long read ended before the short read of another channel"
    assert len(short) == 4
    beats = await long_read
    assert [data for data, _ in beats] == expect_beats(env, chan_addr(1, 0), 256, 4, INCR)
    # the short burst's flit waits for one flit of the long burst at most
    first_short = [entry[0] for entry in env.r_log if entry[1] == 2][0]
    long_before = [entry[0] for entry in env.r_log if entry[1] == 1 and entry[0] < first_short]
    print(f"ni_req: short read started after {len(long_before)} beats of the long read", flush=True)
    await finish(env)


@cocotb.test()
async def test_stale_router_fields(dut):
    env = await setup(dut, seed=8)
    env.far.stale_fields = True
    master = axi_master(env)
    for ch in range(4):
        addr = chan_addr(ch, 0x340)
        data = bytes(env.rng.randrange(256) for _ in range(64))
        await master.write(addr, data, awid=ch)
        result = await master.read(addr, 64, arid=ch)
        assert result.data == data, f"channel {ch}: read data differs"
    await finish(env)


@cocotb.test()
async def test_random_stalls(dut):
    env = await setup(dut, seed=11)
    master = axi_master(env)
    rng = env.rng

    async def toggle():
        while True:
            master.read_if.r_channel.pause = rng.random() < 0.3
            master.write_if.b_channel.pause = rng.random() < 0.3
            master.write_if.aw_channel.pause = rng.random() < 0.2
            master.write_if.w_channel.pause = rng.random() < 0.2
            for ch in range(4):
                env.far.stall_controller[ch] = rng.random() < 0.2
                env.far.hold_responses[ch] = rng.random() < 0.2
            await env.cycles(rng.randrange(1, 40))

    toggler = cocotb.start_soon(toggle())
    pending = []
    for index in range(150):
        ch = rng.randrange(4)
        length = rng.choice((1, 16, 48, 64, 200, 256))
        if rng.random() < 0.4:
            addr = chan_addr(ch, 0x800 + (rng.randrange(0, 0x600) & ~0xF))
            data = bytes(rng.randrange(256) for _ in range(length))
            pending.append(("w", addr, length,
                            cocotb.start_soon(master.write(addr, data, awid=rng.randrange(8)))))
        else:
            addr = chan_addr(ch, rng.randrange(0, 0x700) & ~0xF)
            pending.append(("r", addr, length,
                            cocotb.start_soon(master.read(addr, length, arid=rng.randrange(8)))))
        if len(pending) > 24:
            await check_done(env, pending.pop(0))
    for entry in pending:
        await check_done(env, entry)
    toggler.cancel()
    for ch in range(4):
        env.far.stall_controller[ch] = False
        env.far.hold_responses[ch] = False
    master.read_if.r_channel.pause = False
    master.write_if.b_channel.pause = False
    print(f"ni_req: peak {env.rd_peak} reads outstanding", flush=True)
    await finish(env)
