"""Eight-port random traffic, backpressure and stalled masters"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from env import params as param_sets
from tb_common import TrafficPort, bound_table, clear_backpressure, run_traffic, set_backpressure, setup

BURSTS_PER_PORT = 40


def report_latency(env):
    for sb in env.sb:
        reads = [end - start for start, end, _ in sb.read_latencies]
        writes = [end - start for start, end, _ in sb.write_latencies]
        env.log.info("port %d: %d reads, AR to last R max %s cycles; %d writes, AW to B max %s cycles",
                     sb.port, len(reads), max(reads, default="-"), len(writes), max(writes, default="-"))


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_random_traffic(dut, set_name):
    env = await setup(dut, set_name)
    table = bound_table(env.params)
    for port in range(8):
        for klass in range(4):
            assert await env.read_reg(f"BOUND[{port}][{klass}]") == table[port][klass]
    start = env.cycle
    await run_traffic(env, range(8), BURSTS_PER_PORT, seed=11, limit_cycles=60_000, hit_rate=0.5, write_rate=0.2)
    env.log.info("%s: %d simulated cycles of traffic", set_name, env.cycle - start)
    report_latency(env)
    values = await env.final_checks()
    assert all(count == 0 for count in values["VIOL_CNT"]), f"bound violations {values['VIOL_CNT']}"


@cocotb.test()
async def test_random_backpressure(dut):
    env = await setup(dut, "short_timing")
    set_backpressure(env, random.Random(5), busy=0.4)
    await run_traffic(env, range(8), 30, seed=12, limit_cycles=80_000, hit_rate=0.5, write_rate=0.3)
    clear_backpressure(env)
    report_latency(env)
    await env.final_checks()


async def stall_run(env, stall_cycles):
    """Ports 1 to 7 run the same traffic in both runs, from the same cycle after T0. Port 0 reads eight
    single lines, which fit its read-return buffer, so its DRAM traffic is the same whether or not it
    holds RREADY low."""
    await env.wait_for_cycle(env.checker.t0_low + 300)
    master = env.axi[0]
    if stall_cycles:
        master.read_if.r_channel.pause = True
    victim = TrafficPort(env, 0, random.Random(21), 8, hit_rate=0.5, write_rate=0.0, lines=(1,), workers=8).start()
    others = [TrafficPort(env, port, random.Random(100 + port), 30, hit_rate=0.5, write_rate=0.2).start() for port in range(1, 8)]
    start = env.cycle
    if stall_cycles:
        await ClockCycles(env.dut.clk, stall_cycles)
        assert victim.done == 0, "port 0 completed a read while RREADY was low"
        env.log.info("RREADY of port 0 released after %d cycles", env.cycle - start)
        master.read_if.r_channel.pause = False
    for port in others + [victim]:
        await port.join()
    report_latency(env)
    await env.final_checks()
    return {sb.port: [(begin - start, end - begin) for begin, end, _ in sb.read_latencies] for sb in env.sb}


@cocotb.test()
async def test_rready_stall_isolation(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    env.log.info("run without the stall")
    free = await stall_run(env, 0)
    env.log.info("run again after a core reset, with RREADY of port 0 low for 4000 cycles")
    await env.reinitialize(bounds=bound_table(env.params))
    stalled = await stall_run(env, 4000)
    changed = []
    for port in range(1, 8):
        env.log.info("port %d: read latency max %d free, %d with port 0 stalled",
                     port, max(lat for _, lat in free[port]), max(lat for _, lat in stalled[port]))
        if free[port] != stalled[port]:
            first = next(index for index, pair in enumerate(zip(free[port], stalled[port])) if pair[0] != pair[1])
            changed.append(f"port {port} read {first}: (AR cycle, latency) {free[port][first]} free, {stalled[port][first]} stalled")
    assert not changed, "read latencies changed while port 0 held RREADY low:\n" + "\n".join(changed)


@cocotb.test()
async def test_bready_held_low(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    master = env.axi[3]
    master.write_if.b_channel.pause = True
    writer = TrafficPort(env, 3, random.Random(31), 16, hit_rate=0.5, write_rate=1.0, workers=16).start()
    others = [TrafficPort(env, port, random.Random(200 + port), 20, write_rate=0.3).start() for port in (0, 1, 2, 4, 5, 6, 7)]
    await ClockCycles(dut.clk, 3000)
    accepted = env.sb[3].counts["writes"]
    env.log.info("port 3 accepted %d write bursts with BREADY low", accepted)
    assert accepted == 8, f"port 3 accepted {accepted} write bursts with B held, expected the 8 it may hold outstanding"
    master.write_if.b_channel.pause = False
    for port in others + [writer]:
        await port.join()
    report_latency(env)
    await env.final_checks()
