"""Data-bus utilization with every port streaming row-hit reads"""

import cocotb
from cocotb.triggers import ClockCycles

from env.params import RESET_PART
from tb_common import setup

TARGET = 0.60
WARM_UP_CYCLES = 400
WINDOW_CYCLES = 3000
BURST_BYTES = 256


@cocotb.test()
async def test_row_hit_read_utilization(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    assert env.part == RESET_PART, "the utilization figure is defined on the reset partition table"
    running = {"on": True}

    async def stream(port, worker, workers):
        master = env.axi[port]
        index = worker
        while running["on"]:
            await master.read((index * BURST_BYTES) % 16384, BURST_BYTES)
            index += workers

    tasks = [cocotb.start_soon(stream(port, worker, 4)) for port in range(8) for worker in range(4)]
    await ClockCycles(dut.clk, WARM_UP_CYCLES)
    env.rank.mark()
    acts = env.rank.stats["acts"]
    refreshes = env.rank.stats["refreshes"]
    start = env.cycle
    await ClockCycles(dut.clk, WINDOW_CYCLES)
    utilization = env.rank.utilization()
    window = env.cycle - start
    acts = env.rank.stats["acts"] - acts
    refreshes = env.rank.stats["refreshes"] - refreshes
    running["on"] = False
    for task in tasks:
        await task

    env.log.info("data-bus utilization %.1f%% over %d cycles (%d ACT, %d REF in the window), target at least %.0f%%",
                 100 * utilization, window, acts, refreshes, 100 * TARGET)
    print(f"UTILIZATION {100 * utilization:.1f}% over {window} cycles, target at least {100 * TARGET:.0f}%")
    await env.final_checks()
    assert utilization >= TARGET, f"data-bus utilization {100 * utilization:.1f}% is below the {100 * TARGET:.0f}% target"
