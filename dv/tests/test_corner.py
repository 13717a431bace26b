"""Directed corner cases of the scheduler, refresh and port stream"""

import random

import cocotb
from cocotb.triggers import ClockCycles, Event
from cocotbext.axi import AxiProt, AxiResp
from cocotbext.axi.axi_master import AxiWriteRespCmd

from env import params as param_sets
from env import regs
from env.address import owned_banks, owner_of
from tb_common import CommandLog, TrafficPort, line_addr, pattern, setup, wait_until


class ArLog:
    """AR and AW handshake cycles per port"""

    def __init__(self, env):
        self.ar = {port: [] for port in range(8)}
        self.w_last = {port: [] for port in range(8)}
        env.axi_listeners.append(self.feed)

    def feed(self, port, channel, cycle, fields):
        if channel == "ar":
            self.ar[port].append(cycle)
        elif channel == "w" and fields[2]:
            self.w_last[port].append(cycle)


def first_command(log, name, bank, since):
    for clock, command in log.commands:
        if clock >= since and command["cmd"] == name and command.get("bank") == bank:
            return clock
    return None


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_r1_two_requestors(dut, set_name):
    """A row-hit read of requestor 0 must not wait behind requestor 1's write that is still short of tRCD."""
    env = await setup(dut, set_name)
    p = env.params
    log = CommandLog(env)
    ars = ArLog(env)
    rng = random.Random(41)
    port_a, port_b = 0, 1
    bank_a = owned_banks(env.part[port_a])[0]
    bank_b = owned_banks(env.part[port_b])[0]
    hit = line_addr(env, port_a, 0, row=5, col=0)

    async def hit_read():
        """AR cycle of port 0's row-hit read and the clock of its RD"""
        count = len(ars.ar[port_a])
        await env.axi[port_a].read(hit, 64)
        ar_cycle = ars.ar[port_a][count]
        return ar_cycle, first_command(log, "RD", bank_a, 4 * ar_cycle)

    await env.axi[port_a].read(hit, 64)
    await env.axi[port_b].read(line_addr(env, port_b, 0, row=7, col=0), 64)
    ar_cycle, rd_clock = await hit_read()
    # An idle port's read line enters its stream one cycle after AR and its generator two cycles later.
    solo = rd_clock - 4 * (ar_cycle + 5)
    env.log.info("row-hit read alone: RD %d clocks after its entry clock", solo)

    failures = []
    inside = 0
    for delay in range(0, 24):
        await env.axi[port_a].read(hit, 64)
        writes = len(ars.w_last[port_b])
        write = cocotb.start_soon(env.axi[port_b].write(line_addr(env, port_b, 0, row=100 + delay, col=0), pattern(rng, 64)))
        await wait_until(env, lambda: len(ars.w_last[port_b]) > writes, 2000, "write data")
        w_cycle = ars.w_last[port_b][-1]
        await ClockCycles(dut.clk, delay)
        ar_cycle, rd_clock = await hit_read()
        await write
        act_b = first_command(log, "ACT", bank_b, 4 * w_cycle)
        wr_b = first_command(log, "WR", bank_b, 4 * w_cycle)
        if log.of("REF", since=4 * w_cycle - 400):
            env.log.info("delay %d: refresh in the window, not counted", delay)
            continue
        entry_a = 4 * (ar_cycle + 5)
        entry_b = max(act_b + p.tRCD, 4 * (act_b // 4 + 2))
        env.log.info("delay %d: B ACT %d, B WR entry %d, A entry %d, A RD %d, B WR %d",
                     delay, act_b, entry_b, entry_a, rd_clock, wr_b)
        if entry_a > entry_b:
            continue
        if act_b < entry_a:
            inside += 1
        if rd_clock - entry_a > solo:
            failures.append(f"A entered at clock {entry_a}, before B's WR could enter at {entry_b}, "
                            f"and issued its RD at {rd_clock}, {rd_clock - entry_a - solo} clocks late (B's WR at {wr_b})")
    env.log.info("%d placements with A's read entering between B's ACT and B's WR entry", inside)
    assert inside >= 1, "no placement hit the window between B's ACT and B's WR entry"
    assert not failures, "\n".join(failures)
    await env.final_checks()


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_four_acts_in_tfaw(dut, set_name):
    env = await setup(dut, set_name)
    log = CommandLog(env)
    p = env.params
    seen = 0
    for trial in range(4):
        start = 4 * env.cycle
        tasks = [cocotb.start_soon(env.axi[port].read(line_addr(env, port, trial % 2, row=20 + trial, col=trial), 64)) for port in range(5)]
        for task in tasks:
            await task
        acts = log.of("ACT", since=start)
        if log.of("REF", since=start):
            env.log.info("trial %d: refresh in the window, not counted", trial)
            continue
        assert len(acts) == 5, f"expected five ACTs, saw {len(acts)}"
        clocks = [clock for clock, _ in acts]
        owners = {owner_of(env.part, command["bank"]) for _, command in acts[:4]}
        env.log.info("trial %d: ACT clocks %s", trial, [clock - clocks[0] for clock in clocks])
        assert len(owners) == 4, "the first four ACTs are not from four requestors"
        assert clocks[3] - clocks[0] < p.tFAW, "the first four ACTs do not fall in one tFAW window"
        assert clocks[4] - clocks[0] >= p.tFAW
        seen += 1
    assert seen >= 2
    await env.final_checks()


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_read_write_turnaround_one_group(dut, set_name):
    env = await setup(dut, set_name)
    log = CommandLog(env)
    p = env.params
    reader = TrafficPort(env, 0, random.Random(51), 60, hit_rate=0.9, write_rate=0.0, workers=4, rows=4).start()
    writer = TrafficPort(env, 4, random.Random(52), 60, hit_rate=0.9, write_rate=1.0, workers=4, rows=4).start()
    await reader.join()
    await writer.join()

    group0 = [(clock, command["cmd"]) for clock, command in log.commands if command["cmd"] in ("RD", "WR") and command["bank"] >> 2 == 0]
    rd_wr = [b[0] - a[0] for a, b in zip(group0, group0[1:]) if a[1] == "RD" and b[1] == "WR"]
    wr_rd = [b[0] - a[0] for a, b in zip(group0, group0[1:]) if a[1] == "WR" and b[1] == "RD"]
    env.log.info("RD to WR in group 0: %d times, closest %s nCK (tRTW %d); WR to RD: %d times, closest %s nCK (CWL + 4 + tWTR_L %d)",
                 len(rd_wr), min(rd_wr, default="-"), p.tRTW, len(wr_rd), min(wr_rd, default="-"), p.CWL + 4 + p.tWTR_L)
    assert len(rd_wr) >= 5 and len(wr_rd) >= 5, "too few turnarounds in one bank group"
    await env.final_checks()


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_refresh_due_with_closed_write_waiting(dut, set_name):
    env = await setup(dut, set_name)
    log = CommandLog(env)
    ars = ArLog(env)
    rng = random.Random(61)
    checker = env.checker
    port = 2
    bank = owned_banks(env.part[port])[0]
    await env.axi[port].write(line_addr(env, port, 0, row=1, col=0), pattern(rng, 64))

    caught = 0
    for offset in (-12, -8, -6, -4, -3, -2, -1, 0):
        k = checker.refs_done + 1
        due = checker._due_cycle(checker.t0_low, k)
        if due - env.cycle < 60:
            k += 1
            due = checker._due_cycle(checker.t0_low, k)
        await ClockCycles(dut.clk, due + offset - env.cycle - 6)
        addr = line_addr(env, port, 0, row=100 + offset, col=0)
        response = await env.axi[port].write(addr, pattern(rng, 64))
        assert response.resp == AxiResp.OKAY
        w_done = ars.w_last[port][-1]
        refs = [clock for clock, _ in log.of("REF", since=4 * (due - 2))]
        act = first_command(log, "ACT", bank, 4 * w_done)
        env.log.info("offset %d: data complete in cycle %d, due %d, REF at %s, ACT at cycle %s",
                     offset, w_done, due, [clock // 4 for clock in refs], act // 4 if act else None)
        if refs and act and w_done < due and act > refs[0]:
            caught += 1
    env.log.info("%d writes were waiting for PRE or ACT when their refresh fell due", caught)
    assert caught >= 2
    values = await env.final_checks()
    assert values["REF_MAX"] > 0


@cocotb.test()
async def test_copy_engine_with_drain(dut):
    """AW first, then AR, W fed from the read data, with a drain requested while the write waits."""
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(71)
    port = 6
    master = env.axi[port]
    source = line_addr(env, port, 0, row=3, col=1)
    target = line_addr(env, port, 1, row=4, col=2)
    data = pattern(rng, 128)
    await master.write(source, data)

    env.log.info("AW for the copy target, no W yet")
    wif = master.write_if
    awid = 5
    done = Event()
    aw = wif.aw_channel._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, target, 7, 4, 1
    wif.active_id[awid] += 1
    wif.in_flight_operations += 1
    wif._idle.clear()
    wif.tag_context_manager.start_cmd(awid, AxiWriteRespCmd(target, 128, 4, 8, AxiProt.NONSECURE, [8], done))
    await wif.aw_channel.send(aw)
    await wait_until(env, lambda: env.sb[port].counts["writes"] == 2, 500, "AW handshake")

    env.log.info("drain requested while the write waits for its data")
    await env.write_reg("CTRL", env.ctrl_value(drain=True))
    status = await env.read_reg("STATUS")
    assert not status & (1 << regs.STATUS_DRAINED), "drained with a write burst still waiting for W"

    env.log.info("AR of the copy source is accepted during the drain")
    response = await master.read(source, 128)
    assert response.resp == AxiResp.OKAY and response.data == data

    env.log.info("W fed from the read data")
    for beat in range(8):
        w = wif.w_channel._transaction_obj()
        w.wdata = int.from_bytes(response.data[16 * beat:16 * beat + 16], "little")
        w.wstrb = 0xFFFF
        w.wlast = int(beat == 7)
        await wif.w_channel.send(w)
    await done.wait()
    assert done.data.resp == AxiResp.OKAY
    await env.wait_status(regs.STATUS_DRAINED, limit=2000)

    env.log.info("ports refuse new addresses while drained")
    blocked = cocotb.start_soon(master.read(target, 128))
    await ClockCycles(dut.clk, 200)
    assert not blocked.done(), "a read was accepted while drained"
    await env.undrain()
    response = await blocked
    assert response.data == data
    await env.final_checks()
