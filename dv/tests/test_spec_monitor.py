"""Latency monitor cases of the interface specification with constructed timing"""

import random

import cocotb
from cocotb.triggers import RisingEdge

from env import regs
from env.address import owned_banks, unmap
from model_common import model_setup, settle
from tb_common import LINE, TrafficPort, pattern

READ_CLASSES = (regs.CLASS_OPEN_RD, regs.CLASS_CLOSED_RD)
WRITE_CLASSES = (regs.CLASS_OPEN_WR, regs.CLASS_CLOSED_WR)
SATURATE = 0xFFFF
VIOL_DELAY = 2
IRQ_DELAY = 1


class Problems(list):
    def check(self, condition, text):
        if not condition:
            self.append(text)


async def read_write_pair(env, probe, port, rng, read_row, write_row):
    """One read and one write of a port, each to another row of its own bank; returns their model accesses"""
    mask = env.part[port]
    banks = owned_banks(mask)
    await env.refresh_quiet(margin=400)
    await RisingEdge(env.dut.clk)
    count = len(probe.model.accesses)
    read = cocotb.start_soon(env.axi[port].read(unmap(mask, banks[0], read_row, 5), LINE))
    write = cocotb.start_soon(env.axi[port].write(unmap(mask, banks[1], write_row, 9), pattern(rng, LINE)))
    await read
    await write
    assert await settle(env, probe), "the model still holds accesses after the pair"
    pair = [access for access in probe.model.accesses[count:] if access.req == port]
    assert len(pair) == 2, f"expected one read and one write access, the model holds {pair}"
    read_access = next(access for access in pair if not access.write)
    write_access = next(access for access in pair if access.write)
    env.log.info("pair: read start %d done %d class %d, write start %d done %d class %d",
                 read_access.start, read_access.completion, read_access.klass,
                 write_access.start, write_access.completion, write_access.klass)
    return read_access, write_access


def first_excess(access, bound):
    """Cycle in which the age of an oldest access first passes its bound, or None"""
    if access.latency <= bound:
        return None
    return access.start + bound + 1


@cocotb.test()
async def test_read_and_write_exceed_in_one_cycle(dut):
    """A read and a write of one requestor first exceed their bounds in the same cycle and VIOL_CNT rises by 2."""
    env, probe, calculated = await model_setup(dut, "ddr4_2933_jedec")
    problems = Problems()
    rng = random.Random(710)
    port = 6

    irq_rise = []

    def watch_irq(cycle):
        if not irq_rise and int(dut.irq.value):
            irq_rise.append(cycle)

    env.log.info("open both banks, then measure a row-miss read beside a row-miss write")
    await read_write_pair(env, probe, port, rng, 10, 20)
    read, write = await read_write_pair(env, probe, port, rng, 11, 21)
    offset = write.start - read.start
    later_start = max(read.start, write.start)
    assert later_start + 1 <= min(read.completion, write.completion), \
        f"stimulus missed: the second access starts after the first completes ({read}, {write})"

    # Bounds that put both first excesses in the cycle after the later start
    read_bound = max(offset, 0)
    write_bound = max(-offset, 0)
    env.log.info("start offset %d cycles: read bound %d, write bound %d", offset, read_bound, write_bound)
    for klass in READ_CLASSES:
        await env.write_reg(f"BOUND[{port}][{klass}]", read_bound)
    for klass in WRITE_CLASSES:
        await env.write_reg(f"BOUND[{port}][{klass}]", write_bound)
    before = await env.read_reg(f"VIOL_CNT[{port}]")
    problems.check(before == 0, f"VIOL_CNT[{port}] reads {before} before the pair")
    problems.check(await env.read_reg("VIOL") == 0, "VIOL set before the pair")

    env.log.info("the same pair with both bounds set")
    env.cycle_listeners.append(watch_irq)
    read, write = await read_write_pair(env, probe, port, rng, 12, 22)
    env.cycle_listeners.remove(watch_irq)
    read_excess = first_excess(read, read_bound)
    write_excess = first_excess(write, write_bound)
    env.log.info("first excess of the read in cycle %s, of the write in cycle %s, irq rose in cycle %s",
                 read_excess, write_excess, irq_rise[0] if irq_rise else None)
    assert read_excess is not None and read_excess == write_excess, \
        f"stimulus missed: first excess of the read {read_excess}, of the write {write_excess}"

    problems.check(not probe.mismatch_count, probe.report())
    count = await env.read_reg(f"VIOL_CNT[{port}]")
    problems.check(count == 2, f"VIOL_CNT[{port}] reads {count}, expected 2 for a read and a write over their bounds in one cycle")
    viol = await env.read_reg("VIOL")
    problems.check(viol == 1 << port, f"VIOL reads 0x{viol:02x}, expected 0x{1 << port:02x}")
    problems.check(bool(irq_rise), "irq did not rise with VIOL set and VIOL_IRQ_EN at its reset value")

    # restore the bounds and clear VIOL for the final checks
    for klass in range(4):
        await env.write_reg(f"BOUND[{port}][{klass}]", calculated[port][klass])
    await env.write_reg("VIOL", 1 << port)
    assert not problems, "\n".join(problems)
    await env.final_checks()


@cocotb.test()
async def test_irq_with_first_excess(dut):
    """irq rises 1 cycle after VIOL changes, so 3 cycles after the first excess of a read over its bound."""
    env, probe, calculated = await model_setup(dut, "ddr4_2933_jedec")
    problems = Problems()
    rng = random.Random(730)
    port = 2
    bound = 3
    irq_high = []

    def watch_irq(cycle):
        if int(dut.irq.value):
            irq_high.append(cycle)

    await read_write_pair(env, probe, port, rng, 10, 20)
    for klass in READ_CLASSES:
        await env.write_reg(f"BOUND[{port}][{klass}]", bound)
    env.cycle_listeners.append(watch_irq)
    read, write = await read_write_pair(env, probe, port, rng, 11, 21)
    excess = first_excess(read, bound)
    assert excess is not None, f"stimulus missed: read latency {read.latency} at or under {bound}"
    problems.check(first_excess(write, calculated[port][write.klass]) is None, f"stimulus: the write is over its bound, {write}")
    env.log.info("first excess in cycle %d, irq high from cycle %s", excess, irq_high[0] if irq_high else None)
    rise = excess + VIOL_DELAY + IRQ_DELAY
    problems.check(irq_high[:1] == [rise],
                   f"irq rose in cycle {irq_high[0] if irq_high else None}, expected in cycle {rise}, 1 cycle after "
                   f"VIOL changes 2 cycles after the first excess in cycle {excess}")
    problems.check(not probe.mismatch_count, probe.report())
    count = await env.read_reg(f"VIOL_CNT[{port}]")
    problems.check(count == 1, f"VIOL_CNT[{port}] reads {count}, expected 1")

    for klass in READ_CLASSES:
        await env.write_reg(f"BOUND[{port}][{klass}]", calculated[port][klass])

    # The W1C write takes effect in a cycle W after the first cycle of its
    # transfer and no later than its completion, and irq falls in W + 2.
    # env.cycle can still show the cycle before the completion.
    write_first = env.cycle
    await env.write_reg("VIOL", 1 << port)
    write_last = env.cycle + 1
    await env.cycles(IRQ_DELAY + 3)
    env.cycle_listeners.remove(watch_irq)
    fall = irq_high[-1] + 1 if irq_high else None
    env.log.info("VIOL W1C transfer in cycles %d to %d, irq low from cycle %s", write_first, write_last, fall)
    problems.check(fall is not None and write_first + 3 <= fall <= write_last + 2,
                   f"irq fell in cycle {fall}, expected 2 cycles after the W1C write, in cycles {write_first + 3} "
                   f"to {write_last + 2}")
    assert not problems, "\n".join(problems)
    await env.final_checks()


def violation_stamps(accesses, bounds):
    """Update cycle of every counted violation per requestor: the cycle after the first excess.

    An access becomes its requestor's oldest of its direction in the cycle
    after the one before it completes, and is counted there when its age has
    already passed the bound.
    """
    stamps = {req: [] for req in range(8)}
    for req in range(8):
        for write in (False, True):
            ordered = sorted((access for access in accesses if access.req == req and access.write == write),
                             key=lambda access: access.start)
            previous_done = None
            for access in ordered:
                bound = bounds[req][access.klass]
                oldest = access.start + 1 if previous_done is None else max(access.start + 1, previous_done + 1)
                excess = max(oldest, access.start + bound + 1)
                if excess <= access.completion:
                    stamps[req].append(excess + 1)
                previous_done = access.completion
    return stamps


def monitor_after_clear(clear, stamps, accesses, refreshes):
    """VIOL_CNT, MAXLAT and REF_MAX when MON_CLEAR takes effect at the end of cycle clear"""
    counts = [min(sum(1 for stamp in stamps[req] if stamp >= clear), SATURATE) for req in range(8)]
    maxlat = [[0] * 4 for _ in range(8)]
    for access in accesses:
        if access.completion + 1 >= clear:
            maxlat[access.req][access.klass] = max(maxlat[access.req][access.klass], min(access.latency, SATURATE))
    ref_max = max((ref - due for ref, due in refreshes if ref >= clear), default=0)
    return counts, maxlat, ref_max


@cocotb.test()
async def test_mon_clear_among_updates(dut):
    """MON_CLEAR written while violations and completions update the monitor every few cycles."""
    env, probe, calculated = await model_setup(dut, "ddr4_2933_jedec")
    problems = Problems()
    bounds = [list(row) for row in calculated]
    for req in range(4):
        bounds[req] = [0, 0, 0, 0]
    await env.program_bounds(bounds)

    env.log.info("traffic on every port, with bound 0 on requestors 0 to 3")
    traffic = [TrafficPort(env, port, random.Random(720 + port), 40, write_rate=0.4).start() for port in range(8)]
    first = len(probe.model.completed)
    while len(probe.model.completed) - first < 60:
        await env.cycles(20)
    window_first = env.cycle
    await env.write_reg("CTRL", env.ctrl_value(mon_clear=True))
    window_last = env.cycle
    for port in traffic:
        await port.join()
    assert await settle(env, probe), "the model still holds accesses after the traffic"
    problems.check(not probe.mismatch_count, probe.report())

    counts = [await env.read_reg(f"VIOL_CNT[{req}]") for req in range(8)]
    maxlat = [[await env.read_reg(f"MAXLAT[{req}][{klass}]") for klass in range(4)] for req in range(8)]
    ref_max = await env.read_reg("REF_MAX")
    env.log.info("after the clear: VIOL_CNT %s, MAXLAT %s, REF_MAX %d", counts, maxlat, ref_max)

    # every cycle of the write's transfer is a candidate for the cycle of the clear
    accesses = list(probe.model.completed)
    stamps = violation_stamps(accesses, bounds)
    refreshes = [(refresh.ref_clock // 4, refresh.due) for refresh in probe.model.refreshes if refresh.ref_clock is not None]
    candidates = {clear: monitor_after_clear(clear, stamps, accesses, refreshes)
                  for clear in range(window_first, window_last + 1)}
    matching = [clear for clear, values in candidates.items() if values == (counts, maxlat, ref_max)]
    distinct = len({repr(values) for values in candidates.values()})
    env.log.info("MON_CLEAR transfer in cycles %d to %d, %d distinct outcomes, matching clear cycles %s",
                 window_first, window_last, distinct, matching)
    problems.check(distinct > 1, f"stimulus missed: no monitor update during the MON_CLEAR transfer, cycles "
                                 f"{window_first} to {window_last}")
    if not matching:
        first_values = candidates[window_first]
        last_values = candidates[window_last]
        problems.append(f"no cycle of the MON_CLEAR transfer explains the registers: VIOL_CNT {counts}, "
                        f"expected {first_values[0]} to {last_values[0]}; MAXLAT {maxlat}, expected {first_values[1]} "
                        f"to {last_values[1]}; REF_MAX {ref_max}, expected {first_values[2]} to {last_values[2]}")
    over = [access for access in accesses if access.req >= 4 and access.latency > bounds[access.req][access.klass]]
    problems.check(not over, f"stimulus: accesses over the calculator's bounds, first {over[:1]}")

    await env.program_bounds(calculated)
    await env.write_reg("VIOL", 0xFF)
    assert not problems, "\n".join(problems)
    await env.final_checks()
