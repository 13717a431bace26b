"""Latency monitor tests against a model of the Latency and the monitor section."""

from collections import deque

import cocotb

from datapath_bench import (
    LAT_W,
    NUM_CLASS,
    NUM_REQ,
    Checker,
    cycle_watchdog,
    get,
    new_rng,
    pack_phases,
    run_cycles,
    start_and_reset,
    unpack_phases,
)

LAT_MAX = (1 << LAT_W) - 1
# The monitor keeps the age of an oldest access in one bit more than a latency.
AGE_MAX = (1 << (LAT_W + 1)) - 1
CNT_MAX = (1 << 16) - 1
IN_FLIGHT_MAX = 8
# A violation or a completion changes the outputs two cycles after the cycle
# in which the monitor saw it; a refresh report changes them one cycle after.
UPDATE_DELAY = 2
REF_DELAY = 1
# The scheduler registers its start event, so the monitor sees a start one
# cycle after the start cycle. An access therefore completes 2 cycles after
# its start at the earliest, far below any real access.
START_EVENT_DELAY = 1
LAT_MIN = 2


class Stimulus:
    """Per-cycle inputs of the monitor, with defaults for quiet cycles."""

    def __init__(self, cycles, bound=0xFFFF, mon_en=1, ref_limit=0xFFFF):
        self.cycles = cycles
        self.starts = {}
        self.done = {}
        self.bounds = {0: [[bound] * NUM_CLASS for _ in range(NUM_REQ)]}
        self.mon_en = {0: mon_en}
        self.clear = set()
        self.refs = {}
        self.ref_limit = {0: ref_limit}

    def access(self, req, acc_class, start, end):
        assert end >= start + LAT_MIN, f"latency under {LAT_MIN} cycles cannot reach the monitor"
        assert (start, req) not in self.starts, "one start per requestor and cycle"
        self.starts[(start, req)] = acc_class
        key = (end, req, acc_class >> 1)
        assert key not in self.done, "one completion per requestor, direction and cycle"
        self.done[key] = True

    @staticmethod
    def at(table, cycle):
        return table[max(c for c in table if c <= cycle)]


def monitor_model(stim):
    """Expected outputs per cycle, from the monitor rules of the specification."""
    queues = [[deque(), deque()] for _ in range(NUM_REQ)]
    viol_updates = []
    max_updates = []
    for cycle in range(stim.cycles):
        bounds = stim.at(stim.bounds, cycle)
        for req in range(NUM_REQ):
            for direction in range(2):
                queue = queues[req][direction]
                if queue and queue[0]["start"] < cycle:
                    head = queue[0]
                    age = cycle - head["start"]
                    if age > bounds[req][head["class"]] and not head["counted"]:
                        head["counted"] = True
                        if stim.at(stim.mon_en, cycle):
                            viol_updates.append((cycle + 1, req))
                if stim.done.get((cycle, req, direction)):
                    assert queue, "model: completion without a start"
                    head = queue.popleft()
                    latency = min(cycle - head["start"], LAT_MAX)
                    max_updates.append((cycle + 1, req, head["class"], latency))
        for req in range(NUM_REQ):
            acc_class = stim.starts.get((cycle, req))
            if acc_class is not None:
                queues[req][acc_class >> 1].append({"start": cycle, "class": acc_class, "counted": False})

    # Apply the updates cycle by cycle and share the values of unchanged cycles,
    # because the saturation cases run well over 100,000 cycles.
    viol_by_cycle = {}
    for update, req in viol_updates:
        viol_by_cycle.setdefault(update, []).append(req)
    max_by_cycle = {}
    for update, req, acc_class, latency in max_updates:
        max_by_cycle.setdefault(update, []).append((req, acc_class, latency))
    expected = []
    counts = [0] * NUM_REQ
    maxlat = [[0] * NUM_CLASS for _ in range(NUM_REQ)]
    ref_max = 0
    for cycle in range(stim.cycles):
        update = cycle - 1
        changed = not expected
        if update in stim.clear:
            counts = [0] * NUM_REQ
            maxlat = [[0] * NUM_CLASS for _ in range(NUM_REQ)]
            ref_max = 0
            changed = True
        if update in viol_by_cycle:
            counts = list(counts)
            for req in viol_by_cycle[update]:
                counts[req] = min(counts[req] + 1, CNT_MAX)
            changed = True

        # VIOL is set a cycle ahead of the count, so that the register file shows both together
        viol_set = 0
        for req in viol_by_cycle.get(cycle, ()):
            viol_set |= 1 << req
        if update in max_by_cycle:
            maxlat = [list(row) for row in maxlat]
            for req, acc_class, latency in max_by_cycle[update]:
                maxlat[req][acc_class] = max(maxlat[req][acc_class], latency)
            changed = True
        if update in stim.refs:
            ref_max = max(ref_max, stim.refs[update])
            changed = True
        late_cycle = cycle - REF_DELAY
        ref_late = int(late_cycle in stim.refs and stim.refs[late_cycle] > stim.at(stim.ref_limit, late_cycle))
        if changed or viol_set or ref_late or expected[-1]["viol_set"] or expected[-1]["ref_late"]:
            expected.append(
                {"viol_cnt": counts, "viol_set": viol_set, "maxlat": maxlat, "ref_max": ref_max, "ref_late": ref_late}
            )
        else:
            expected.append(expected[-1])
    return expected


async def monitor_case(dut, name, stim, clock_running=False):
    expected = monitor_model(stim)
    check = Checker(dut._log, name)
    dut._log.info("%s: %d accesses over %d cycles", name, len(stim.starts), stim.cycles)

    def drive_idle():
        dut.sched_mon_start.value = 0
        dut.wdp_mon_wr_done.value = 0
        dut.rdp_mon_rd_done.value = 0
        dut.cfg_bound.value = 0
        dut.cfg_mon_en.value = 0
        dut.regs_mon_clear.value = 0
        dut.sched_mon_ref_done.value = 0
        dut.sched_mon_ref_delay.value = 0
        dut.cfg_ref_limit.value = 0xFFFF

    await start_and_reset(dut, drive_idle, clock_running)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, stim.cycles + 20, name))

    def drive(cycle):
        starts = []
        for req in range(NUM_REQ):
            acc_class = stim.starts.get((cycle - START_EVENT_DELAY, req))
            starts.append(0 if acc_class is None else 4 | acc_class)
        dut.sched_mon_start.value = pack_phases(starts, 3)
        dut.rdp_mon_rd_done.value = sum(1 << r for r in range(NUM_REQ) if stim.done.get((cycle, r, 0)))
        dut.wdp_mon_wr_done.value = sum(1 << r for r in range(NUM_REQ) if stim.done.get((cycle, r, 1)))
        bounds = stim.at(stim.bounds, cycle)
        dut.cfg_bound.value = pack_phases([b for req in bounds for b in req], 16)
        dut.cfg_mon_en.value = stim.at(stim.mon_en, cycle)
        dut.regs_mon_clear.value = 1 if cycle in stim.clear else 0
        dut.sched_mon_ref_done.value = 1 if cycle in stim.refs else 0
        dut.sched_mon_ref_delay.value = stim.refs.get(cycle, 0)
        dut.cfg_ref_limit.value = stim.at(stim.ref_limit, cycle)

    def sample(cycle):
        want = expected[cycle]
        check.equal(unpack_phases(get(dut.mon_regs_viol_cnt), 16, NUM_REQ), want["viol_cnt"], f"cycle {cycle} viol_cnt")
        check.equal(get(dut.mon_regs_viol_set), want["viol_set"], f"cycle {cycle} viol_set")
        flat = unpack_phases(get(dut.mon_regs_maxlat), 16, NUM_REQ * NUM_CLASS)
        maxlat = [flat[req * NUM_CLASS : (req + 1) * NUM_CLASS] for req in range(NUM_REQ)]
        check.equal(maxlat, want["maxlat"], f"cycle {cycle} maxlat")
        check.equal(get(dut.mon_regs_ref_max), want["ref_max"], f"cycle {cycle} ref_max")
        check.equal(get(dut.mon_regs_ref_late), want["ref_late"], f"cycle {cycle} ref_late")

    await run_cycles(dut, stim.cycles, drive, sample)
    watchdog.cancel()
    check.finish()
    return expected


@cocotb.test()
async def monitor_hung_access(dut):
    """A read that hangs past its bound is counted before it completes, and once."""
    stim = Stimulus(400)
    stim.bounds[0][3][1] = 40
    stim.access(3, 1, start=10, end=250)
    stim.access(3, 1, start=12, end=260)
    stim.access(5, 0, start=20, end=45)
    expected = await monitor_case(dut, "hung_access", stim)
    first = 10 + 41 + 2
    assert expected[first - 1]["viol_cnt"][3] == 0 and expected[first]["viol_cnt"][3] == 1
    assert expected[249]["viol_cnt"][3] == 1, "model: counted before completion"
    assert expected[first - 1]["viol_set"] == 1 << 3
    assert expected[399]["viol_cnt"][3] == 2, "model: the second read is counted once when it becomes oldest"
    assert expected[399]["maxlat"][3][1] == 248


@cocotb.test()
async def monitor_bound_edges(dut):
    """Latency at the bound is not counted, one over is, and bound zero counts every access."""
    stim = Stimulus(300)
    stim.bounds[0][1][0] = 30
    stim.bounds[0][2][3] = 0
    stim.access(1, 0, start=5, end=35)
    stim.access(1, 0, start=40, end=71)
    stim.access(2, 3, start=5, end=7)
    stim.access(2, 3, start=8, end=10)
    stim.access(2, 2, start=100, end=180)
    expected = await monitor_case(dut, "bound_edges", stim)
    assert expected[-1]["viol_cnt"][1] == 1
    assert expected[-1]["viol_cnt"][2] == 2


@cocotb.test()
async def monitor_start_meets_completion(dut):
    """Starts whose event arrives as the older access completes, with bounds 0 and 1 and a queued start."""
    stim = Stimulus(200)
    stim.bounds[0][0][1] = 0
    stim.bounds[0][0][0] = 1
    stim.bounds[0][3][3] = 0
    stim.access(0, 1, start=5, end=20)
    stim.access(0, 1, start=19, end=30)
    stim.access(0, 1, start=30, end=40)
    stim.access(0, 0, start=50, end=60)
    stim.access(3, 3, start=70, end=100)
    stim.access(3, 3, start=71, end=101)
    expected = await monitor_case(dut, "start_meets_completion", stim)
    # counted in cycles 6, 21 and 31 (age 1, 2 and 1 when first the oldest)
    # and 52 for the bound of 1, so VIOL_CNT moves 2 cycles later
    counts = [expected[cycle]["viol_cnt"][0] for cycle in (7, 8, 22, 23, 32, 33, 53, 54)]
    assert counts == [0, 1, 1, 2, 2, 3, 3, 4], f"model counts {counts}"
    assert expected[-1]["viol_cnt"][3] == 2
    assert expected[-1]["maxlat"][3][3] == 30


@cocotb.test()
async def monitor_enable_and_clear(dut):
    """Nothing is counted while disabled, and a clear keeps an update of its own cycle."""
    stim = Stimulus(300, bound=20)
    stim.mon_en = {0: 0, 60: 1}
    stim.access(0, 2, start=5, end=100)
    stim.access(4, 1, start=70, end=95)
    stim.access(6, 0, start=70, end=92)
    stim.clear = {94, 150}
    stim.access(6, 0, start=120, end=149)
    stim.refs = {50: 30, 149: 12, 200: 7}
    stim.ref_limit = {0: 20}
    expected = await monitor_case(dut, "enable_and_clear", stim)
    assert expected[-1]["viol_cnt"][0] == 0
    assert expected[-1]["maxlat"][6][0] == 29
    assert expected[-1]["ref_max"] == 7


@cocotb.test()
async def monitor_random(dut):
    """Random traffic on every requestor with changing bounds, enable, clears and refreshes."""
    rng = new_rng(301)
    cycles = 4000
    stim = Stimulus(cycles)
    stim.bounds = {}
    for change in range(0, cycles, 700):
        stim.bounds[change] = [[rng.randrange(15, 200) for _ in range(NUM_CLASS)] for _ in range(NUM_REQ)]
    stim.mon_en = {0: 1, 1500: 0, 1900: 1}
    stim.clear = {rng.randrange(cycles) for _ in range(4)}
    stim.ref_limit = {0: 60}
    for cycle in range(200, cycles, 450):
        stim.refs[cycle] = rng.randrange(0, 120)
    last_done = [[0, 0] for _ in range(NUM_REQ)]
    pending = [[[], []] for _ in range(NUM_REQ)]
    for cycle in range(cycles - 400):
        for req in range(NUM_REQ):
            if rng.random() > 0.15:
                continue
            acc_class = rng.randrange(NUM_CLASS)
            direction = acc_class >> 1
            pending[req][direction] = [end for end in pending[req][direction] if end > cycle]
            if len(pending[req][direction]) >= IN_FLIGHT_MAX:
                continue
            latency = rng.choice([rng.randrange(2, 40), rng.randrange(40, 260)])
            end = max(cycle + latency, last_done[req][direction] + 1)
            stim.access(req, acc_class, start=cycle, end=end)
            last_done[req][direction] = end
            pending[req][direction].append(end)
    expected = await monitor_case(dut, "random", stim)
    total = sum(expected[-1]["viol_cnt"])
    assert total > 20, f"random: only {total} violations, the traffic misses its purpose"


@cocotb.test()
async def monitor_reset_under_traffic(dut):
    """Accesses in flight at a reset are forgotten, and an access right after it is measured."""
    name = "reset_under_traffic"

    def drive_idle():
        dut.sched_mon_start.value = 0
        dut.wdp_mon_wr_done.value = 0
        dut.rdp_mon_rd_done.value = 0
        dut.cfg_bound.value = pack_phases([5] * (NUM_REQ * NUM_CLASS), 16)
        dut.cfg_mon_en.value = 1
        dut.regs_mon_clear.value = 0
        dut.sched_mon_ref_done.value = 0
        dut.sched_mon_ref_delay.value = 0
        dut.cfg_ref_limit.value = 0xFFFF

    await start_and_reset(dut, drive_idle)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, 40, name))
    dut._log.info("%s: starting accesses that never complete", name)

    def drive(cycle):
        dut.sched_mon_start.value = pack_phases([4 | (cycle % NUM_CLASS)] * NUM_REQ, 3) if cycle < 6 else 0

    await run_cycles(dut, 20, drive, lambda cycle: None)
    watchdog.cancel()
    stim = Stimulus(300, bound=30)
    for req in range(NUM_REQ):
        stim.access(req, req % NUM_CLASS, start=1, end=20 + 3 * req)
        stim.access(req, (req + 2) % NUM_CLASS, start=2, end=60 + req)
    expected = await monitor_case(dut, "after_reset", stim, clock_running=True)
    counts = [1 + (20 + 3 * req - 1 > 30) for req in range(NUM_REQ)]
    assert expected[-1]["viol_cnt"] == counts, f"{name}: model counts {expected[-1]['viol_cnt']}"


@cocotb.test()
async def monitor_age_and_latency_saturation(dut):
    """An oldest access held past the 17-bit age and latencies past 16 bits saturate, and bound 0xFFFF still counts one cycle over it."""
    stim = Stimulus(AGE_MAX + 330)

    # a closed read of requestor 4 held past the age maximum, then a short one
    long_end = AGE_MAX + 230
    stim.access(4, 1, start=10, end=long_end)
    stim.access(4, 1, start=long_end + 15, end=long_end + 30)

    # closed writes of requestor 4 at the bound and one cycle over it
    stim.access(4, 3, start=15, end=15 + LAT_MAX)
    over_start = 15 + LAT_MAX + 10
    stim.access(4, 3, start=over_start, end=over_start + LAT_MAX + 1)

    # an open read of requestor 6 whose latency needs 17 bits
    stim.access(6, 0, start=50, end=50 + 100_000)
    expected = await monitor_case(dut, "age_and_latency_saturation", stim)
    final = expected[-1]
    assert final["maxlat"][4][1] == LAT_MAX, f"model: MAXLAT[4][1] {final['maxlat'][4][1]}"
    assert final["maxlat"][4][3] == LAT_MAX and final["maxlat"][6][0] == LAT_MAX
    assert final["viol_cnt"][4] == 2, f"model: VIOL_CNT[4] {final['viol_cnt'][4]}, expected the long read and one write"
    assert final["viol_cnt"][6] == 1
    assert sum(final["viol_cnt"]) == 3


@cocotb.test()
async def monitor_oldest_after_age_saturation(dut):
    """A read waiting more than 131,071 cycles behind an older one is counted when it becomes the oldest."""
    stim = Stimulus(AGE_MAX + 330)
    long_end = AGE_MAX + 230
    stim.access(4, 0, start=10, end=long_end)
    stim.access(4, 1, start=30, end=long_end + 10)
    stim.access(5, 1, start=30, end=long_end + 10)
    expected = await monitor_case(dut, "oldest_after_age_saturation", stim)

    # The open read is counted at age 65,536 and the closed one as it becomes the oldest.
    final = expected[-1]
    assert expected[long_end + 2]["viol_cnt"][4] == 1 and expected[long_end + 3]["viol_cnt"][4] == 2, \
        "model: the waiting read is not counted in the cycle after the older one completes"
    assert final["viol_cnt"][4] == 2 and final["viol_cnt"][5] == 1
    assert final["maxlat"][4][0] == LAT_MAX and final["maxlat"][4][1] == LAT_MAX and final["maxlat"][5][1] == LAT_MAX


@cocotb.test()
async def monitor_violation_count_saturation(dut):
    """More than 65,535 violations of one requestor with bound 0 hold VIOL_CNT at 65,535 until a clear."""
    accesses = CNT_MAX + 200
    latency = 4
    stim = Stimulus(accesses + 400)
    stim.bounds[0][2] = [0] * NUM_CLASS
    stim.bounds[0][7] = [0] * NUM_CLASS

    # one start per cycle, reads and writes in turn, each counted once
    for index in range(accesses):
        stim.access(2, (index % 2) * 2 + (index // 2) % 2, start=1 + index, end=1 + index + latency)

    # requestor 7 counts a few alongside
    for index in range(0, accesses, 5000):
        stim.access(7, 1, start=1 + index, end=1 + index + 20)
    clear = accesses + 100
    stim.clear = {clear}
    for index in range(3):
        stim.access(2, 0, start=clear + 10 + 10 * index, end=clear + 12 + 10 * index)
    expected = await monitor_case(dut, "violation_count_saturation", stim)
    saturated = expected[clear]["viol_cnt"]
    assert saturated[2] == CNT_MAX, f"model: VIOL_CNT[2] {saturated[2]} before the clear"
    assert saturated[7] == len(range(0, accesses, 5000))
    filled = next(cycle for cycle, values in enumerate(expected) if values["viol_cnt"][2] == CNT_MAX)
    assert clear - filled > 150, f"model: the count filled in cycle {filled}, too close to the clear for a held check"
    assert expected[-1]["viol_cnt"] == [0, 0, 3, 0, 0, 0, 0, 0], f"model: after the clear {expected[-1]['viol_cnt']}"
