"""Cases of the NoC design review"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from noc.env import schedules
from noc.env.noc_env import CTRL_MON_EN, CTRL_RUN, ERR_CHECK, REG, STATUS_IDLE
from noc.model import bound_calc
from noc.model.mesh import Mesh

from noc_common import LINE, Shadow, address, pattern, run_random, setup, write_read

MESH = Mesh()


@cocotb.test()
async def test_n1_long_and_short_burst(dut):
    """q0 reads 256 beats from channel 1, then 4 beats from channel 0: the short burst interleaves at flit
    boundaries and stays within its composed bound (figure: short read latency against T_rd)"""
    env = await setup(dut, max_cycles=30_000)
    beats_seen = []

    def order(cycle, obs):
        if obs.req_valid["r"] & obs.req_ready["r"] & 1:
            beats_seen.append((cycle, env.read_fields(env.req_handles[0], "r", ("rid",))["id"]))

    env.cycle_listeners.append(order)
    long_task = cocotb.start_soon(env.axi[0].read(address(0, 1, 0x10000), 256 * 16, arid=1))
    await ClockCycles(dut.clk, 120)
    start = env.cycle
    short = await env.axi[0].read(address(0, 0, 0x2000), 64, arid=2)
    latency = env.cycle - start
    await long_task

    # the short burst's four beats arrive as one block between flits of the long one
    ids = [ident for _, ident in beats_seen]
    first = ids.index(2)
    assert ids[first:first + 4] == [2] * 4 and 2 not in ids[first + 4:], f"short burst beats not one flit: {ids}"
    assert 1 in ids[first + 4:], "the short burst did not overtake the long one"
    composed = bound_calc.Composed(env.schedule, MESH.conn(0, 0))
    controller = env.read_latency
    bound = composed.read(controller)
    env.log.info("short read took about %d cycles from the call, composed bound %d with K = %d", latency, bound,
                 controller)
    assert latency <= bound + 4, f"short read {latency} cycles over its composed bound {bound}"
    assert short.resp == 0
    await env.final_checks()


@cocotb.test()
async def test_n2_copy_engine_stop(dut):
    """Stop between a copy engine's AW and its AR: the AR is still accepted, the W completes, idle is reached"""
    env = await setup(dut)
    shadow = Shadow(env)
    master = env.axi[5]
    source = address(5, 1, 0x3000)
    target = address(5, 2, 0x3000)
    data = pattern(random.Random(21), LINE)
    await write_read(env, shadow, 5, source, data)

    # AW first, with its W held back until the read returns
    write_if = master.write_if
    write_if.w_channel.pause = True
    write_task = cocotb.start_soon(master.write(target, data))
    await env.wait_for(lambda: any(ni.aw_order for ni in env.model.reqs[5:6]), 2_000, "AW accepted")
    await env.stop()
    response = await master.read(source, LINE)
    assert response.resp == 0 and bytes(response.data) == data, "read during the stop failed"
    write_if.w_channel.pause = False
    result = await write_task
    assert result.resp == 0
    shadow.wrote(target, data)
    await env.wait_status(STATUS_IDLE, STATUS_IDLE)
    await env.final_checks()


@cocotb.test()
async def test_n3_idle_credits_restart(dut):
    """At idle every credit is back and the mesh empty; a restart on a new schedule then runs every connection"""
    env = await setup(dut, max_cycles=80_000)
    shadow = Shadow(env)
    traffic = cocotb.start_soon(run_random(env, shadow, 6, seed=31))
    await ClockCycles(dut.clk, 400)
    await env.stop()
    await traffic
    await env.wait_status(STATUS_IDLE, STATUS_IDLE)
    assert env.model.idle(), "STATUS.IDLE set while the model still holds state"
    schedule = schedules.case("schedule_shortest")
    await env.load_schedule(schedule)
    await env.run()
    rng = random.Random(32)
    for req in range(MESH.num_req):
        for ch in range(MESH.num_ch):
            await write_read(env, shadow, req, address(req, ch, 0x1400), pattern(rng, LINE))
    await env.final_checks()


@cocotb.test()
async def test_n4_run_before_idle(dut):
    """RUN=1 written after a stop but before idle ends PSLVERR"""
    env = await setup(dut)
    master = env.axi[2]

    # Hold the channel-0 port's ARREADY low first, so that its read is still waiting there at the stop
    env.mem.hold(MESH.mst(2, 0), "ar")
    for index in range(4):
        master.init_read(address(2, index % 4, 0x100 * index), 256)
    await env.wait_for(lambda: env.model.mems[0].ar_buffer[2], 400, "AR of requestor 2 at the channel-0 port")
    await env.stop()
    status = await env.read_reg(REG["STATUS"])
    assert not status & STATUS_IDLE, f"STATUS 0x{status:x} idle with a read held at its master port"
    await env.write_reg(REG["CTRL"], CTRL_RUN | CTRL_MON_EN, expect_error=True)
    ctrl = await env.read_reg(REG["CTRL"])
    assert not ctrl & CTRL_RUN, "RUN set before idle"
    env.mem.hold(MESH.mst(2, 0), "ar", False)
    await env.wait_status(STATUS_IDLE, STATUS_IDLE)
    await env.final_checks()


@cocotb.test()
async def test_n5_connection_without_slots(dut):
    """A schedule that leaves connection (q4, ch3) without slots is refused with no request slot, connection 19"""
    env = await setup(dut)
    schedule = schedules.reset_schedule().copy("no_slots")
    conn = MESH.conn(4, 3)
    for response in (False, True):
        flow = MESH.flow(conn, response)
        src, _, _ = MESH.flow_ends(flow)
        for slot in schedule.slots_of(flow):
            schedule.tables[src][slot] = None
    expected = bound_calc.check(schedule)
    assert expected.kind == bound_calc.CHECK_NO_REQUEST and expected.conn == conn
    await env.load_schedule(schedule, bounds=bound_calc.bounds(schedules.reset_schedule()))
    await env.run(expect_pass=False)
    err = await env.read_reg(REG["ERR"])
    info = bound_calc.decode_check_info(await env.read_reg(REG["CHECK_INFO"]))
    assert err & ERR_CHECK, f"ERR 0x{err:x}: schedule not refused"
    assert {name: info[name] for name in expected.fields()} == expected.fields(), f"CHECK_INFO {info}"
    ctrl = await env.read_reg(REG["CTRL"])
    assert not ctrl & CTRL_RUN
    await env.write_reg(REG["ERR"], ERR_CHECK)
    await env.final_checks(check_monitor=False)
