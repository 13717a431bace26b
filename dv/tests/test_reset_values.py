"""Power-up waits at their reset values.

This module is outside CI. With T_RESET_CYC at 73340 and T_CKE_CYC at
183350 one initialization takes about 257,000 cycles, far more than the CI
time allows, so the CI tests program the waits to a few microseconds. You
run it with ``python3 dv/run_tests.py --long -k test_reset_values``.
"""

import cocotb

from env import params as param_sets
from env import regs
from env.top_env import Env
from tb_common import SEED, bound_table, run_traffic, wait_until

INIT_EVENTS = ("init_complete", "reset_n_rise", "cke_rise", "train_done")


@cocotb.test()
async def test_power_up_reset_values(dut):
    """Initialization with every register at its reset value, then traffic through a refresh."""
    params = param_sets.reset_params()
    env = Env(dut, params, seed=SEED, max_cycles=320_000)
    await env.start()
    events = {}
    env.add_event_listener(lambda cycle, name, phase: events.setdefault(name, cycle))

    # Check that the waits really are at their reset values
    for name in ("T_RESET_CYC", "T_CKE_CYC"):
        value = await env.read_reg(name)
        assert value == getattr(params, name), f"{name} reads {value}, reset value {getattr(params, name)}"

    # Start from the reset values, with only the bounds programmed
    start = env.cycle
    await env.bring_up(bounds=bound_table(params), program=False)
    env.log.info("initialization took %d cycles, events %s", env.cycle - start,
                 {name: events.get(name) for name in INIT_EVENTS})
    assert events["reset_n_rise"] - events["init_complete"] == 1 + params.T_RESET_CYC
    assert events["cke_rise"] - events["reset_n_rise"] == params.T_CKE_CYC

    # Run traffic through the first refresh
    status = await env.read_reg("STATUS")
    assert status & (1 << regs.STATUS_INIT_DONE), f"STATUS 0x{status:x}"
    await run_traffic(env, range(8), 20, seed=801, limit_cycles=20_000)
    await wait_until(env, lambda: env.checker.refs_done >= 1, params.tREFI // 4 + 400, "the first refresh")
    env.log.info("power-up at reset values: %d simulated cycles in all", env.cycle)
    await env.final_checks()
