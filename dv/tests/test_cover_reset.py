"""APB reset in the access phase of a write, and read data that outlives a short core reset"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb_common import CommandLog, TrafficPort, bound_table, run_traffic, setup, wait_until

CLOSED_READ = 1
DELAYS = range(6)
BOUND_STEP = 0x155
SHORT_RESET_CYCLES = 2
WATCH_CYCLES = 100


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


@cocotb.test()
async def test_read_data_after_short_core_reset(dut):
    """A two-cycle core reset right after a RD: its data returns before initialization and is ignored."""
    env = await setup(dut, "ddr4_2933_jedec")
    log = CommandLog(env)
    traffic = [TrafficPort(env, port, random.Random(320 + port), 200, hit_rate=0.9, write_rate=0.0).start()
               for port in range(8)]
    await ClockCycles(dut.clk, 300)
    count = len(log.of("RD"))
    await wait_until(env, lambda: len(log.of("RD")) > count, 500, "a RD on DFI")

    env.log.info("core reset for %d cycles right after the RD at clock %d", SHORT_RESET_CYCLES, log.of("RD")[-1][0])
    for port in traffic:
        port.cancel()
    dut.rst_n.value = 0
    env.in_reset = True
    await ClockCycles(dut.clk, SHORT_RESET_CYCLES)
    for sb in env.sb:
        sb.reset()
    env.adopt_dram_contents()
    dut.rst_n.value = 1
    env.in_reset = False

    env.log.info("watching read data and R channels before initialization")
    valid_clocks = 0
    r_beats = []
    for _ in range(WATCH_CYCLES):
        await FallingEdge(dut.clk)
        valid_clocks += bin(int(dut.dfi_rddata_valid.value)).count("1")
        r_beats += [port for port in range(8) if int(getattr(dut, f"axi{port}_rvalid").value)]
    env.log.info("%d read data clocks after the release, R valid on ports %s", valid_clocks, sorted(set(r_beats)))
    assert valid_clocks, "no read data came back after the reset, so the case was not reached"
    assert not r_beats, f"R beats on ports {sorted(set(r_beats))} before initialization"

    await env.bring_up(bounds=bound_table(env.params))
    err = await env.read_reg("ERR")
    assert err == 0, f"ERR reads 0x{err:x} after read data that arrived before initialization"
    await run_traffic(env, range(8), 10, seed=321, limit_cycles=40_000)
    await env.final_checks()
