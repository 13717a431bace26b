"""Inject unit tests on bfy_noc_inject, one build per node kind."""

import os

import cocotb

from inject_env import InjectBench, spread_table, uneven_table
from inject_model import LAT_MAX, SLOTS

KIND = os.environ.get("INJECT_KIND", "req")


def payload_kinds():
    return ["AR", "AW", "W"] if KIND == "req" else ["R", "B"]


def expect_traffic(bench, credit_only=False):
    for kind in payload_kinds():
        bench.expect(f"{kind} flits sent", bench.stats[f"flit_{kind}"] > 0)
    if credit_only:
        bench.expect("credit-only flits sent", bench.stats["flit_credit"] > 0)
    bench.expect("latencies reported", bench.stats["latencies"] > 0)


async def new_bench(dut, seed, name):
    bench = InjectBench(dut, seed, f"{KIND}.{name}")
    await bench.start()
    return bench


@cocotb.test()
async def test_spread_schedule(dut):
    """Three slots per connection over period 32 and random traffic, every flit and event compared."""
    bench = await new_bench(dut, 101, "spread")
    bench.head_rate = 0.03
    bench.config.bound = [bench.model.delay[c] + bench.rng.randrange(8, 40) for c in range(bench.conns)]
    await bench.run(3000)
    expect_traffic(bench, credit_only=True)
    bench.expect("violations counted", bench.stats["violations"] > 0)
    bench.finish()


@cocotb.test()
async def test_uneven_restarts(dut):
    """Uneven tables and period changes, each loaded after a drain and started with a restart pulse."""
    bench = await new_bench(dut, 102, "uneven")
    rng = bench.rng
    conns = bench.conns
    bench.config.table = uneven_table(rng, conns, SLOTS)
    await bench.run(400)
    for period in (13, conns + 1, 32, 7, conns, 25):
        await bench.drain()
        table = uneven_table(rng, conns, period)
        bench.log.info(f"{bench.name}: period {period}, table {table[:period]}")
        await bench.restart(table, period)
        await bench.run(500)
    bench.expect("six restarts", bench.stats["restarts"] == 6)
    expect_traffic(bench)
    bench.finish()


@cocotb.test()
async def test_restart_in_traffic(dut):
    """Start pulses while flits are waiting: the counter restarts and the slot rule still holds."""
    bench = await new_bench(dut, 103, "restart_traffic")
    bench.config.table = uneven_table(bench.rng, bench.conns, 20)
    bench.config.period = 20
    bench.head_rate = 0.5
    for _ in range(8):
        await bench.run(bench.rng.randrange(30, 200))
        bench.start_next = True
        bench.stats["restarts"] += 1
    await bench.run(200)
    expect_traffic(bench)
    bench.finish()


@cocotb.test()
async def test_credit_wait(dut):
    """Slow credit returns: heads wait for credits and become eligible from the cycle after a return."""
    bench = await new_bench(dut, 104, "credit_wait")
    bench.head_rate = 0.9
    bench.arrive_rate = 0.08
    bench.return_wait = 80
    bench.config.bound = [bench.model.delay[c] + 30 for c in range(bench.conns)]
    await bench.run(4000)
    bench.expect("heads waited for a credit", bench.stats["credit_blocked"] > 100)
    expect_traffic(bench)
    bench.finish()


@cocotb.test()
async def test_violation_low_bound(dut):
    """Bounds at, below and just above the path delay, changed while heads wait, monitor toggled."""
    bench = await new_bench(dut, 105, "violation")
    rng = bench.rng
    bench.head_rate = 0.6
    bench.mon_toggle = 0.01
    for round_index in range(8):
        bound = []
        for c in range(bench.conns):
            delay = bench.model.delay[c]
            bound.append(rng.choice([0, delay - 1, delay, delay + 1, delay + 3, delay + 12, LAT_MAX]))
        bench.config.bound = bound
        bench.log.info(f"{bench.name}: bounds {bound}")
        await bench.run(400)
    bench.expect("violations counted", bench.stats["violations"] > 20)
    expect_traffic(bench)
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets at random points of busy traffic, with heads waiting from the first cycle after each."""
    bench = await new_bench(dut, 106, "reset")
    table = spread_table(bench.conns, SLOTS, 3)
    table[1] = 0
    bench.config.table = table
    for _ in range(4):
        await bench.run(bench.rng.randrange(100, 600))
        await bench.reset(bench.rng.randrange(1, 5))
        saved = bench.head_rate
        bench.head_rate = 1.0
        await bench.run(3)
        bench.head_rate = saved
    await bench.run(300)
    bench.expect("four resets", bench.stats["resets"] == 4)
    expect_traffic(bench)
    bench.finish()


@cocotb.test()
async def test_short_periods(dut):
    """Periods 1 and 2, where a decision falls in every cycle."""
    bench = await new_bench(dut, 107, "short")
    await bench.run(50)
    for period, table in ((1, [2]), (2, [1, 0]), (1, [0]), (3, [None, 1, 1])):
        await bench.drain()
        await bench.restart(table + [None] * (SLOTS - len(table)), period)
        bench.head_rate = 0.8
        await bench.run(400)
    expect_traffic(bench)
    bench.finish()


@cocotb.test()
async def test_credit_only(dut):
    """No heads: every slot with credits owed carries a credit-only flit."""
    bench = await new_bench(dut, 108, "credit_only")
    bench.offer = False
    bench.free_rate = 0.2
    bench.arrive_rate = 0.5
    await bench.run(2000)
    bench.expect("credit-only flits sent", bench.stats["flit_credit"] > 50)
    bench.expect("no payload flit", bench.stats["pops"] == 0)
    bench.expect("credits carried", bench.stats["carried"] > 50)
    bench.finish()
