"""Refresh held by a reconfiguration, against the bound analysis"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from env import params as param_sets
from env import regs
from env.top_env import Env
from model.bound_calc import BoundCalculator
from tb_common import SEED, CommandLog, TrafficPort, bound_table, wait_until
from test_reseq_refresh_timing import SetupWatch, StartProbe, ceil_div, wait_end, write_ctrl
from test_spec_dfi import finish

PORTS = (0, 1)
TARGET_DISTANCE = 3
DISTANCES = range(2, 6)
TRIES = 8


class Handshakes:
    """AR and AW handshake cycles of the ports under traffic"""

    def __init__(self, env):
        self.cycles = []
        env.axi_listeners.append(self.feed)

    def feed(self, port, channel, cycle, fields):
        if channel in ("ar", "aw"):
            self.cycles.append(cycle)

    def within(self, first, last):
        return [cycle for cycle in self.cycles if first <= cycle < last]


async def release_near_due(env, log, probe, watch, lag):
    """Arm an MRS replay and release it lag + TARGET_DISTANCE cycles before a due cycle"""
    p = env.params

    # Drain with requests left waiting on both ports
    await env.refresh_quiet()
    await env.drain()
    await env.write_drain_only("MR[1]", p.mr[1])
    env.checker.arm_reconfig(True)

    # Release the drain so that the start cycle S lands just before the due cycle D
    due = env.next_refresh_due()
    await env.wait_for_cycle(due - TARGET_DISTANCE - lag)
    since = 4 * env.cycle
    starts = len(probe.starts)
    first, done = await write_ctrl(env, watch)
    await env.wait_status(regs.STATUS_RESEQ_BUSY, value=0)
    await wait_until(env, lambda: log.of("REF", since=4 * due), p.tREFI // 4, "the refresh")
    await ClockCycles(env.dut.clk, p.tRFC // 4 + 8)
    start = probe.starts[-1] if len(probe.starts) == starts + 1 else None
    env.log.info("release: APB write cycles %d to %d, start %s, due %d", first, done, start, due)
    return due, start, since


def refresh_after_replay(log, since):
    """Clocks of the reconfiguration PREA, its last MRS, and the refresh PREA and REF placed after them"""
    commands = [(clock, command["cmd"]) for clock, command in log.commands if clock >= since]
    reconfig = last_mrs = refresh = ref = None
    for index, (clock, name) in enumerate(commands):
        following = commands[index + 1][1] if index + 1 < len(commands) else None
        if name == "PREA" and following == "REF":
            refresh, ref = clock, commands[index + 1][0]
        elif name == "PREA" and reconfig is None:
            reconfig = clock
        elif name == "MRS":
            last_mrs = clock
    return reconfig, last_mrs, refresh, ref


@cocotb.test()
async def test_refresh_waits_for_replay(dut):
    """A refresh due 2 to 5 cycles after an MRS replay starts stays pending past P, within the calculator's limit."""
    base = param_sets.load("short_timing")
    part = [mask if port in PORTS else 0 for port, mask in enumerate(base.part)]
    params = base.copy(part=part)
    calc = BoundCalculator(params, part)
    plain = calc.refresh_pending_cycles()
    waited = calc.reconfiguration_pending_cycles()
    table = bound_table(params, part)
    problems = []

    # Check that the held refresh can outlast P, which needs a drain as short as two requestors make it
    dut._log.info("P %d cycles, refresh held by a reconfiguration up to %d, largest supported bound %d, "
                  "bounds %s", plain, waited, calc.largest_bound(), [table[port] for port in PORTS])
    assert waited > plain, f"stimulus: with this set a held refresh ({waited}) stays within P ({plain})"

    env = Env(dut, params, seed=SEED, max_cycles=40_000)
    await env.start()
    await env.bring_up(bounds=table)
    env.checker.pending_limit_cyc = plain
    env.checker.reconfig_pending_limit_cyc = waited
    log = CommandLog(env)
    probe = StartProbe(env)
    watch = SetupWatch(env)
    handshakes = Handshakes(env)
    rng = random.Random(931)
    traffic = [TrafficPort(env, port, random.Random(rng.getrandbits(32)), 10_000, write_rate=0.3).start()
               for port in PORTS]

    # Aim the release, moving it by the start lag seen in the previous try
    lag = 17
    found = None
    for attempt in range(TRIES):
        due, start, since = await release_near_due(env, log, probe, watch, lag)
        if start is None:
            problems.append(f"try {attempt}: no single reconfiguration start seen in the core")
            break
        env.log.info("try %d: D - S = %d", attempt, due - start)
        if due - start in DISTANCES:
            found = (due, since)
            break
        lag += TARGET_DISTANCE - (due - start)
    if found is None:
        problems.append(f"stimulus: no refresh fell due from S + {DISTANCES[0]} to S + {DISTANCES[-1]} "
                        f"in {TRIES} tries")

    # Judge the held refresh from DFI alone
    refs_after = env.checker.refs_done
    if found is not None:
        due, since = found
        p = params
        reconfig, last_mrs, refresh, ref = refresh_after_replay(log, since)
        if None in (reconfig, last_mrs, refresh, ref) or refresh < reconfig:
            problems.append(f"reconfiguration PREA {reconfig}, last MRS {last_mrs}, refresh PREA {refresh}, REF {ref}")
        else:
            end = wait_end(last_mrs // 4, p.tMOD)
            pending_end = ceil_div(ref + p.tRFC, 4)
            pending = pending_end - due
            opened = handshakes.within(end, pending_end)
            env.log.info("due %d, replay end F %d, refresh PREA %d, REF clock %d, pending end %d: pending %d "
                         "cycles (P %d, limit %d), %d requests taken before the pending end",
                         due, end, refresh // 4, ref, pending_end, pending, plain, waited, len(opened))
            if refresh != 4 * max(due + 2, end + 3):
                problems.append(f"refresh PREA at clock {refresh}, expected {4 * max(due + 2, end + 3)} "
                                f"(due {due}, replay end {end})")
            if not plain < pending <= waited:
                problems.append(f"refresh pending for {pending} cycles, expected above P {plain} and at most {waited}")
            early = handshakes.within(since // 4, end)
            if early:
                problems.append(f"requests taken after the drain and before the replay ended in cycle {end}: {early[:8]}")
            if not opened:
                problems.append("stimulus: no request was taken between the replay end and the refresh's pending end")

    # Run on through two more refreshes, then let the workers finish
    await wait_until(env, lambda: env.checker.refs_done >= refs_after + 2, params.tREFI // 2 + 400,
                     "two more refreshes")
    for port in traffic:
        port.count = port.issued
    for port in traffic:
        await port.join()
    stats = env.checker.stats
    env.log.info("held refreshes %d, longest held pending time %s, longest pending time %s, %s bursts per port",
                 stats["refreshes_after_reconfig"], stats["reconfig_pending_max"], stats["pending_max"],
                 [port.done for port in traffic])
    await finish(env, problems)
