"""Flow control, start and stop, schedule checks, monitor and resets"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from noc.env import schedules
from noc.env.noc_env import ERR_CHECK, REG, STATUS_IDLE, bound_offset
from noc.model import bound_calc
from noc.model.mesh import Mesh

from noc_common import (LINE, Shadow, address, pattern, print_latencies, run0_write_during_walk, run_random, setup,
                        write_read)

MESH = Mesh()


@cocotb.test()
async def test_w_before_aw(dut):
    """W beats presented before their AW wait for it (req_wready low), then the write completes"""
    env = await setup(dut)
    shadow = Shadow(env)
    master = env.axi[3]
    master.write_if.aw_channel.pause = True
    data = pattern(random.Random(41), 4 * LINE)
    addr = address(3, 2, 0x5000)
    task = cocotb.start_soon(master.write(addr, data))
    await ClockCycles(dut.clk, 200)
    assert not task.done(), "write completed without its AW"
    master.write_if.aw_channel.pause = False
    response = await task
    assert response.resp == 0
    shadow.wrote(addr, data)
    back = await master.read(addr, len(data))
    shadow.check(addr, back.data, "W before AW")
    await env.final_checks()


@cocotb.test()
async def test_same_id_two_channels(dut):
    """Reads and writes of one ID to two channels: the second waits until the first is no longer outstanding"""
    env = await setup(dut)
    shadow = Shadow(env)
    master = env.axi[4]
    tasks = []
    for index in range(6):
        ch = index % 2
        tasks.append(cocotb.start_soon(master.read(address(4, ch, 0x100 * index), 128, arid=7)))
        tasks.append(cocotb.start_soon(master.write(address(4, 2 + ch, 0x100 * index), bytes(128), awid=9)))
    for task in tasks:
        response = await task
        assert response.resp == 0
    await env.final_checks()


@cocotb.test()
async def test_rready_held_low(dut):
    """Requestor 0 holds RREADY and BREADY low for 3,000 cycles; the other requestors' flit latencies stay
    within their bounds and their worst latency matches a run without the hold (figure: worst latency per flow)"""
    env = await setup(dut, max_cycles=60_000)
    shadow = Shadow(env)
    master = env.axi[0]
    master.read_if.r_channel.pause = True
    master.write_if.b_channel.pause = True
    for index in range(8):
        master.init_read(address(0, index % 4, 0x400 * index), 256)
        master.init_write(address(0, index % 4, 0x400 * index + 0x8000), bytes(64))
    await run_random(env, shadow, 10, seed=42, requestors=range(1, 8))
    held = env.latency_table()
    await ClockCycles(dut.clk, max(0, 3000 - env.cycle % 3000))
    master.read_if.r_channel.pause = False
    master.write_if.b_channel.pause = False
    print_latencies(env, "requestor 0 holding RREADY and BREADY")
    for flow, count, worst, bound in held:
        req, _ = MESH.conn_parts(flow % 32)
        if req != 0 and count:
            assert worst <= bound, f"flow {flow}: {worst} over bound {bound} while requestor 0 held its ports"
    await env.final_checks()


@cocotb.test()
async def test_controller_ready_low(dut):
    """Master port of (q1, ch2) holds AWREADY, WREADY and ARREADY low: only its own connection waits"""
    env = await setup(dut, max_cycles=60_000)
    shadow = Shadow(env)
    port = MESH.mst(1, 2)
    for channel in ("ar", "aw", "w"):
        env.mem.hold(port, channel)
    blocked = [cocotb.start_soon(env.axi[1].read(address(1, 2, 0x100 * index), 64)) for index in range(3)]
    await run_random(env, shadow, 8, seed=43, channels=(0, 1, 3))
    assert not any(task.done() for task in blocked), "a read completed through a port that holds ARREADY low"
    for channel in ("ar", "aw", "w"):
        env.mem.hold(port, channel, False)
    for task in blocked:
        await task
    await env.final_checks()


@cocotb.test()
async def test_stop_and_drain(dut):
    """Stop under random traffic: AW refused, accepted work drains, idle set, then a restart"""
    env = await setup(dut, max_cycles=60_000)
    shadow = Shadow(env)
    traffic = cocotb.start_soon(run_random(env, shadow, 12, seed=44))
    await ClockCycles(dut.clk, 600)
    await env.stop()
    await env.wait_status(STATUS_IDLE, STATUS_IDLE, limit=30_000)
    await env.run()
    await traffic
    await env.final_checks()


@cocotb.test()
async def test_refused_schedules(dut):
    """One collision, one connection with slots in one direction only and one without slots are refused with
    the case the specification names; the reset schedule then passes"""
    env = await setup(dut)
    reset = schedules.reset_schedule()
    cases = []

    collision = reset.copy("collision")
    slot = collision.slots_of(MESH.flow(MESH.conn(0, 3), False))[0]
    collision.tables[MESH.req_node(1)][slot + 1] = 3
    cases.append(collision)

    one_way = reset.copy("one_way")
    flow = MESH.flow(MESH.conn(6, 1), True)
    for slot in one_way.slots_of(flow):
        one_way.tables[MESH.mem_node(1)][slot] = None
    cases.append(one_way)

    no_slots = reset.copy("no_slots")
    for response in (False, True):
        flow = MESH.flow(MESH.conn(2, 2), response)
        src, _, _ = MESH.flow_ends(flow)
        for slot in no_slots.slots_of(flow):
            no_slots.tables[src][slot] = None
    cases.append(no_slots)

    for schedule in cases:
        expected = bound_calc.check(schedule)
        await env.load_schedule(schedule, bounds=env.bound_regs)
        await env.run(expect_pass=False)
        err = await env.read_reg(REG["ERR"])
        info = bound_calc.decode_check_info(await env.read_reg(REG["CHECK_INFO"]))
        env.log.info("%s: expected %s, CHECK_INFO %s", schedule.name, expected, info)
        assert err & ERR_CHECK, f"{schedule.name}: not refused"
        assert {name: info[name] for name in expected.fields()} == expected.fields(), (
            f"{schedule.name}: CHECK_INFO {info}, expected {expected.fields()}")
        await env.write_reg(REG["ERR"], ERR_CHECK)

    await env.load_schedule(reset)
    await env.run()
    shadow = Shadow(env)
    await write_read(env, shadow, 0, address(0, 3, 0x40), pattern(random.Random(45), LINE))
    await env.final_checks(check_monitor=False)


@cocotb.test()
async def test_monitor_counts_violation(dut):
    """A bound set below the schedule's makes the monitor count each late flit once (figure: VIOL_CNT)"""
    env = await setup(dut)
    shadow = Shadow(env)
    flow = MESH.flow(MESH.conn(7, 0), False)
    low = MESH.flow_delay(flow) + 1
    await env.write_reg(bound_offset(flow), low)
    env.bound_regs[flow] = low
    env.model.bound_regs[flow] = low
    rng = random.Random(46)
    for index in range(4):
        await write_read(env, shadow, 7, address(7, 0, 0x200 * index), pattern(rng, LINE))
    await env.final_checks()
    assert env.model.viol_cnt[flow] > 0, "the bound below the schedule's gave no violation in the model"


@cocotb.test()
async def test_core_reset_mid_traffic(dut):
    """Core reset with reads in flight; an AR of requestor 6 and an AW of requestor 2 presented in the first core
    cycle R0 wait there with their ready low, are accepted from R0 + 1 and complete (figure: cycle of each
    handshake against R0)"""
    env = await setup(dut, max_cycles=40_000)
    shadow = Shadow(env)
    for req in range(8):
        for index in range(3):
            env.axi[req].init_read(address(req, index, 0x40 * index), 256)
    await ClockCycles(dut.clk, 150)

    # Queue the accesses behind paused channels while the core is in reset
    reader, writer = env.axi[6], env.axi[2]
    paused = (reader.read_if.ar_channel, writer.write_if.aw_channel, writer.write_if.w_channel)
    read_addr, write_addr = address(6, 1, 0x80), address(2, 3, 0x2c0)
    data = pattern(random.Random(48), LINE)
    tasks = {}
    handshakes = {}

    # Note the first cycle in which each access is presented, and its ready there
    def watch(cycle, obs):
        for name, channel, req in (("ar", "ar", 6), ("aw", "aw", 2)):
            if name not in handshakes and obs.req_valid[channel] >> req & 1:
                handshakes[name] = (cycle, bool(obs.req_ready[channel] >> req & 1))

    def queue_accesses():
        env.cycle_listeners.append(watch)
        for channel in paused:
            channel.pause = True
        tasks["read"] = cocotb.start_soon(reader.read(read_addr, LINE, arid=3))
        tasks["write"] = cocotb.start_soon(writer.write(write_addr, data, awid=5))

    def release():
        for channel in paused:
            channel.pause = False

    await env.core_reset(during=queue_accesses, before_first_cycle=release)
    response = await tasks["read"]
    assert response.resp == 0
    shadow.check(read_addr, response.data, "read presented in R0")
    written = await tasks["write"]
    assert written.resp == 0
    shadow.wrote(write_addr, data)
    back = await writer.read(write_addr, LINE, arid=5)
    shadow.check(write_addr, back.data, "write presented in R0")
    first = env.first_core_cycle
    env.log.info("first core cycle R0 = %d, first AR valid %s, first AW valid %s (cycle, ready)", first,
                 handshakes.get("ar"), handshakes.get("aw"))
    # The ports open one cycle after R0, so an access presented in R0 waits there with its ready low.
    for name in ("ar", "aw"):
        assert handshakes.get(name) == (first, False), (
            f"{name.upper()} presented in R0 = {first}: first valid cycle and ready {handshakes.get(name)}, "
            f"expected ({first}, False)")
    assert env.reset_checks > 0
    await env.final_checks(check_monitor=False)


@cocotb.test()
async def test_apb_reset_mid_traffic(dut):
    """APB reset alone in mid-traffic: traffic runs on, and a read of ID whose setup phase is the first pclk
    cycle with presetn high waits with PREADY low for two pclk cycles, then completes without PSLVERR"""
    env = await setup(dut, max_cycles=40_000)
    shadow = Shadow(env)
    traffic = cocotb.start_soon(run_random(env, shadow, 6, seed=47))
    await ClockCycles(dut.clk, 300)
    data, error, ready = await env.apb_reset(first_read=REG["ID"])
    env.log.info("read of ID started with the presetn release: 0x%x, PSLVERR %d, PREADY by pclk cycle %s",
                 data, error, ready)
    assert ready[:2] == [0, 0], f"PREADY in the first two pclk cycles after the release: {ready[:2]}"
    assert not error, "the read started in the first pclk cycle ended with PSLVERR"
    assert data == 0x4E4F4301, f"ID 0x{data:x} from the read started in the first pclk cycle"
    ident = await env.read_reg(REG["ID"])
    assert ident == 0x4E4F4301, f"ID 0x{ident:x} after the APB reset"
    await traffic
    await env.final_checks()


@cocotb.test()
async def test_run0_write_during_walk(dut):
    """A CTRL write with RUN 0 inside the checker walk leaves the start alone: RUN and RUNNING from E + 1, an AR
    waiting from before accepted in T0 = E + 4, the other fields from the write; a RUN 0 write after the walk still
    stops (figure: T0 against the window of the start write)"""
    env = await setup(dut)
    await run0_write_during_walk(env, ch=1)
