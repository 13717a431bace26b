"""PHY faults, partition table, reconfiguration, init start and drain"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from env import params as param_sets
from env import regs
from env.phy_model import mr0_with_cl
from tb_common import CommandLog, TrafficPort, bound_table, line_addr, pattern, run_traffic, setup

ERR_PART = 1 << regs.ERR_PART
ERR_MISSING = 1 << regs.ERR_RD_MISSING
ERR_STRAY = 1 << regs.ERR_RD_STRAY


@cocotb.test()
@cocotb.parametrize(set_name=[param_sets.SetName.jedec, param_sets.SetName.short])
async def test_dropped_read_burst(dut, set_name):
    env = await setup(dut, set_name)
    traffic = [TrafficPort(env, port, random.Random(80 + port), 30, write_rate=0.2).start() for port in range(8)]
    await ClockCycles(dut.clk, 300)
    env.log.info("dropping the next read burst at the PHY")
    env.rank.drop_reads(1)
    for port in traffic:
        await port.join()
    dropped = sum(sb.counts["error_lines"] for sb in env.sb)
    assert dropped == 1, f"{dropped} lines ended SLVERR, expected one"
    assert int(dut.irq.value) == 1, "irq low with ERR.RD_MISSING set"
    assert await env.read_reg("ERR") == ERR_MISSING
    assert await env.read_reg("IRQ_STATUS") == 1
    await env.write_reg("ERR", ERR_MISSING)
    await ClockCycles(dut.clk, 4)
    assert int(dut.irq.value) == 0

    env.log.info("later reads on every port are still correct")
    await run_traffic(env, range(8), 20, seed=81, limit_cycles=40_000)
    await env.final_checks()


@cocotb.test()
async def test_delayed_read_burst(dut):
    env = await setup(dut, "short_timing")
    port = 3
    addr = line_addr(env, port, 0, row=6, col=9)
    env.rank.delay_reads(2)
    response = await env.axi[port].read(addr, 64)
    assert response.resp == AxiResp.SLVERR and response.data == bytes(64)
    err = await env.read_reg("ERR")
    assert err == ERR_MISSING | ERR_STRAY, f"ERR 0x{err:x}, expected RD_MISSING and RD_STRAY"
    await env.write_reg("ERR", err)
    await run_traffic(env, [port], 10, seed=82, limit_cycles=20_000)
    await env.final_checks()


@cocotb.test()
async def test_partition_table_writes(dut):
    env = await setup(dut, "short_timing")
    part = list(env.part)
    rng = random.Random(90)

    env.log.info("partition write while not drained")
    await env.write_drain_only("PART[0]", part[0], expect_error=True)
    env.log.info("ERR after a refused drain-only write: 0x%x", await env.read_reg("ERR"))
    await env.write_reg("ERR", 0xF)

    await env.drain()
    env.log.info("overlapping mask")
    await env.write_drain_only("PART[0]", part[0] | part[1], expect_error=True)
    assert await env.read_reg("PART[0]") == part[0]
    assert await env.read_reg("ERR") == ERR_PART
    await env.write_reg("ERR", ERR_PART)
    assert await env.read_reg("ERR") == 0

    env.log.info("requestor 7 gives up its banks, then a bank count of 3")
    await env.write_drain_only("PART[7]", 0)
    await env.write_drain_only("PART[3]", part[3] | 0x4000, expect_error=True)
    assert await env.read_reg("ERR") == ERR_PART
    await env.write_reg("ERR", ERR_PART)
    assert await env.read_reg("PART[3]") == part[3]

    env.log.info("requestor 3 takes the freed banks, requestor 6 keeps one bank")
    new = list(part)
    new[7] = 0
    new[3] = part[3] | part[7]
    new[6] = part[6] & -part[6]
    await env.set_partition(new)
    for port in range(8):
        assert await env.read_reg(f"PART[{port}]") == new[port]
    assert await env.read_reg("ERR") == 0
    await env.undrain()

    env.log.info("traffic on the new table")
    response = await env.axi[7].read(0, 64)
    assert response.resp == AxiResp.DECERR
    response = await env.axi[7].write(0x40, pattern(rng, 64))
    assert response.resp == AxiResp.DECERR
    response = await env.axi[3].read((1 << 31) - 64, 64)
    assert response.resp == AxiResp.OKAY
    response = await env.axi[3].read(1 << 31, 64)
    assert response.resp == AxiResp.DECERR
    response = await env.axi[6].read(1 << 29, 64)
    assert response.resp == AxiResp.DECERR
    await run_traffic(env, range(7), 20, seed=91, limit_cycles=40_000)
    assert env.checker.stats["act_by_req"][7] == 0
    await env.final_checks()


@cocotb.test()
@cocotb.parametrize(set_name=[param_sets.SetName.jedec, param_sets.SetName.short])
async def test_cl_change_while_drained(dut, set_name):
    env = await setup(dut, set_name)
    await run_traffic(env, range(8), 10, seed=100, limit_cycles=40_000)
    old = env.params
    await env.drain()

    cl = old.CL + 1
    mr = list(old.mr)
    mr[0] = mr0_with_cl(mr[0], cl)
    new = old.copy(CL=cl, trddata_en=old.trddata_en + 1, tRTW=old.tRTW + 1, mr=mr)
    env.log.info("CL %d to %d, MR0 0x%04x, trddata_en %d, tRTW %d", old.CL, cl, mr[0], new.trddata_en, new.tRTW)
    await env.write_drain_only("CL", cl)
    await env.write_drain_only("TRDDATA_EN", new.trddata_en)
    await env.write_drain_only("tRTW", new.tRTW)
    await env.write_drain_only("MR[0]", mr[0])
    env.params = new
    env.checker.set_params(new)
    await env.program_bounds(bound_table(new))
    mrs_before = env.rank.stats["mrs"]
    await env.undrain()
    assert env.rank.cl == cl, f"the DRAM still runs CL {env.rank.cl} after the drain was released"
    assert env.rank.stats["mrs"] - mrs_before == (6 if env.train_en else 7)
    assert env.checker.stats["reconfig_sequences"] == 1

    await run_traffic(env, range(8), 20, seed=101, limit_cycles=40_000)
    await env.final_checks()


@cocotb.test()
async def test_init_start_under_traffic(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    traffic = [TrafficPort(env, port, random.Random(110 + port), 25, write_rate=0.3).start() for port in range(8)]
    await ClockCycles(dut.clk, 200)
    await env.write_reg("CTRL", env.ctrl_value(init_start=True), expect_error=True)
    status = await env.read_reg("STATUS")
    assert status & (1 << regs.STATUS_INIT_DONE) and not status & (1 << regs.STATUS_INIT_BUSY), f"STATUS 0x{status:x}"
    for port in traffic:
        await port.join()
    assert env.checker.stats["init_sequences"] == 1
    await env.final_checks()


@cocotb.test()
@cocotb.parametrize(set_name=[param_sets.SetName.jedec, param_sets.SetName.short])
async def test_drain_under_traffic(dut, set_name):
    env = await setup(dut, set_name)
    draining = {"on": False, "bad": []}

    def watch(port, channel, cycle, fields):
        if not draining["on"]:
            return
        if channel == "aw":
            draining["bad"].append(f"AW accepted on port {port} in cycle {cycle} during the drain")
        if channel == "ar" and not env.sb[port].w_queue:
            draining["bad"].append(f"AR accepted on port {port} in cycle {cycle} during the drain without a write waiting for data")

    env.axi_listeners.append(watch)
    traffic = [TrafficPort(env, port, random.Random(120 + port), 40, write_rate=0.3).start() for port in range(8)]
    await ClockCycles(dut.clk, 400)
    await env.write_reg("CTRL", env.ctrl_value(drain=True))
    draining["on"] = True
    start = env.cycle
    await env.wait_status(regs.STATUS_DRAINED, limit=5000)
    env.log.info("drained %d cycles after the request", env.cycle - start)
    assert not env.rank.read_out and not env.rank.write_in, "DRAM data still in flight when drained"
    await ClockCycles(dut.clk, 300)
    draining["on"] = False
    assert not draining["bad"], "\n".join(draining["bad"])
    await env.undrain()
    for port in traffic:
        await port.join()
    await env.final_checks()


@cocotb.test()
async def test_monitor_counts_violation_in_flight(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    port = 4
    closed_read = regs.CLASS_CLOSED_RD
    await env.write_reg(f"BOUND[{port}][{closed_read}]", 6)
    first_r = []
    ar_cycle = []
    log = CommandLog(env)

    def watch(p, channel, cycle, fields):
        if p == port and channel == "r":
            first_r.append(cycle)
        if p == port and channel == "ar":
            ar_cycle.append(cycle)

    env.axi_listeners.append(watch)
    irq_rise = []

    async def watch_irq():
        while not irq_rise:
            await ClockCycles(dut.clk, 1)
            if int(dut.irq.value):
                irq_rise.append(env.cycle)

    watcher = cocotb.start_soon(watch_irq())
    response = await env.axi[port].read(line_addr(env, port, 1, row=77, col=3), 64)
    assert response.resp == AxiResp.OKAY
    await ClockCycles(dut.clk, 4)
    watcher.cancel()
    assert irq_rise, "no interrupt for an access over its bound"
    env.log.info("irq rose in cycle %d, first R beat in cycle %d", irq_rise[0], first_r[0])
    assert irq_rise[0] < first_r[0], "the violation was not reported while the access was in flight"
    assert await env.read_reg("VIOL") == 1 << port
    assert await env.read_reg(f"VIOL_CNT[{port}]") == 1
    latency = await env.read_reg(f"MAXLAT[{port}][{closed_read}]")
    rd_clock = log.of("RD")[-1][0]
    completion = (rd_clock + env.params.trddata_en + env.params.tphy_rdlat + 3) // 4
    longest = completion - (ar_cycle[0] + 3)
    env.log.info("MAXLAT %d cycles, at most %d from the AR and RD cycles", latency, longest)
    assert 6 < latency <= longest, f"MAXLAT {latency}, expected over 6 and at most {longest}"

    await env.write_reg("VIOL", 1 << port)
    await ClockCycles(dut.clk, 4)
    assert int(dut.irq.value) == 0
    await env.write_reg("CTRL", env.ctrl_value(mon_clear=True))
    assert await env.read_reg(f"VIOL_CNT[{port}]") == 0
    assert await env.read_reg(f"MAXLAT[{port}][{closed_read}]") == 0
    await env.write_reg(f"BOUND[{port}][{closed_read}]", bound_table(env.params)[port][closed_read])
    await env.final_checks()
