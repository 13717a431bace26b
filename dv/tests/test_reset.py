"""Core reset and APB reset, each alone under traffic, and accesses right after them"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import regs
from tb_common import TrafficPort, bound_table, line_addr, pattern, run_traffic, setup

READY_VALID = ("awready", "wready", "bvalid", "arready", "rvalid")


def closed_outputs(dut):
    """AXI ready and valid outputs that are high, and DFI outputs out of their reset state"""
    wrong = []
    for port in range(8):
        for name in READY_VALID:
            if int(getattr(dut, f"axi{port}_{name}").value):
                wrong.append(f"axi{port}_{name}")
    return wrong


def dfi_not_reset(dut):
    wrong = []
    if int(dut.dfi_reset_n.value) != 0:
        wrong.append("dfi_reset_n")
    if int(dut.dfi_cke.value) != 0:
        wrong.append("dfi_cke")
    if int(dut.dfi_cs_n.value) != 0xF:
        wrong.append("dfi_cs_n")
    if int(dut.dfi_wrdata_en.value) or int(dut.dfi_rddata_en.value):
        wrong.append("data enables")
    return wrong


@cocotb.test()
async def test_core_reset_under_traffic(dut):
    env = await setup(dut, "short_timing")
    rng = random.Random(130)
    traffic = [TrafficPort(env, port, random.Random(130 + port), 200, write_rate=0.3).start() for port in range(8)]
    await ClockCycles(dut.clk, 700)
    busy = sum(not sb.idle() for sb in env.sb)
    env.log.info("core reset with %d ports busy, %d RD and %d WR so far", busy, env.rank.stats["reads"], env.rank.stats["writes"])
    assert busy >= 4

    for port in traffic:
        port.cancel()
    problems = []
    dut.rst_n.value = 0
    env.in_reset = True
    await FallingEdge(dut.clk)
    for _ in range(120):
        problems += [f"cycle {env.cycle}: {name} high in reset" for name in closed_outputs(dut)]
        problems += [f"cycle {env.cycle}: {name} in reset" for name in dfi_not_reset(dut)]
        await FallingEdge(dut.clk)

    env.log.info("APB accesses while the core is in reset end PSLVERR")
    read_value = await env.read_reg("CL", expect_error=True)
    assert read_value == 0, f"read in reset returned 0x{read_value:x}"
    await env.write_reg("BOUND[0][0]", 0x55, expect_error=True)

    for sb in env.sb:
        sb.reset()
    env.adopt_dram_contents()
    env.log.info("core reset released with requests waiting on ports 0 and 1")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    env.in_reset = False
    data = pattern(rng, 64)
    early_read = cocotb.start_soon(env.axi[0].read(line_addr(env, 0, 0, row=2, col=2), 64))
    early_write = cocotb.start_soon(env.axi[1].write(line_addr(env, 1, 0, row=2, col=2), data))
    for _ in range(200):
        await FallingEdge(dut.clk)
        problems += [f"cycle {env.cycle}: {name} high before initialization" for name in closed_outputs(dut) if "ready" in name]
    assert not problems, "\n".join(problems[:20])

    assert await env.read_reg("CL") == 21, "CL did not return to its reset value"
    assert await env.read_reg("STATUS") == 0
    await env.bring_up(bounds=bound_table(env.params))
    response = await early_write
    assert response.resp == 0
    response = await early_read
    assert response.resp == 0
    await run_traffic(env, range(8), 20, seed=131, limit_cycles=40_000)
    await env.final_checks()


@cocotb.test()
async def test_apb_reset_mid_transfer(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    traffic = [TrafficPort(env, port, random.Random(140 + port), 30, write_rate=0.3).start() for port in range(8)]
    await ClockCycles(dut.clk, 200)
    old = await env.read_reg("BOUND[2][1]")
    new = old ^ 0x0155

    env.log.info("APB reset in the access phase of a BOUND write")
    cocotb.start_soon(env.write_reg("BOUND[2][1]", new))
    while not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
        await RisingEdge(dut.pclk)
    await FallingEdge(dut.pclk)
    await env.apb_reset(cycles=4, release=False)

    env.log.info("APB read started in the first cycle after the release")
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1
    first = cocotb.start_soon(env.read_reg("BOUND[2][1]"))
    held = []
    for _ in range(2):
        await FallingEdge(dut.pclk)
        held.append(int(dut.apb_pready.value))
    assert held == [0, 0], f"apb_pready {held} in the first two pclk cycles after the APB reset"
    value = await first
    assert value in (old, new), f"BOUND[2][1] reads 0x{value:x}, neither the old 0x{old:x} nor the new 0x{new:x}"
    env.log.info("the interrupted write %s", "was performed" if value == new else "was not performed")

    await env.write_reg("BOUND[2][1]", old)
    assert await env.read_reg("BOUND[2][1]") == old
    for port in traffic:
        await port.join()
    status = await env.read_reg("STATUS")
    assert status & (1 << regs.STATUS_INIT_DONE)
    await env.final_checks()
