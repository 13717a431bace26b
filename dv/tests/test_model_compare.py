"""Reference model against the design, command by command"""

import cocotb
from cocotb.triggers import ClockCycles

from env import params as param_sets
from model_common import model_checks, model_setup, rng_for
from tb_common import TrafficPort, line_addr


@cocotb.test()
async def test_model_single_port(dut):
    env, probe, bounds = await model_setup(dut, "ddr4_2933_jedec", max_cycles=120_000)
    start = env.cycle
    env.log.info("single port: 150 bursts of 1 to 4 lines on port 0")
    port = TrafficPort(env, 0, rng_for(1, "single"), 150, hit_rate=0.5, write_rate=0.3, lines=(1, 1, 2, 4)).start()
    await port.join()
    env.log.info("single port: traffic done in %d cycles, %d model mismatches so far", env.cycle - start,
                 probe.mismatch_count)
    problems = await model_checks(env, probe, bounds, "single_port")
    assert not problems, "\n".join(problems)


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.ALL_SETS)
async def test_model_eight_ports(dut, set_name):
    env, probe, bounds = await model_setup(dut, set_name, max_cycles=150_000)
    start = env.cycle
    env.log.info("%s: 8 ports, 50%% row hits, 20%% writes, 40 bursts each", set_name)
    ports = [TrafficPort(env, port, rng_for(2, f"{set_name}-{port}"), 40, hit_rate=0.5, write_rate=0.2).start()
             for port in range(8)]
    for port in ports:
        await port.join()
    env.log.info("%s: traffic done in %d cycles, %d model mismatches so far", set_name, env.cycle - start,
                 probe.mismatch_count)
    problems = await model_checks(env, probe, bounds, f"eight_ports_{set_name}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_model_r1_two_requestors(dut):
    """Requestor 1's WR still waits for tRCD when requestor 0's row-hit RD enters.

    The WR must not enter the FIFO before its bank allows it, so the RD is
    not held behind it. The delay from requestor 1's write to requestor 0's
    read is swept so that the read meets the WR at every point of its tRCD
    window. Every row-hit read of requestor 0 must take the unloaded open
    read latency, and the model checks every command.
    """
    env, probe, bounds = await model_setup(dut, "ddr4_2933_jedec", max_cycles=120_000)
    params = env.params
    unloaded = (8 + params.trddata_en + params.tphy_rdlat + 3) // 4
    rng = rng_for(3, "r1")
    for delay in range(0, 14):
        row = 10 + delay
        await env.axi[0].read(line_addr(env, 0, 0, row, 0), 64)
        await ClockCycles(dut.clk, 30)
        env.log.info("R1: delay %d cycles from requestor 1's write to requestor 0's row-hit read", delay)
        write = cocotb.start_soon(env.axi[1].write(line_addr(env, 1, delay % 2, row, 0), bytes(rng.getrandbits(8) for _ in range(64))))
        await ClockCycles(dut.clk, delay)
        await env.axi[0].read(line_addr(env, 0, 0, row, 1), 64)
        await write
        await ClockCycles(dut.clk, 40)

    hits = [access for access in probe.model.completed if access.req == 0 and access.klass == 0]
    slow = [access for access in hits if access.latency != unloaded]
    env.log.info("R1: %d row-hit reads of requestor 0, unloaded latency %d cycles, %d slower", len(hits), unloaded, len(slow))
    problems = await model_checks(env, probe, bounds, "r1")
    if len(hits) < 14:
        problems.append(f"only {len(hits)} row-hit reads of requestor 0 seen")
    if slow:
        problems.append(f"row-hit reads slower than {unloaded} cycles: {slow[:3]}")
    assert not problems, "\n".join(problems)
