"""Worst constructed pattern of every flow"""

import random

import cocotb

from noc.model import bound_calc
from noc.model.mesh import SUB_AR, SUB_AW, SUB_W

from noc_common import MESH, address, pattern, print_latencies, setup

# Share of every flow's bound that the constructed pattern must reach
TARGET = 0.9
BEAT = 16


async def at_cycle(env, lead, slot, action):
    """Runs action at the falling edge of the first cycle t after now with slot(t + lead) == slot"""
    cycle = env.cycle + 2
    while env.model.slot(cycle + lead) != slot:
        cycle += 1
    done = []

    def listener(now, obs):
        if now == cycle and not done:
            action()
            done.append(now)

    env.cycle_listeners.append(listener)
    await env.wait_for(lambda: done, 4 * env.schedule.period + 8, f"cycle {cycle}")
    env.cycle_listeners.remove(listener)
    return cycle


async def connection_pattern(env, req, ch, rng):
    """Both flows of one connection: three request heads, then two response heads, eligible together at the
    cycle that waits longest for the m-th slot"""
    master = env.axi[req]
    write_if, read_if = master.write_if, master.read_if
    ni = env.model.reqs[req]
    port = MESH.mst(req, ch)
    conn = MESH.conn(req, ch)
    request, response = MESH.flow(conn, False), MESH.flow(conn, True)
    request_e = bound_calc.worst_eligible(env.schedule, request)
    response_e = bound_calc.worst_eligible(env.schedule, response)

    # Hold R and B at the master port until both heads can be made together
    env.mem.hold(port, "r")
    env.mem.hold(port, "b")

    # Send the AW of a one-beat write on its own, holding its W beat back
    write_if.w_channel.pause = True
    first = cocotb.start_soon(master.write(address(req, ch, 0x100), pattern(rng, BEAT), awid=ch))
    await env.wait_for(lambda: ni.aw_order and not ni.inject.queues[ch][SUB_AW], 400, "first AW sent")

    # Queue an AR and a second AW behind the held W, then present all three in one cycle
    read_if.ar_channel.pause = True
    write_if.aw_channel.pause = True
    read = cocotb.start_soon(master.read(address(req, ch, 0x200), BEAT, arid=ch))
    second = cocotb.start_soon(master.write(address(req, ch, 0x300), pattern(rng, BEAT), awid=ch))
    await env.wait_for(lambda: read_if.ar_channel.count() and write_if.aw_channel.count(), 50, "AR and AW queued")

    def present_requests():
        read_if.ar_channel.pause = False
        write_if.aw_channel.pause = False
        write_if.w_channel.pause = False

    await at_cycle(env, 2, request_e, present_requests)
    await env.wait_for(lambda: not any(ni.inject.queues[ch][sub] for sub in (SUB_AR, SUB_AW, SUB_W)), 400,
                       f"request heads of connection {conn} sent")

    # Release R and B of the first write and the read in one cycle
    state = env.mem.ports[port]
    await env.wait_for(lambda: state.beats and state.b_queue and state.b_queue[0][0] <= env.cycle, 600,
                       f"R and B waiting at master port {port}")

    def present_responses():
        env.mem.hold(port, "r", False)
        env.mem.hold(port, "b", False)

    await at_cycle(env, 3, response_e, present_responses)
    for task in (first, read, second):
        result = await task
        assert result.resp == 0, f"connection {conn}: response {result.resp}"


async def requestor_patterns(env, req):
    rng = random.Random(61 + req)
    for ch in range(MESH.num_ch):
        await connection_pattern(env, req, ch, rng)
    env.log.info("requestor %d: patterns of its four connections done", req)


@cocotb.test()
async def test_worst_pattern_reaches_bound(dut):
    """On the reset schedule the constructed pattern of every flow reaches at least 90% of its bound (figure:
    worst latency of every flow against its bound)"""
    env = await setup(dut, max_cycles=30_000)
    tasks = [cocotb.start_soon(requestor_patterns(env, req)) for req in range(MESH.num_req)]
    for task in tasks:
        await task
    print_latencies(env, "constructed worst pattern on the reset schedule")
    await env.final_checks()

    short = []
    for flow, count, worst, bound in env.latency_table():
        if worst < TARGET * bound:
            short.append(f"{MESH.flow_name(flow)} {worst} of {bound}")
    reached = min(worst / bound for _, _, worst, bound in env.latency_table())
    env.log.info("lowest share of the bound over the 64 flows: %.1f%% (target %d%%)", 100 * reached, 100 * TARGET)
    assert not short, f"flows below {100 * TARGET:.0f}% of their bound: {short}"
