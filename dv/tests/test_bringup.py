"""Initialization, register reset values and re-initialization"""

import cocotb

from env import params as param_sets
from env import regs
from env.top_env import Env
from tb_common import SEED, run_traffic, setup

RO_OR_W1C = ("ID", "STATUS", "ERR", "VIOL", "IRQ_STATUS", "REF_MAX")


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_bringup(dut, set_name):
    env = await setup(dut, set_name)
    status = await env.read_reg("STATUS")
    assert status & (1 << regs.STATUS_INIT_DONE), f"STATUS 0x{status:x}"
    assert not status & (1 << regs.STATUS_INIT_BUSY), f"STATUS 0x{status:x}"
    assert env.checker.stats["init_sequences"] == 1, env.checker.report()
    assert env.checker.stats["commands"].get("MRS") == 7 and env.checker.stats["commands"].get("ZQCL") == 1, env.checker.report()
    assert await env.read_reg("CTRL") == env.ctrl_value()
    assert await env.read_reg("IRQ_STATUS") == 0
    assert int(dut.irq.value) == 0
    await env.final_checks()


@cocotb.test()
async def test_register_reset_values(dut):
    env = Env(dut, param_sets.load("ddr4_2933_jedec"), seed=SEED)
    await env.start()
    mismatches = []
    for name, value in regs.RESET.items():
        seen = await env.read_reg(name)
        if seen != value:
            mismatches.append(f"{name} reads 0x{seen:x}, reset value 0x{value:x}")
    env.log.info("%d registers read after reset, %d mismatches", len(regs.RESET), len(mismatches))
    assert not mismatches, "\n".join(mismatches)

    env.log.info("write to a read-only register and to an unmapped address")
    await env.write_reg("ID", 0, expect_error=True)
    await env.write_reg("STATUS", 0, expect_error=True)
    await env.apb.write(0x0FC, 0, error_expected=True)
    await env.apb.read(0x0FC, error_expected=True)
    await env.apb.write(regs.offset("REF_LIMIT"), 5, strb=0x3, error_expected=True)
    assert await env.read_reg("REF_LIMIT") == 0xFFFF

    env.log.info("values outside fields and below minimums")
    await env.write_reg("TPHY_WRLAT", 7, expect_error=True)
    await env.write_reg("TRDDATA_EN", 7, expect_error=True)
    await env.write_reg("tRRD_S", 3, expect_error=True)
    await env.write_reg("tCCD_S", 3, expect_error=True)
    await env.write_reg("ERR_IRQ_EN", 0x10, expect_error=True)
    assert await env.read_reg("TPHY_WRLAT") == 14
    assert await env.read_reg("tRRD_S") == 4


@cocotb.test()
async def test_reinit_while_drained(dut):
    env = await setup(dut, "short_timing")
    await run_traffic(env, range(8), 10, seed=3, limit_cycles=40_000)

    env.log.info("init start is refused while traffic may run")
    await env.write_reg("CTRL", env.ctrl_value(init_start=True), expect_error=True)

    env.log.info("drain and initialize again")
    await env.drain()
    await env.write_reg("CTRL", env.ctrl_value(init_start=True, drain=True))
    env.adopt_dram_contents()
    await env.wait_status(regs.STATUS_INIT_DONE, value=0, limit=2000)
    await env.wait_status(regs.STATUS_INIT_DONE, limit=20_000)
    await env.undrain()
    assert env.checker.stats["init_sequences"] == 2, env.checker.report()

    await run_traffic(env, range(8), 10, seed=4, limit_cycles=40_000)
    await env.final_checks()
