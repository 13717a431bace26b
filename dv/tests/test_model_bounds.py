"""Every access within the calculator's bound, with the monitor registers against the model"""

import cocotb

from model_common import Hammer, model_checks, model_setup, rng_for
from tb_common import TrafficPort


@cocotb.test()
@cocotb.parametrize(set_name=["ddr4_2933_jedec", "short_timing"])
async def test_bounds_adversarial(dut, set_name):
    """Ports 0 and 7 run 50% row hits and 20% writes; ports 1 to 6 alternate reads and writes that each need an ACT."""
    env, probe, bounds = await model_setup(dut, set_name, max_cycles=150_000)
    start = env.cycle
    victims = [TrafficPort(env, port, rng_for(4, f"{set_name}-{port}"), 60, hit_rate=0.5, write_rate=0.2).start()
               for port in (0, 7)]
    hammers = [Hammer(env, port, rng_for(5, f"{set_name}-{port}"), 80).start() for port in range(1, 7)]
    for worker in victims + hammers:
        await worker.join()
    env.log.info("%s: adversarial traffic done in %d cycles, %d refreshes", set_name, env.cycle - start,
                 len(probe.model.refreshes))
    problems = await model_checks(env, probe, bounds, f"adversarial_{set_name}")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_bounds_random_reads_writes(dut):
    """Eight ports at 50% row hits and 20% writes through several refreshes of the shortened set."""
    env, probe, bounds = await model_setup(dut, "short_timing", max_cycles=150_000)
    ports = [TrafficPort(env, port, rng_for(6, f"random-{port}"), 80, hit_rate=0.5, write_rate=0.2).start()
             for port in range(8)]
    for port in ports:
        await port.join()
    env.log.info("random: %d refreshes during the traffic", len(probe.model.refreshes))
    problems = await model_checks(env, probe, bounds, "random")
    assert not problems, "\n".join(problems)
