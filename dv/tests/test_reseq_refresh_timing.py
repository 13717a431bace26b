"""Refresh and reconfiguration meeting on DFI"""

import cocotb
from cocotb.triggers import ClockCycles

from env import regs
from tb_common import CommandLog, setup, wait_until
from test_spec_dfi import finish


def ceil_div(value, step):
    return -(-value // step)


def wait_end(cycle, wait):
    """First cycle e with 4 e >= 4 cycle + wait and e >= cycle + 1"""
    return max(ceil_div(4 * cycle + wait, 4), cycle + 1)


class StartProbe:
    """First cycle of every reconfiguration in the core, read from the refresh engine.

    No port shows this cycle, so it serves only to confirm the exact rule.
    The checks a black-box verifier can make use the APB write instead.
    """

    def __init__(self, env):
        self.busy = env.dut.u_sched.u_refresh.reseq_busy_q
        self.last = 0
        self.starts = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        value = int(self.busy.value)
        if value and not self.last:
            self.starts.append(cycle)
        self.last = value


class SetupWatch:
    """First clk cycle of the setup phase of every APB transfer"""

    def __init__(self, env):
        self.psel = env.dut.apb_psel
        self.penable = env.dut.apb_penable
        self.last = 0
        self.setups = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        value = int(self.psel.value) and not int(self.penable.value)
        if value and not self.last:
            self.setups.append(cycle)
        self.last = value


async def write_ctrl(env, watch):
    """Clear DRAIN_REQ, return the first and the last cycle of the APB write"""
    count = len(watch.setups)
    await env.write_reg("CTRL", env.ctrl_value())
    assert len(watch.setups) == count + 1, "no single setup phase for the CTRL write"
    return watch.setups[-1], env.cycle


class Meeting:
    """One reconfiguration released near a due cycle, with the PREA cycles its rules predict"""

    def __init__(self, env, log, probe, watch, mrs, offset):
        self.env = env
        self.watch = watch
        self.log = log
        self.probe = probe
        self.mrs = mrs
        self.offset = offset
        self.problems = []
        self.terms = set()
        self.distance = None

    def fail(self, text):
        self.problems.append(f"{'MRS' if self.mrs else 'no MRS'} offset {self.offset:+d}: {text}")
        self.env.log.error(self.problems[-1])

    async def run(self):
        env = self.env
        p = env.params

        # Arm a reconfiguration and release it near the next due cycle
        await env.refresh_quiet()
        await env.drain()
        if self.mrs:
            await env.write_drain_only("MR[1]", p.mr[1])
        else:
            await env.write_drain_only("PART[0]", env.part[0])
        env.checker.arm_reconfig(self.mrs)
        due = env.next_refresh_due()
        await env.wait_for_cycle(due + self.offset)
        starts = len(self.probe.starts)
        since = 4 * min(env.cycle, due)
        first, done = await write_ctrl(env, self.watch)
        await env.wait_status(regs.STATUS_RESEQ_BUSY, value=0)
        await wait_until(self.env, lambda: self.log.of("REF", since=4 * due), p.tREFI // 4, "the refresh")
        await ClockCycles(env.dut.clk, p.tRFC // 4 + 8)
        if len(self.probe.starts) != starts + 1:
            self.fail(f"{len(self.probe.starts) - starts} reconfiguration starts in the core")
            return
        start = self.probe.starts[-1]
        self.distance = due - start
        self.check(due, start, first, done, since)

    def split(self, since):
        """Clock of the refresh PREA, its REF, the reconfiguration PREA and its last MRS"""
        commands = [(clock, command["cmd"]) for clock, command in self.log.commands if clock >= since]
        refresh = reconfig = ref = None
        for index, (clock, name) in enumerate(commands):
            if name != "PREA":
                continue
            following = commands[index + 1][1] if index + 1 < len(commands) else None
            if following == "REF":
                refresh, ref = clock, commands[index + 1][0]
            else:
                reconfig = clock
        mrs = [clock for clock, name in commands if name == "MRS"]
        return refresh, ref, reconfig, mrs[-1] if mrs else None

    def check(self, due, start, first, done, since):
        env = self.env
        p = env.params
        refresh, ref, reconfig, last_mrs = self.split(since)
        if None in (refresh, ref, reconfig):
            self.fail(f"refresh PREA {refresh}, REF {ref}, reconfiguration PREA {reconfig}")
            return
        if (last_mrs is not None) != self.mrs:
            self.fail(f"last MRS at clock {last_mrs}")
            return
        pending_end = ceil_div(ref + p.tRFC, 4)
        env.log.info("%s offset %+d, D - S %d: due %d, start %d (APB write cycles %d to %d), refresh PREA %d, "
                     "reconfiguration PREA %d", "MRS" if self.mrs else "no MRS", self.offset, due - start, due, start,
                     first, done, refresh // 4, reconfig // 4)

        # Exact rules with the start cycle from the core
        if not first < start <= done:
            self.fail(f"reconfiguration started in cycle {start}, outside its APB write {first} to {done}")
        refresh_first = due <= start + 1
        if due - start in (1, 2):
            self.terms.add(f"D = S + {due - start}")
        if (refresh < reconfig) != refresh_first:
            self.fail(f"due {due}, start {start}: {'refresh' if refresh < reconfig else 'reconfiguration'} first")
        if refresh_first:
            self.check_after_refresh(due, start, first, done, refresh, reconfig, pending_end)
        else:
            self.check_before_refresh(due, start, first, done, refresh, reconfig, last_mrs)

    def check_after_refresh(self, due, start, first, done, refresh, reconfig, pending_end):
        if refresh != 4 * (due + 2):
            self.fail(f"refresh PREA at clock {refresh}, expected {4 * (due + 2)} (D + 2)")
        expected = max(start, pending_end) + 3
        self.terms.add("S + 3" if start > pending_end else "U + 3" if start < pending_end else "S = U")
        if reconfig != 4 * expected:
            self.fail(f"reconfiguration PREA at clock {reconfig}, expected {4 * expected} "
                      f"(start {start}, pending end {pending_end})")

        # The same rule as a verifier sees it, from DFI and the APB write
        if done <= pending_end and reconfig != 4 * (pending_end + 3):
            self.fail(f"write done in cycle {done} by pending end {pending_end}, reconfiguration PREA at "
                      f"clock {reconfig}, expected {4 * (pending_end + 3)}")
        if not 4 * (max(first + 1, pending_end) + 3) <= reconfig <= 4 * (max(done, pending_end) + 3):
            self.fail(f"reconfiguration PREA at clock {reconfig} outside the window of its APB write")

    def check_before_refresh(self, due, start, first, done, refresh, reconfig, last_mrs):
        p = self.env.params
        if reconfig != 4 * (start + 3):
            self.fail(f"reconfiguration PREA at clock {reconfig}, expected {4 * (start + 3)} (S + 3)")
        if last_mrs is None:
            end = wait_end(reconfig // 4, p.tRP)
        else:
            end = wait_end(last_mrs // 4, p.tMOD)
        expected = max(due + 2, end + 3)
        self.terms.add("F + 3" if end + 3 > due + 2 else "D + 2" if due + 2 > end + 3 else "D + 2 = F + 3")
        if due == end:
            self.terms.add("D = F")
        if refresh != 4 * expected:
            self.fail(f"refresh PREA at clock {refresh}, expected {4 * expected} "
                      f"(due {due}, reconfiguration end {end})")

        # The visible bound on the reconfiguration PREA
        if not 4 * (first + 4) <= reconfig <= 4 * (done + 3):
            self.fail(f"reconfiguration PREA at clock {reconfig} outside the window of its APB write")


async def back_to_back(env, log, probe, watch):
    """A second reconfiguration armed as soon as the first has ended, PREA at S + 3 for both"""
    problems = []
    ends = []
    await env.refresh_quiet(margin=400)
    for _ in range(2):
        await env.drain()
        await env.write_reg("MR[1]", env.params.mr[1])
        env.checker.arm_reconfig(True)
        since = 4 * env.cycle
        first, done = await write_ctrl(env, watch)
        await env.wait_status(regs.STATUS_RESEQ_BUSY, value=0)
        start = probe.starts[-1]
        prea = [clock for clock, _ in log.of("PREA", since=since)]
        last_mrs = log.of("MRS", since=since)[-1][0]
        if log.of("REF", since=since):
            problems.append(f"stimulus: a refresh met the reconfiguration started in cycle {start}")
        elif prea != [4 * (start + 3)]:
            problems.append(f"back to back: PREA at clocks {prea}, expected {4 * (start + 3)} (S + 3)")
        if not first < start <= done:
            problems.append(f"back to back: start {start} outside its APB write {first} to {done}")
        ends.append(wait_end(last_mrs // 4, env.params.tMOD))
        env.log.info("back to back: start %d (APB write cycles %d to %d), PREA %s, end %d", start, first, done,
                     [clock // 4 for clock in prea], ends[-1])
    env.log.info("second start %d cycles after the first end", probe.starts[-1] - ends[0])
    return problems


async def sweep(env, mrs, targets, needed):
    """Aim each case at a distance D - S, retrying with the start lag last seen"""
    log = CommandLog(env)
    probe = StartProbe(env)
    watch = SetupWatch(env)
    problems = []
    terms = set()
    lag = 17
    for target in targets:
        for _ in range(4):
            meeting = Meeting(env, log, probe, watch, mrs, -target - lag)
            await meeting.run()
            problems += meeting.problems
            terms |= meeting.terms
            if meeting.distance is None:
                break
            lag += target - meeting.distance
            if meeting.distance == target:
                break
        else:
            env.log.info("D - S of %d not reached in four cases", target)
    env.log.info("deciding terms seen: %s", sorted(terms))
    problems += [f"stimulus: no case with {term}" for term in needed if term not in terms]
    return problems, log, probe, watch


@cocotb.test()
async def test_reseq_refresh_mrs(dut):
    """MRS replays released across a due cycle, then two back to back, PREA cycles against the rules."""
    env = await setup(dut, "short_timing", max_cycles=40_000)
    targets = [16, 14, 13, 12, 11, 8, 4, 2, 1, 0, -3, -8, -16, -19, -20, -24]
    needed = ["F + 3", "D + 2", "D = F", "U + 3", "S + 3", "S = U", "D = S + 1", "D = S + 2"]
    problems, log, probe, watch = await sweep(env, True, targets, needed)
    problems += await back_to_back(env, log, probe, watch)
    await finish(env, problems)


@cocotb.test()
async def test_reseq_refresh_no_mrs(dut):
    """Reconfigurations without MRS released across a due cycle, PREA cycles against the rules."""
    env = await setup(dut, "short_timing", max_cycles=40_000)
    targets = [10, 7, 6, 5, 4, 2, 1, 0, -5, -12, -19, -22]
    needed = ["F + 3", "D + 2", "D = F", "U + 3", "S + 3", "S = U", "D = S + 1", "D = S + 2"]
    problems, _, _, _ = await sweep(env, False, targets, needed)
    await finish(env, problems)
