"""APB reset during the access phase of a register write"""

import random

import cocotb
from cocotb.triggers import FallingEdge

from tb_common import TrafficPort, setup

CLOSED_READ = 1
DELAYS = range(6)
BOUND_STEP = 0x155


def signals(dut):
    return int(dut.apb_psel.value), int(dut.apb_penable.value), int(dut.apb_pready.value)


@cocotb.test()
async def test_apb_reset_in_access_phase(dut):
    """presetn is asserted 0 to 5 pclk cycles into the access phase of a BOUND write, with traffic on every port."""
    env = await setup(dut, "short_timing")
    traffic = [TrafficPort(env, port, random.Random(310 + port), 30, write_rate=0.3).start() for port in range(8)]
    problems = []
    waiting_resets = 0

    for delay in DELAYS:
        name = f"BOUND[{delay % 8}][{CLOSED_READ}]"
        old = await env.read_reg(name)
        new = old + BOUND_STEP
        cocotb.start_soon(env.write_reg(name, new))

        # Values between edges are what the next rising edge samples.
        await FallingEdge(dut.pclk)
        while signals(dut)[:2] != (1, 1):
            await FallingEdge(dut.pclk)
        answered = False
        for _ in range(delay):
            answered = answered or signals(dut)[2] == 1
            await FallingEdge(dut.pclk)
        psel, penable, pready = signals(dut)
        answered = answered or pready == 1
        in_transfer = psel == 1 and penable == 1 and not answered
        waiting_resets += in_transfer and delay > 0
        env.log.info("delay %d: presetn asserted with psel %d penable %d pready %d, answered before: %s",
                     delay, psel, penable, pready, answered)
        await env.apb_reset(cycles=3)

        value = await env.read_reg(name)
        env.log.info("delay %d: %s reads 0x%x (old 0x%x, new 0x%x)", delay, name, value, old, new)
        if value not in (old, new):
            problems.append(f"delay {delay}: {name} reads 0x{value:x}, neither old 0x{old:x} nor new 0x{new:x}")
        if answered and value != new:
            problems.append(f"delay {delay}: the core answered the write, yet {name} kept 0x{value:x}")
        await env.write_reg(name, old)

    env.log.info("%d resets landed while a sampled access waited for pready", waiting_resets)
    if not waiting_resets:
        problems.append("no reset landed while a sampled access phase waited for pready")
    for port in traffic:
        await port.join()
    assert not problems, "\n".join(problems)
    await env.final_checks()
