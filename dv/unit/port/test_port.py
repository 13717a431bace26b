"""Unit tests of bfy_axi_port against the port model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiBurstType, AxiLockType, AxiMaster, AxiResp

import port_model as model
from port_env import PortEnv, RawMaster, beat_data, watchdog


def make_master(dut):
    return AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                     reset_active_level=False)


async def finish(env, settle=300, timing=False):
    """Let responses drain, then run the end-of-test checks."""
    await ClockCycles(env.dut.clk, settle)
    env.check_drained()
    if timing:
        count = env.check_stream_timing()
        env.dut._log.info("stream rules checked on %d line accesses", count)
    env.dut._log.info("%s", env.summary())
    env.assert_clean()


async def incr_worker(master, base, span, count, rng, sizes=(0, 1, 2, 3, 4)):
    """Write then read back random INCR transfers inside one region."""
    for _ in range(count):
        size = rng.choice(sizes)
        length = rng.randint(1, min(span, rng.choice((16, 64, 300, 2048, 4096))))
        addr = base + rng.randrange(0, span - length + 1)
        data = bytes(rng.getrandbits(8) for _ in range(length))
        result = await master.write(addr, data, size=size)
        assert result.resp == AxiResp.OKAY, f"write at {addr:#x} answered {result.resp}"
        readback = await master.read(addr, length, size=rng.choice(sizes))
        assert readback.resp == AxiResp.OKAY, f"read at {addr:#x} answered {readback.resp}"
        assert readback.data == data, f"read back at {addr:#x} differs"


async def read_worker(master, base, span, count, rng):
    """Random INCR reads of data that nobody writes."""
    for _ in range(count):
        length = rng.randint(1, rng.choice((64, 512, 4096)))
        addr = base + rng.randrange(0, span - length + 1)
        result = await master.read(addr, length, size=rng.choice((2, 3, 4)))
        assert result.resp == AxiResp.OKAY


# Regions cross the bank select and row bits of the masks used below.
REGION_OFFSET = 0x1F00
REGION_SPAN = 0x4000


def region(index):
    return index * 0x0800_0000 + REGION_OFFSET


@cocotb.test()
async def test_incr_traffic(dut):
    """INCR writes and reads, aligned, unaligned and narrow, from four
    concurrent masters' streams, with scheduler back-pressure."""
    cocotb.start_soon(watchdog(dut, 200000, "test_incr_traffic"))
    env = PortEnv(dut, mask=0x0030, seed=11)
    await env.start()
    master = make_master(dut)
    workers = [cocotb.start_soon(incr_worker(master, region(i), REGION_SPAN, 12,
                                             random.Random(100 + i)))
               for i in range(4)]
    for worker in workers:
        await worker
    await finish(env)


@cocotb.test()
async def test_stream_timing(dut):
    """Random reads and writes with an always-ready scheduler. Every line
    must reach the scheduler in the cycle the stream rules give."""
    cocotb.start_soon(watchdog(dut, 200000, "test_stream_timing"))
    env = PortEnv(dut, mask=0x0F00, timing=True, seed=12)
    await env.start()
    master = make_master(dut)
    workers = [cocotb.start_soon(incr_worker(master, region(i), REGION_SPAN, 8,
                                             random.Random(200 + i)))
               for i in range(3)]
    workers += [cocotb.start_soon(read_worker(master, region(3), REGION_SPAN, 10,
                                              random.Random(300)))]
    for worker in workers:
        await worker
    await finish(env, timing=True)


@cocotb.test()
async def test_long_bursts(dut):
    """256-beat INCR bursts over a whole 4 KB page, and transfers that the
    master splits at a 4 KB boundary."""
    cocotb.start_soon(watchdog(dut, 100000, "test_long_bursts"))
    env = PortEnv(dut, mask=0xFFFF, timing=True, seed=13)
    await env.start()
    master = make_master(dut)
    rng = random.Random(13)
    for addr, length in ((0x2_0000_0000 - 0x1000, 4096), (0x1234_5000, 4096),
                         (0x0765_4F80, 300), (0x0001_0FF1, 4000)):
        data = bytes(rng.getrandbits(8) for _ in range(length))
        result = await master.write(addr, data)
        assert result.resp == AxiResp.OKAY
        readback = await master.read(addr, length)
        assert readback.resp == AxiResp.OKAY and readback.data == data
    await finish(env, timing=True)


@cocotb.test()
async def test_wrap_bursts(dut):
    """WRAP bursts of 2, 4, 8 and 16 beats at every size and several start
    offsets, with sparse strobes, read back by WRAP and INCR bursts."""
    cocotb.start_soon(watchdog(dut, 200000, "test_wrap_bursts"))
    env = PortEnv(dut, mask=0x0003, timing=True, seed=14)
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(14)
    count = 0
    for beats in (2, 4, 8, 16):
        for size in range(5):
            container = beats << size
            for _ in range(3):
                base = rng.randrange(0, 1 << 24) & ~(container - 1)
                addr = base + (rng.randrange(0, container) & ~((1 << size) - 1))
                addresses = model.beat_addresses(addr, beats, size, model.WRAP)
                await raw.aw(addr, beats, size, model.WRAP, axi_id=rng.randrange(64))
                await raw.w([beat_data(env, a, size, rng) for a in addresses])
                await raw.ar(addr, beats, size, model.WRAP, axi_id=rng.randrange(64))
                await raw.ar(base, beats, size, model.INCR, axi_id=rng.randrange(64))
                count += 1
    dut._log.info("wrap bursts: %d patterns written and read", count)
    await finish(env, timing=True)


@cocotb.test()
async def test_error_responses(dut):
    """FIXED bursts get SLVERR, out-of-range bursts DECERR with zero data,
    both without DRAM access and answered in order among good bursts.
    Exclusive access is served as a normal access."""
    cocotb.start_soon(watchdog(dut, 100000, "test_error_responses"))
    env = PortEnv(dut, mask=0x0003, seed=15)
    await env.start()
    master = make_master(dut)
    limit = 2 * (512 << 20)

    # FIXED
    result = await master.write(0x1000, bytes(range(64)), burst=AxiBurstType.FIXED, size=4)
    assert result.resp == AxiResp.SLVERR
    result = await master.read(0x1000, 64, burst=AxiBurstType.FIXED, size=4)
    assert result.resp == AxiResp.SLVERR

    # out of range, interleaved with good reads
    events = [master.init_read(0x2000, 256), master.init_read(limit + 0x40, 128),
              master.init_read(0x3000, 64), master.init_read((1 << 33) - 64, 64)]
    write = master.init_write(limit, bytes(200))
    for event in events:
        await event.wait()
    await write.wait()
    resps = [event.data.resp for event in events]
    assert resps == [AxiResp.OKAY, AxiResp.DECERR, AxiResp.OKAY, AxiResp.DECERR], resps
    assert events[1].data.data == bytes(128), "DECERR read returned data"
    assert write.data.resp == AxiResp.DECERR

    # exclusive
    result = await master.write(0x4000, bytes(range(32)), lock=AxiLockType.EXCLUSIVE)
    assert result.resp == AxiResp.OKAY
    result = await master.read(0x4000, 32, lock=AxiLockType.EXCLUSIVE)
    assert result.resp == AxiResp.OKAY and result.data == bytes(range(32))

    # a requestor without banks answers everything with DECERR
    await ClockCycles(dut.clk, 20)
    dut.cfg_part_mask.value = 0
    env.addr_map = model.AddressMap(0)
    await ClockCycles(dut.clk, 4)
    result = await master.read(0x0, 64)
    assert result.resp == AxiResp.DECERR
    result = await master.write(0x0, bytes(64))
    assert result.resp == AxiResp.DECERR
    await finish(env)


@cocotb.test()
async def test_forbidden_bursts(dut):
    """Bursts that AXI4 forbids get SLVERR and their W beats are consumed
    (the port's rule for them)."""
    cocotb.start_soon(watchdog(dut, 20000, "test_forbidden_bursts"))
    env = PortEnv(dut, mask=0x0003, seed=16)
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(16)
    for beats, size, burst in ((3, 4, model.WRAP), (4, 5, model.INCR), (2, 0, 3)):
        await raw.aw(0x100, beats, size, burst)
        await raw.w([(rng.getrandbits(128), 0xFFFF) for _ in range(beats)])
        await raw.ar(0x100, beats, size, burst)
    await finish(env)
    assert all(burst.resp == model.SLVERR for burst in env.aw_bursts + env.ar_bursts)


@cocotb.test()
async def test_error_bursts_out_of_range(dut):
    """FIXED bursts and bursts that AXI4 forbids, from a start beyond the
    capacity, get DECERR with zero data and make no DRAM access."""
    cocotb.start_soon(watchdog(dut, 20000, "test_error_bursts_out_of_range"))
    env = PortEnv(dut, mask=0x0003, seed=27)
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(27)
    limit = 2 * (512 << 20)
    shapes = ((4, 4, model.FIXED), (1, 0, model.FIXED), (3, 4, model.WRAP), (4, 5, model.INCR), (2, 0, 3))
    for addr in (limit + 0x100, (1 << 33) - 256):
        for beats, size, burst in shapes:
            await raw.aw(addr, beats, size, burst, axi_id=1)
            await raw.w([(rng.getrandbits(128), 0xFFFF) for _ in range(beats)])
            await raw.ar(addr, beats, size, burst, axi_id=2)
    await finish(env)
    resps = [burst.resp for burst in env.aw_bursts + env.ar_bursts]
    assert resps == [model.DECERR] * (4 * len(shapes)), resps
    assert not env.observed, f"{len(env.observed)} line accesses, expected none"


@cocotb.test()
async def test_write_first_tie(dut):
    """A read line and a write line that become ready in the same cycle:
    the write enters the stream first."""
    cocotb.start_soon(watchdog(dut, 20000, "test_write_first_tie"))
    env = PortEnv(dut, mask=0x0003, timing=True, seed=17)
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(17)
    for gap in range(3):
        await raw.aw(0x8000 + gap * 64, 4, 4, model.INCR)
        first = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
        w_task = cocotb.start_soon(raw.w(first, gap=1))
        await ClockCycles(dut.clk, 4 + gap)
        ar_cycle = await raw.ar(0x9000 + gap * 64, 1, 4, model.INCR)
        w_cycles = await w_task
        dut._log.info("tie %d: last W beat in cycle %d, AR in cycle %d", gap, w_cycles[-1], ar_cycle)
        await ClockCycles(dut.clk, 40)
    ties = 0
    for burst_w, burst_r in zip(env.aw_bursts, env.ar_bursts):
        if burst_w.data_done == burst_r.cycle:
            ties += 1
            write_line = next(iter(burst_w.lines.values()))
            read_line = next(iter(burst_r.lines.values()))
            assert write_line.entered == burst_r.cycle + 3, "write did not enter first"
            assert read_line.entered == burst_r.cycle + 4, "read did not follow the write"
    assert ties >= 1, "no tie was constructed"
    await finish(env, timing=True)


@cocotb.test()
async def test_rready_held_low(dut):
    """A master that holds RREADY low fills only its read-return buffer.
    Writes keep completing, and the reads finish once RREADY rises."""
    cocotb.start_soon(watchdog(dut, 100000, "test_rready_held_low"))
    env = PortEnv(dut, mask=0x000C, seed=18)
    await env.start()
    master = make_master(dut)
    master.read_if.r_channel.pause = True
    reads = [master.init_read(0x10000 + i * 0x400, 256) for i in range(6)]
    await ClockCycles(dut.clk, 1500)
    entered = sum(1 for entry in env.all_read_lines if entry.entered is not None)
    dut._log.info("RREADY low: %d read lines entered, %d waiting", entered,
                  len(env.all_read_lines) - entered)
    assert entered == model.RBUF_LINES, f"{entered} read lines entered with RREADY low"
    rng = random.Random(18)
    data = bytes(rng.getrandbits(8) for _ in range(512))
    result = await master.write(0x40000, data)
    assert result.resp == AxiResp.OKAY
    await ClockCycles(dut.clk, 1500)
    assert int(dut.s_axi_rvalid.value) == 1
    master.read_if.r_channel.pause = False
    for event in reads:
        await event.wait()
        assert event.data.resp == AxiResp.OKAY
    readback = await master.read(0x40000, 512)
    assert readback.data == data
    await finish(env)


@cocotb.test()
async def test_outstanding_limits(dut):
    """Eight read and eight write bursts are accepted while their responses
    are held, and the ninth waits."""
    cocotb.start_soon(watchdog(dut, 30000, "test_outstanding_limits"))
    env = PortEnv(dut, mask=0x0003, seed=19)
    await env.start()
    master = make_master(dut)
    master.read_if.r_channel.pause = True
    master.write_if.b_channel.pause = True
    reads = [master.init_read(0x1000 + 64 * i, 16) for i in range(10)]
    writes = [master.init_write(0x8000 + 64 * i, bytes(16)) for i in range(10)]
    await ClockCycles(dut.clk, 600)
    dut._log.info("held responses: %d reads and %d writes accepted", len(env.ar_bursts), len(env.aw_bursts))
    assert len(env.ar_bursts) == 8 and len(env.aw_bursts) == 8
    master.read_if.r_channel.pause = False
    master.write_if.b_channel.pause = False
    for event in reads + writes:
        await event.wait()
    await finish(env)


@cocotb.test()
async def test_read_error_lines(dut):
    """Lines that the read path returns with an error are answered SLVERR
    with zero data, other lines of the burst stay OKAY."""
    cocotb.start_soon(watchdog(dut, 60000, "test_read_error_lines"))
    env = PortEnv(dut, mask=0x0003, seed=20)
    env.err_rate = 0.3
    await env.start()
    master = make_master(dut)
    rng = random.Random(20)
    for _ in range(30):
        await master.read(rng.randrange(0, 1 << 20), rng.randint(1, 600))
    errors = sum(1 for entry in env.all_read_lines if entry.err)
    dut._log.info("read error lines: %d of %d", errors, len(env.all_read_lines))
    assert errors > 0
    await finish(env)


@cocotb.test()
async def test_copy_engine_drain(dut):
    """A master sends AW, then a drain starts, then it reads the source and
    feeds W from the read data. AR is accepted during the drain because the
    write waits for data, the drain completes, and a read of the write's
    own address that overtook it returns the old data."""
    cocotb.start_soon(watchdog(dut, 20000, "test_copy_engine_drain"))
    env = PortEnv(dut, mask=0x0003, timing=True, seed=21)
    raw = RawMaster(env)
    await env.start()
    dest = 0x5000
    source = 0x9000
    old = env.expected_bytes(dest, 128)
    src = env.expected_bytes(source, 128)

    await raw.aw(dest, 8, 4, model.INCR, axi_id=1)
    dut.regs_port_drain.value = 1
    await ClockCycles(dut.clk, 3)
    assert int(dut.s_axi_awready.value) == 0
    assert int(dut.port_regs_idle.value) == 0
    await raw.ar(dest, 8, 4, model.INCR, axi_id=2)
    await raw.ar(source, 8, 4, model.INCR, axi_id=3)
    while len(env.r_log) < 16:
        await RisingEdge(dut.clk)
    old_read = b"".join(beat[1].to_bytes(16, "little") for beat in env.r_log[:8])
    copied = b"".join(beat[1].to_bytes(16, "little") for beat in env.r_log[8:16])
    assert old_read == bytes(old), "overtaking read did not return the old data"
    assert copied == bytes(src)
    beats = [(int.from_bytes(copied[16 * i:16 * i + 16], "little"), 0xFFFF) for i in range(8)]
    await raw.w(beats)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.port_regs_idle.value):
            break
    assert int(dut.port_regs_idle.value) == 1, "drain did not complete"
    late_ar = cocotb.start_soon(raw.ar(dest, 8, 4, model.INCR, axi_id=4))
    for _ in range(10):
        await RisingEdge(dut.clk)
        assert int(dut.s_axi_arready.value) == 0, "AR accepted during a drain without pending W"
    dut.regs_port_drain.value = 0
    await late_ar
    await finish(env, timing=True)
    copied_back = b"".join(beat[1].to_bytes(16, "little") for beat in env.r_log[16:24])
    assert copied_back == bytes(src)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset under traffic drops every ready and valid output and loses
    the accesses in flight. After it, an AR presented in the first cycle
    waits until the port opens, then completes."""
    cocotb.start_soon(watchdog(dut, 60000, "test_reset_mid_traffic"))
    env = PortEnv(dut, mask=0x0003, seed=22)
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(22)
    for i in range(3):
        await raw.aw(0x1000 * i, 16, 4, model.INCR, axi_id=i)
        await raw.ar(0x20000 + 0x1000 * i, 16, 4, model.INCR, axi_id=i)
        await raw.w([(rng.getrandbits(128), 0xFFFF) for _ in range(16)])
    await ClockCycles(dut.clk, 10)
    assert env.observed, "no traffic before the reset"
    assert env.queue or env.rline_plan or env.done_plan, "nothing in flight at the reset"

    # reset for a few cycles, the register file closing the port with it
    dut.rst_n.value = 0
    dut.regs_port_open.value = 0
    env.quiet = True
    outputs = ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid", "s_axi_rvalid",
               "port_sched_acc_valid", "wdp_port_wr_done")
    for _ in range(4):
        await RisingEdge(dut.clk)
        high = [name for name in outputs if int(getattr(dut, name).value)]
        assert not high, f"high during reset: {high}"
    env.flush()
    dut.rst_n.value = 1
    env.quiet = False

    # request in the first cycle after the release
    ar_task = cocotb.start_soon(raw.ar(0x3000, 4, 4, model.INCR, axi_id=5))
    for _ in range(5):
        await RisingEdge(dut.clk)
        assert int(dut.s_axi_arvalid.value) == 1
        assert int(dut.s_axi_arready.value) == 0, "AR accepted before the port opened"
    dut.regs_port_open.value = 1
    ar_cycle = await ar_task
    dut._log.info("AR after reset accepted in cycle %d", ar_cycle)
    await raw.aw(0x3000, 1, 4, model.INCR, axi_id=6)
    await raw.w([(rng.getrandbits(128), 0xFFFF)])
    await finish(env)


@cocotb.test()
async def test_write_then_read_same_line(dut):
    """A write followed at once by a read of the same line. The read enters
    the stream after the write and returns the new data, even though the
    write's line is read from the buffer only after the RD has issued."""
    cocotb.start_soon(watchdog(dut, 20000, "test_write_then_read_same_line"))
    env = PortEnv(dut, mask=0x0003, timing=True, seed=23, issue_delay=(1, 1), read_delay=(12, 16))
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(23)
    for index in range(4):
        addr = 0x6000 + 0x40 * index
        beats = [(rng.getrandbits(128), 0xFFFF) for _ in range(4)]
        await raw.aw(addr, 4, 4, model.INCR, axi_id=index)
        w_cycles = await raw.w(beats)
        ar_cycle = await raw.ar(addr, 4, 4, model.INCR, axi_id=index)
        dut._log.info("line %d: last W beat in cycle %d, AR in cycle %d", index, w_cycles[-1], ar_cycle)
        while len(env.r_log) < 4 * (index + 1):
            await RisingEdge(dut.clk)
        got = [beat[1] for beat in env.r_log[4 * index:]]
        assert got == [data for data, _ in beats], f"line {index}: read did not return the new data"
    await finish(env, timing=True)
    for burst_w, burst_r in zip(env.aw_bursts, env.ar_bursts):
        write_line = next(iter(burst_w.lines.values()))
        read_line = next(iter(burst_r.lines.values()))
        assert write_line.entered < read_line.entered, "read entered before the write"
        assert write_line.done > read_line.entered, "write completed before the read entered"


@cocotb.test()
async def test_write_buffer_full_waiting(dut):
    """Completed WRs hold their lines until their data has been sent, so the
    write buffer fills. WREADY waits for a free line, AWREADY stays up while
    fewer than eight bursts are outstanding, and every line reaches its read
    with its own data."""
    cocotb.start_soon(watchdog(dut, 40000, "test_write_buffer_full_waiting"))
    env = PortEnv(dut, mask=0x00C0, seed=24, issue_delay=(1, 2), read_delay=(18, 20))
    await env.start()
    master = make_master(dut)
    rng = random.Random(24)
    blocks = [(0x20000 + 0x400 * i, bytes(rng.getrandbits(8) for _ in range(256))) for i in range(6)]
    writes = [master.init_write(addr, data) for addr, data in blocks]
    full_cycles = 0
    aw_checked = 0
    while not all(event.is_set() for event in writes):
        await RisingEdge(dut.clk)
        cycle = env.now()
        if env.lines_held(cycle) == model.WBUF_LINES:
            full_cycles += 1
            # a margin of one burst keeps the count clear of the edge it changes on
            outstanding = len(env.aw_bursts) - env.b_index
            if int(dut.s_axi_awvalid.value) and outstanding <= 6:
                aw_checked += 1
                assert int(dut.s_axi_awready.value) == 1, "AWREADY low with free burst slots"
    dut._log.info("buffer full in %d cycles, at most %d lines held, AWREADY checked in %d",
                  full_cycles, env.max_lines_held, aw_checked)
    assert env.max_lines_held == model.WBUF_LINES, f"only {env.max_lines_held} lines were ever held"
    assert full_cycles > 0
    for event in writes:
        assert event.data.resp == AxiResp.OKAY
    for addr, data in blocks:
        readback = await master.read(addr, len(data))
        assert readback.data == data, f"read back at {addr:#x} differs"
    await finish(env)


@cocotb.test()
async def test_reset_lines_waiting(dut):
    """A core reset while written lines wait for their data clocks frees
    them: after the release all eight lines take new data and every write
    completes with its own data."""
    cocotb.start_soon(watchdog(dut, 40000, "test_reset_lines_waiting"))
    env = PortEnv(dut, mask=0x0003, seed=25, issue_delay=(1, 1), read_delay=(20, 24))
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(25)
    await raw.aw(0x1000, 16, 4, model.INCR, axi_id=1)
    await raw.w([(rng.getrandbits(128), 0xFFFF) for _ in range(16)])
    for _ in range(200):
        await RisingEdge(dut.clk)
        if env.read_plan and not env.queue:
            break
    held = env.lines_held(env.now())
    dut._log.info("%d lines held, %d waiting for their read, at the reset", held, len(env.read_plan))
    assert env.read_plan and held > 0, "no line waiting when the reset came"

    dut.rst_n.value = 0
    dut.regs_port_open.value = 0
    env.quiet = True
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert int(dut.s_axi_wready.value) == 0 and int(dut.s_axi_bvalid.value) == 0
    env.flush()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    env.quiet = False
    dut.regs_port_open.value = 1

    master = make_master(dut)
    data = bytes(rng.getrandbits(8) for _ in range(512))
    result = await master.write(0x3000, data)
    assert result.resp == AxiResp.OKAY
    readback = await master.read(0x3000, len(data))
    assert readback.data == data
    await finish(env)


@cocotb.test()
async def test_incr_page_revisit(dut):
    """INCR bursts of 256 beats of 16 bytes that start off a line boundary
    wrap in their 4 KB page back to their first line. They get SLVERR, make
    no DRAM access and have their W beats consumed, and the port serves the
    next bursts. The same burst from a line boundary stays inside its page
    and is served."""
    cocotb.start_soon(watchdog(dut, 40000, "test_incr_page_revisit"))
    env = PortEnv(dut, mask=0x0003, seed=26)
    raw = RawMaster(env)
    await env.start()
    rng = random.Random(26)
    for addr in (0x7020, 0x7030, 0x8010):
        await raw.aw(addr, 256, 4, model.INCR, axi_id=2)
        await raw.w([(rng.getrandbits(128), 0xFFFF) for _ in range(256)])
        await raw.ar(addr, 256, 4, model.INCR, axi_id=3)
    await raw.aw(0x9000, 256, 4, model.INCR, axi_id=4)
    await raw.w([(rng.getrandbits(128), 0xFFFF) for _ in range(256)])
    await raw.ar(0x9000, 256, 4, model.INCR, axi_id=5)
    await finish(env, settle=2000)
    resps = [burst.resp for burst in env.aw_bursts + env.ar_bursts]
    assert resps == [model.SLVERR] * 3 + [model.OKAY] + [model.SLVERR] * 3 + [model.OKAY], resps
    assert len(env.observed) == 128, f"{len(env.observed)} line accesses, only the aligned bursts' 128 expected"
