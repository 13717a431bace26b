"""Refresh and initialization engine tests."""

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_steps, get_sim_time

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"

NUM_PHASE = 4
NUM_REQ = 8
NUM_BANK = 16
MR_W = 14
ALL_BANKS = (1 << NUM_BANK) - 1
REF_DELAY_MAX = (1 << 16) - 1
MR0_DLL_RESET = 1 << 8
INIT_MRS_ORDER = (3, 6, 5, 4, 2, 1, 0)
CMD_NAMES = {0: "NOP", 1: "ACT", 2: "RD", 3: "WR", 4: "PRE", 5: "PREA", 6: "REF", 7: "MRS", 8: "ZQCL"}
CMD_CODES = {name: code for code, name in CMD_NAMES.items()}
MAINT_CMDS = ("MRS", "ZQCL", "PREA", "REF")
FLAG_LABELS = {"own": "bus ownership", "pending": "refresh pending", "owed": "refresh owed",
               "reseq_busy": "RESEQ_BUSY"}
CLOCK_NS = 10

# Field order of the timing struct, first field in the high bits
TIMING_FIELDS = (
    ("CL", 8), ("CWL", 8), ("tRCD", 8), ("tRP", 8), ("tRAS", 8), ("tRC", 8),
    ("tRRD_S", 8), ("tRRD_L", 8), ("tFAW", 8), ("tCCD_S", 8), ("tCCD_L", 8),
    ("tWTR_S", 8), ("tWTR_L", 8), ("tWR", 8), ("tRTP", 8), ("tRTW", 8),
    ("tMRD", 8), ("tMOD", 8), ("tRFC", 11), ("tREFI", 16), ("tXPR", 11),
    ("tZQinit", 11), ("tDLLK", 11), ("T_RESET_CYC", 20), ("T_CKE_CYC", 20),
)


def load_case(name):
    data = json.loads((CASES / f"{name}.json").read_text())
    timing = {key: int(value) for key, value in data["timing"].items()}
    mr = [int(value, 0) if isinstance(value, str) else int(value) for value in data["mr"]]
    return timing, mr


def unit_timing():
    """The shortened set with power-up waits cut to keep unit runs short."""
    timing, mr = load_case("short_timing")
    timing.update(T_RESET_CYC=40, T_CKE_CYC=90)
    return timing, mr


def odd_timing():
    """Waits that are no multiple of four, with tDLLK ending the init wait."""
    timing, mr = unit_timing()
    timing.update(tXPR=23, tMRD=5, tMOD=9, tRP=7, tRFC=63, tREFI=2403,
                  tZQinit=65, tDLLK=150, T_RESET_CYC=37, T_CKE_CYC=61)
    return timing, mr


def pack_timing(timing):
    value = 0
    for name, width in TIMING_FIELDS:
        assert 0 <= timing[name] < (1 << width), name
        value = (value << width) | timing[name]
    return value


def pack_mr(mr):
    value = 0
    for index, field in enumerate(mr):
        value |= (field & ((1 << MR_W) - 1)) << (MR_W * index)
    return value


def ceil4(clocks):
    return -(-clocks // NUM_PHASE)


def after(cycle, clocks):
    """First cycle whose phase-0 clock is at least `clocks` after phase 0 of `cycle`."""
    return cycle + max(1, ceil4(clocks))


def first_at_or_after(start, predicate, limit=100000):
    for cycle in range(start, start + limit):
        if predicate(cycle):
            return cycle
    raise AssertionError(f"no cycle from {start} meets the condition within {limit} cycles")


class Window:
    def __init__(self, first, last, mask):
        self.first = first
        self.last = last
        self.mask = mask

    def covers(self, cycle):
        return self.first <= cycle <= self.last


class RefreshEnv:
    """Clock, reset, stimulus, a PHY model and a per-cycle trace.

    The generators' busy flags and the bank timers' PRE flags are driven
    directly, and the harness places commands as the arbiter does.
    """

    def __init__(self, dut, timing, mr, seed, train_en=False, phy_init_delay=6):
        self.dut = dut
        self.timing = dict(timing)
        self.mr = list(mr)
        self.rng = random.Random(seed)
        self.train_en = train_en
        self.cycle = 0
        self.edge_steps = {}
        self.trace = {}
        self.pulses = {}
        self.mr_changes = {}
        self.busy_windows = []
        self.bank_windows = []
        self.fifo_rate = 0.0
        self.fifo_offers = {}
        self.phy_init_delay = phy_init_delay
        self.phy_train_delay = 9
        self.init_run = 0
        self.train_run = 0
        self.phy_complete = 0
        self.phy_train_done = 0

    # stimulus
    def pulse(self, cycle, name, **options):
        assert cycle > self.cycle, f"pulse {name} for cycle {cycle} is already past (now {self.cycle})"
        self.pulses.setdefault(cycle, {})[name] = options

    def busy_at(self, cycle):
        mask = 0
        for window in self.busy_windows:
            if window.covers(cycle):
                mask |= window.mask
        return mask

    def bank_ok_at(self, cycle):
        mask = ALL_BANKS
        for window in self.bank_windows:
            if window.covers(cycle):
                mask &= ~window.mask
        return mask

    def mr_at(self, cycle):
        values = list(self.mr)
        for change_cycle in sorted(self.mr_changes):
            if change_cycle <= cycle:
                values = list(self.mr_changes[change_cycle])
        return values

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.cfg_timing.value = pack_timing(self.timing)
        dut.cfg_mr.value = pack_mr(self.mr)
        dut.cfg_train_en.value = int(self.train_en)
        for name in ("regs_sched_init_start", "regs_sched_reseq_start", "regs_sched_reseq_mrs",
                     "tb_fifo_valid", "tb_fifo_cmd", "tb_fifo_phase", "dfi_init_complete",
                     "dfi_train_done", "gen_ref_busy", "tb_idle_cmd"):
            getattr(dut, name).value = 0
        dut.bank_ref_pre_ok.value = ALL_BANKS
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._monitor())

    async def _drive(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            self.edge_steps[cycle] = int(get_sim_time("step"))
            previous = self.trace.get(cycle - 1)

            # PHY model: ready some cycles after the init request, trained likewise
            if previous is not None and previous["init_start"]:
                if self.init_run == 0:
                    self.phy_complete = 0
                self.init_run += 1
                if self.init_run >= self.phy_init_delay:
                    self.phy_complete = 1
            else:
                self.init_run = 0
            if previous is not None and previous["train_start"]:
                self.train_run += 1
                self.phy_train_done = int(self.train_run >= self.phy_train_delay)
            else:
                self.train_run = 0
                self.phy_train_done = 0

            pulses = self.pulses.get(cycle, {})
            dut.regs_sched_init_start.value = int("init" in pulses)
            dut.regs_sched_reseq_start.value = int("reseq" in pulses)
            dut.regs_sched_reseq_mrs.value = int(pulses.get("reseq", {}).get("mrs", False))
            if "train_en" in pulses:
                self.train_en = pulses["train_en"]["value"]
                dut.cfg_train_en.value = int(self.train_en)
            if cycle in self.mr_changes:
                dut.cfg_mr.value = pack_mr(self.mr_changes[cycle])
            dut.dfi_init_complete.value = self.phy_complete
            dut.dfi_train_done.value = self.phy_train_done
            dut.gen_ref_busy.value = self.busy_at(cycle)
            dut.bank_ref_pre_ok.value = self.bank_ok_at(cycle)
            offer = None
            if self.fifo_rate and self.rng.random() < self.fifo_rate:
                offer = (self.rng.choice(("RD", "WR", "ACT", "PRE")), self.rng.randrange(NUM_PHASE))
            self.fifo_offers[cycle] = offer
            dut.tb_fifo_valid.value = int(offer is not None)
            dut.tb_fifo_cmd.value = CMD_CODES[offer[0]] if offer else 0
            dut.tb_fifo_phase.value = offer[1] if offer else 0
            dut.tb_idle_cmd.value = self.rng.choice((CMD_CODES["REF"], CMD_CODES["NOP"], CMD_CODES["RD"]))

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.issue_valid.value)
            cmds = int(dut.issue_cmd.value)
            banks = int(dut.issue_bank.value)
            values = int(dut.issue_mr_value.value)
            issue = []
            for phase in range(NUM_PHASE):
                if (valid >> phase) & 1:
                    issue.append((phase, CMD_NAMES.get((cmds >> (4 * phase)) & 0xF, "BAD"),
                                  (banks >> (4 * phase)) & 0xF,
                                  (values >> (MR_W * phase)) & ((1 << MR_W) - 1)))
            self.trace[self.cycle] = {
                "issue": issue,
                "maint": int(dut.maint_valid.value),
                "maint_phase": int(dut.maint_phase.value),
                "own": int(dut.ref_arb_own.value),
                "pending": int(dut.ref_gen_pending.value),
                "status_pending": int(dut.sched_regs_ref_pending.value),
                "due_early": int(dut.ref_gen_due_early.value),
                "owed": int(dut.ref_gen_owed.value),
                "init_done": int(dut.sched_regs_init_done.value),
                "init_busy": int(dut.sched_regs_init_busy.value),
                "reseq_busy": int(dut.sched_regs_reseq_busy.value),
                "ref_done": int(dut.sched_mon_ref_done.value),
                "ref_delay": int(dut.sched_mon_ref_delay.value),
                "cke": int(dut.dfi_cke.value),
                "reset_n": int(dut.dfi_reset_n.value),
                "odt": int(dut.dfi_odt.value),
                "init_start": int(dut.dfi_init_start.value),
                "train_start": int(dut.dfi_train_start.value),
                "placed": int(dut.tb_fifo_placed.value),
                "init_complete": int(dut.dfi_init_complete.value),
                "train_done": int(dut.dfi_train_done.value),
                "rst_n": int(dut.rst_n.value),
            }

    async def run_until(self, predicate, limit, what):
        """Advance until predicate(cycle) holds, failing after `limit` cycles."""
        start = self.cycle
        while True:
            await FallingEdge(self.dut.clk)
            await RisingEdge(self.dut.clk)
            last = self.cycle - 1
            if last in self.trace and predicate(last):
                return last
            if self.cycle - start > limit:
                raise AssertionError(f"cycle watchdog: {what} not seen within {limit} cycles")

    async def run_to(self, cycle):
        await self.run_until(lambda now: now >= cycle, cycle - self.cycle + 10, f"cycle {cycle}")

    async def init(self, when=None, limit=20000):
        start = self.cycle + 3 if when is None else when
        self.pulse(start, "init")
        done = await self.run_until(lambda now: now > start and self.trace[now]["init_done"],
                                    limit, "init done")
        self.dut._log.info("init started in cycle %d, done in cycle %d", start, done)
        return start, done

    # observed events
    def maint_commands(self, first, last):
        found = []
        for cycle in range(first, last + 1):
            for phase, cmd, bank, value in self.trace[cycle]["issue"]:
                if cmd in MAINT_CMDS:
                    found.append((cycle, phase, cmd, bank if cmd == "MRS" else None,
                                  value if cmd == "MRS" else None))
        return found

    def high_cycles(self, name, first, last):
        return {cycle for cycle in range(first, last + 1) if self.trace[cycle][name]}


def expect_init(env, start):
    """Initialization steps of the interface specification, section "Initialization"."""
    timing = env.timing
    trace = env.trace
    phy_ready = first_at_or_after(start + 1, lambda c: trace[c]["init_complete"])
    reset_rise = phy_ready + 1 + max(1, timing["T_RESET_CYC"])
    cke_rise = reset_rise + max(1, timing["T_CKE_CYC"])
    mr = env.mr_at(start)
    commands = []
    cycle = cke_rise
    for index, register in enumerate(INIT_MRS_ORDER):
        cycle = after(cycle, timing["tXPR"] if index == 0 else timing["tMRD"])
        commands.append((cycle, 0, "MRS", register, mr[register]))
    mr0 = cycle
    zqcl = after(mr0, timing["tMOD"])
    commands.append((zqcl, 0, "ZQCL", None, None))
    wait_end = max(after(zqcl, timing["tZQinit"]), after(mr0, timing["tDLLK"]))
    if env.train_en:
        train_seen = first_at_or_after(wait_end, lambda c: trace[c]["train_done"])
        t0 = train_seen + 1
        train = set(range(wait_end, train_seen + 1))
    else:
        t0 = wait_end
        train = set()
    return {
        "phy_ready": phy_ready,
        "reset_rise": reset_rise,
        "cke_rise": cke_rise,
        "commands": commands,
        "t0": t0,
        "train": train,
    }


def check_init(env, start, done):
    expected = expect_init(env, start)
    trace = env.trace
    log = env.dut._log
    t0 = expected["t0"]
    assert done == t0, f"init done in cycle {done}, expected T0 {t0}"

    # handshake and DRAM reset waits
    init_start = env.high_cycles("init_start", start + 1, t0)
    assert init_start == set(range(start + 1, expected["phy_ready"] + 1)), \
        f"dfi_init_start high in {sorted(init_start)[:3]}..., expected {start + 1}..{expected['phy_ready']}"
    for cycle in range(start + 1, t0 + 1):
        sample = trace[cycle]
        want_reset_n = 0xF if cycle >= expected["reset_rise"] else 0
        want_cke = 0xF if cycle >= expected["cke_rise"] else 0
        assert sample["reset_n"] == want_reset_n, f"dfi_reset_n {sample['reset_n']:x} in cycle {cycle}"
        assert sample["cke"] == want_cke, f"dfi_cke {sample['cke']:x} in cycle {cycle}"
        assert sample["odt"] == 0, f"dfi_odt high in cycle {cycle}"
        assert sample["own"] == (0 if cycle >= t0 else 1), f"bus ownership wrong in cycle {cycle}"
        assert sample["init_busy"] == (0 if cycle >= t0 else 1), f"INIT_BUSY wrong in cycle {cycle}"
        assert sample["init_done"] == (1 if cycle >= t0 else 0), f"INIT_DONE wrong in cycle {cycle}"
        assert not sample["pending"], f"refresh pending during init in cycle {cycle}"
        assert not sample["reseq_busy"], f"RESEQ_BUSY during init in cycle {cycle}"

    # training handshake
    train = env.high_cycles("train_start", start + 1, t0)
    assert train == expected["train"], f"dfi_train_start high in {sorted(train)}, expected {sorted(expected['train'])}"

    # every command on DFI, in order, at its cycle
    seen = env.maint_commands(start + 1, t0)
    others = [(c, s["issue"]) for c, s in trace.items() if start < c <= t0
              and any(cmd not in MAINT_CMDS for _, cmd, _, _ in s["issue"])]
    assert not others, f"FIFO commands during init: {others[:3]}"
    assert seen == expected["commands"], f"init commands\n seen     {seen}\n expected {expected['commands']}"
    log.info("init checked: reset_n rise %d, CKE rise %d, MR3 %d, ZQCL %d, T0 %d",
             expected["reset_rise"], expected["cke_rise"], expected["commands"][0][0],
             expected["commands"][-1][0], t0)
    return t0


def expect_run(env, t0, last, reseqs):
    """Refresh and reconfiguration after T0.

    Refresh k falls due in cycle T0 + ceil(k tREFI / 4). A job is taken in
    the cycle before its due cycle, or in the cycle after a reconfiguration
    request, or when the engine is free again, a refresh ahead of a waiting
    reconfiguration. Its drain samples the busy flags from the next cycle on,
    takes the bus in the cycle after they are all low, and places PREA in the
    first owned cycle whose PRE flags all allow it. After a REF the bus goes
    back in the first cycle whose placements land at or after REF + tRFC.

    A refresh that falls due in the tRFC wait of the one before also has its
    PREA on DFI no earlier than REF + tRFC. One owed at that REF keeps the bus
    and has its PREA placed in the first cycle of the wait's end whose busy and
    PRE flags allow it. One that falls due later in the wait drains first.

    A refresh that falls due while two earlier ones still wait for their REF
    is dropped and never served. A REF in its due cycle counts as placed
    before it. The reported delay
    saturates at the 16 bits of REF_MAX.
    """
    timing = env.timing
    dues = []
    k = 1
    while t0 + ceil4(k * timing["tREFI"]) <= last:
        dues.append(t0 + ceil4(k * timing["tREFI"]))
        k += 1
    result = {"commands": [], "own": set(), "pending": set(), "owed": set(), "refs": [],
              "reseq_busy": set(), "jobs": [], "dues": dues, "dropped": []}
    free = t0
    due_index = 0
    reseq_index = 0
    while True:
        next_due = dues[due_index] if due_index < len(dues) else None
        if next_due is not None:
            waiting = [job for job in result["jobs"] if job["kind"] == "ref" and job["ref"] > next_due]
            if len(waiting) >= 2:
                result["dropped"].append(next_due)
                due_index += 1
                continue
        next_reseq = reseqs[reseq_index]["cycle"] + 1 if reseq_index < len(reseqs) else None
        triggers = [x for x in (next_due - 1 if next_due else None, next_reseq) if x is not None]
        if not triggers:
            break
        previous = result["jobs"][-1] if result["jobs"] else None
        queued = (next_due is not None and previous is not None and previous["kind"] == "ref"
                  and next_due - 1 < previous["end"])
        if queued and next_due <= previous["ref"]:
            taken = previous["ref"] - 1
        elif queued:
            taken = next_due - 1
        else:
            taken = max(free, min(triggers))
        if taken >= last:
            break
        if queued and next_due <= previous["ref"]:
            place = first_at_or_after(max(previous["ref"], previous["end"] - 1),
                                      lambda c: env.busy_at(c) == 0 and env.bank_ok_at(c) == ALL_BANKS)
            quiet = taken
        else:
            quiet = first_at_or_after(taken + 1, lambda c: env.busy_at(c) == 0)
            earliest = max(quiet + 1, previous["end"] - 1) if queued else quiet + 1
            place = first_at_or_after(earliest, lambda c: env.bank_ok_at(c) == ALL_BANKS)
            if queued and taken < previous["release"] - 1:
                result["own"] |= set(range(previous["release"], quiet + 1))
        prea = place + 1
        result["commands"].append((prea, 0, "PREA", None, None))
        if next_due is not None and next_due - 1 <= taken:
            ref = after(prea, timing["tRP"])
            end = after(ref, timing["tRFC"])
            release = ref + max(1, ceil4(timing["tRFC"] - 7))
            result["commands"].append((ref, 0, "REF", None, None))
            result["pending"] |= set(range(next_due, end))
            result["owed"] |= set(range(next_due, ref))
            result["refs"].append((ref, min(ref - next_due, REF_DELAY_MAX)))
            result["jobs"].append({"kind": "ref", "due": next_due, "prea": prea, "ref": ref,
                                   "end": end, "quiet": quiet, "release": release})
            due_index += 1
        else:
            job = reseqs[reseq_index]
            if job["mrs"]:
                mr = env.mr_at(job["cycle"])
                cycle = prea
                first = True
                for register in INIT_MRS_ORDER:
                    if register == 6 and job["train_en"]:
                        continue
                    cycle = after(cycle, timing["tRP"] if first else timing["tMRD"])
                    first = False
                    value = mr[register] & ~MR0_DLL_RESET if register == 0 else mr[register]
                    result["commands"].append((cycle, 0, "MRS", register, value))
                end = after(cycle, timing["tMOD"])
            else:
                end = after(prea, timing["tRP"])
            release = end
            result["reseq_busy"] |= set(range(job["cycle"] + 1, end))
            result["jobs"].append({"kind": "reseq", "prea": prea, "end": end})
            reseq_index += 1
        result["own"] |= set(range(quiet + 1, release))
        free = end
    return result


async def run_and_check(env, t0, last, reseqs=()):
    await env.run_to(last)
    expected = expect_run(env, t0, last, list(reseqs))
    trace = env.trace
    window = set(range(t0, last + 1))

    seen = env.maint_commands(t0, last)
    want = [command for command in expected["commands"] if command[0] <= last]
    assert seen == want, f"maintenance commands\n seen     {seen}\n expected {want}"

    for name, label in FLAG_LABELS.items():
        high = env.high_cycles(name, t0, last)
        want = expected[name] & window
        assert high == want, f"{label} differs in cycles {sorted(high ^ want)[:8]}"
    status = env.high_cycles("status_pending", t0, last)
    assert status == env.high_cycles("pending", t0, last), \
        "STATUS.REF_PENDING differs from the generators' pending flag"
    # every refresh, a queued one too, pulses in the cycle before its due cycle
    early = env.high_cycles("due_early", t0, last)
    want_early = {due - 1 for due in expected["dues"]} & window
    assert early == want_early, f"early due pulses {sorted(early)}, expected {sorted(want_early)}"

    done = [(c, trace[c]["ref_delay"]) for c in range(t0, last + 1) if trace[c]["ref_done"]]
    refs = [ref for ref in expected["refs"] if ref[0] <= last]
    assert done == refs, f"REF reports {done}, expected {refs}"

    # the arbiter model places a FIFO command only while the bus is free
    for cycle in range(t0, last + 1):
        sample = trace[cycle]
        assert sample["init_done"] and not sample["init_busy"], f"init status lost in cycle {cycle}"
        offered = env.fifo_offers.get(cycle) is not None
        assert sample["placed"] == int(offered and not sample["own"] and not sample["maint"]), \
            f"FIFO placement wrong in cycle {cycle}"
        if sample["own"] and cycle + 1 in trace:
            stray = [cmd for _, cmd, _, _ in trace[cycle + 1]["issue"] if cmd not in MAINT_CMDS]
            assert not stray, f"FIFO command {stray} placed while the engine owned the bus, cycle {cycle}"
    env.dut._log.info("run checked from T0 %d to cycle %d: %d refreshes, %d reconfigurations",
                      t0, last, len(refs), len([j for j in expected["jobs"] if j["kind"] == "reseq"]))
    return expected


def seed():
    return int(os.environ.get("REFRESH_SEED", "1"))


def due_cycle(env, t0, k):
    return t0 + ceil4(k * env.timing["tREFI"])


async def initialized_env(dut, case, **options):
    """Start the testbench on a parameter set and check a first initialization."""
    env = RefreshEnv(dut, *case, seed(), **options)
    await env.start()
    start, done = await env.init()
    return env, check_init(env, start, done)


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_init_sequence(dut):
    """Initialization order and every wait, no training."""
    env = RefreshEnv(dut, *unit_timing(), seed())
    await env.start()
    env.pulse(3, "reseq", mrs=True)
    await env.run_to(8)
    for cycle in range(1, 8):
        sample = env.trace[cycle]
        assert sample["reset_n"] == 0 and sample["cke"] == 0 and not sample["issue"], \
            f"DFI not in its reset state in cycle {cycle}"
        assert sample["own"] and not sample["init_done"] and not sample["init_busy"]
        assert not sample["reseq_busy"], f"reconfiguration taken before initialization, cycle {cycle}"
    env.pulse(env.cycle + 20, "reseq", mrs=True)
    start, done = await env.init(when=env.cycle + 5)
    t0 = check_init(env, start, done)
    await run_and_check(env, t0, t0 + 20)


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_init_short_set(dut):
    """Initialization with the shortened parameter set as it stands, power-up waits included."""
    env = RefreshEnv(dut, *load_case("short_timing"), seed())
    await env.start()
    start, done = await env.init(limit=6000)
    t0 = check_init(env, start, done)
    await env.run_to(t0 + 10)


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_init_training_dllk(dut):
    """Waits that are no multiple of four, tDLLK ending the wait, training handshake."""
    env, t0 = await initialized_env(dut, odd_timing(), train_en=True, phy_init_delay=1)
    assert env.trace[t0 - 1]["train_start"], "training did not run"
    await run_and_check(env, t0, t0 + 10)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_refresh_schedule(dut):
    """Four refreshes with short drains, late PRE flags and random FIFO offers."""
    env, t0 = await initialized_env(dut, unit_timing())
    env.fifo_rate = 0.3
    for k in range(1, 5):
        due = due_cycle(env, t0, k)
        env.busy_windows.append(Window(due, due + env.rng.randrange(0, 12), 1 << env.rng.randrange(NUM_REQ)))
        env.bank_windows.append(Window(due, due + env.rng.randrange(0, 25), 1 << env.rng.randrange(NUM_BANK)))
    last = due_cycle(env, t0, 4) + 60
    expected = await run_and_check(env, t0, last)
    for job in expected["jobs"]:
        assert job["ref"] == after(job["prea"], env.timing["tRP"])
        assert 4 * (job["ref"] - job["prea"]) >= env.timing["tRP"]
        assert 4 * (job["end"] - job["ref"]) >= env.timing["tRFC"]
        assert not env.trace[job["end"]]["pending"] and env.trace[job["end"] - 1]["pending"]
        release = job["release"]
        assert env.trace[release - 1]["own"] and not env.trace[release]["own"]
        assert 4 * release + 7 >= 4 * job["ref"] + env.timing["tRFC"] > 4 * release + 3


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_late_ref_keeps_schedule(dut):
    """A long drain delays one REF and leaves the next due cycle where it was."""
    env, t0 = await initialized_env(dut, odd_timing())
    first_due = due_cycle(env, t0, 1)
    hold = 400
    env.busy_windows.append(Window(first_due, first_due + hold, 0b1010))
    last = due_cycle(env, t0, 2) + 60
    expected = await run_and_check(env, t0, last)
    late, on_time = expected["jobs"][0], expected["jobs"][1]
    assert late["prea"] > first_due + hold, "PREA did not wait for the busy generators"
    assert on_time["due"] == due_cycle(env, t0, 2), "the late REF moved the next due cycle"
    assert env.trace[late["ref"]]["ref_delay"] == late["ref"] - first_due
    assert env.trace[on_time["ref"]]["ref_delay"] < 10


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_drain_waits_for_pre_flags(dut):
    """PREA waits for every bank's PRE flag, while FIFO commands issue until the bus is taken."""
    env, t0 = await initialized_env(dut, unit_timing())
    due = due_cycle(env, t0, 1)
    env.fifo_rate = 0.6
    env.busy_windows.append(Window(due, due + 5, 0b1))
    env.bank_windows.append(Window(due, due + 40, 1 << 5))
    env.bank_windows.append(Window(due + 20, due + 33, 1 << 12))
    last = due + 120
    expected = await run_and_check(env, t0, last)
    job = expected["jobs"][0]
    assert job["prea"] - 1 > due + 40, "PREA placed while a bank forbade PRE"
    placed_in_drain = [c for c in range(due, job["quiet"] + 1) if env.trace[c]["placed"]]
    assert placed_in_drain, "no FIFO command issued during the drain, so the drain was not exercised"


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_refresh_queued_due(dut):
    """A drain longer than tREFI leaves a second refresh due, served next with its own delay."""
    env, t0 = await initialized_env(dut, odd_timing())
    first_due = due_cycle(env, t0, 1)
    second_due = due_cycle(env, t0, 2)
    env.busy_windows.append(Window(first_due, second_due + 30, 0b100))
    last = second_due + 150
    expected = await run_and_check(env, t0, last)
    refs = [job for job in expected["jobs"] if job["kind"] == "ref"]
    assert len(refs) == 2 and refs[1]["prea"] == refs[0]["end"], \
        "the queued PREA is not at the first phase-0 clock at or after REF + tRFC"
    assert env.trace[second_due - 1]["due_early"] and env.trace[second_due - 1]["pending"], \
        "the queued refresh did not pulse inside the pending period"
    held = env.high_cycles("owed", first_due, refs[1]["ref"] - 1)
    assert held == set(range(first_due, refs[1]["ref"])), "the hold broke between the two refreshes"


async def reseq_case(dut, mrs, train_en, change_mr, during_refresh=False):
    env, t0 = await initialized_env(dut, unit_timing(), train_en=train_en)
    if during_refresh:
        request = due_cycle(env, t0, 1) + 3
        env.busy_windows.append(Window(request - 3, request + 8, 0b1))
    else:
        request = t0 + 30
    if change_mr:
        new = [(value ^ 0x0A5) & ((1 << MR_W) - 1) for value in env.mr]
        new[0] |= MR0_DLL_RESET
        env.mr_changes[request - 4] = new
    env.pulse(request, "reseq", mrs=mrs)
    env.bank_windows.append(Window(request, request + 9, 1 << 3))
    last = request + 200
    expected = await run_and_check(env, t0, last, [{"cycle": request, "mrs": mrs, "train_en": train_en}])
    replayed = [c for c in env.maint_commands(request, last) if c[2] == "MRS"]
    if mrs:
        registers = [c[3] for c in replayed]
        assert registers == [r for r in INIT_MRS_ORDER if not (train_en and r == 6)], registers
        mr0 = [c for c in replayed if c[3] == 0][0]
        assert not mr0[4] & MR0_DLL_RESET, "MR0 replayed with DLL reset set"
    else:
        assert not replayed, "MRS replayed without a mode register change"
    return env, expected


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_reseq_mrs(dut):
    """Reconfiguration with MRS replay: PREA, all seven MRS, MR0 without DLL reset."""
    await reseq_case(dut, mrs=True, train_en=False, change_mr=True)


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_reseq_mrs_training(dut):
    """Reconfiguration with training enabled leaves MR6 out of the replay."""
    await reseq_case(dut, mrs=True, train_en=True, change_mr=True)


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_reseq_partition_only(dut):
    """Reconfiguration without MRS: PREA only, busy until tRP after it."""
    await reseq_case(dut, mrs=False, train_en=False, change_mr=False)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_reseq_during_refresh(dut):
    """A reconfiguration requested while a refresh is pending runs after the refresh."""
    env, expected = await reseq_case(dut, mrs=True, train_en=False, change_mr=False, during_refresh=True)
    kinds = [job["kind"] for job in expected["jobs"]]
    assert kinds[:2] == ["ref", "reseq"], kinds


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_init_rerun(dut):
    """A second initialization resets the DRAM again and restarts the schedule from its own T0."""
    env, t0 = await initialized_env(dut, unit_timing())
    rerun = due_cycle(env, t0, 1) + 200
    await run_and_check(env, t0, rerun - 3)
    env.mr = [(value ^ 0x011) & ((1 << MR_W) - 1) for value in env.mr]
    dut.cfg_mr.value = pack_mr(env.mr)
    second_start, second_done = await env.init(when=rerun)
    assert env.trace[rerun + 1]["reset_n"] == 0 and env.trace[rerun + 1]["cke"] == 0
    assert not env.trace[rerun + 1]["init_done"], "INIT_DONE not cleared by the second initialization"
    second_t0 = check_init(env, second_start, second_done)
    old_due = due_cycle(env, t0, 2)
    assert second_t0 < old_due, "test setup: second T0 must fall before the old schedule's next due"
    last = due_cycle(env, second_t0, 1) + 60
    await run_and_check(env, second_t0, last)
    assert not env.trace[old_due - 1]["due_early"], "the old schedule survived the second initialization"


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_init_cancels_refresh(dut):
    """Initialization started while a refresh drains drops the refresh and starts a new schedule."""
    env, t0 = await initialized_env(dut, unit_timing())
    due = due_cycle(env, t0, 1)
    env.busy_windows.append(Window(due, due + 30, 0b1))
    rerun = due + 4
    await env.run_to(rerun - 3)
    second_start, second_done = await env.init(when=rerun)
    assert env.trace[rerun]["pending"] and not env.trace[rerun + 1]["pending"], \
        "the pending refresh was not dropped by initialization"
    assert not [c for c in env.maint_commands(due, second_start) if c[2] in ("PREA", "REF")]
    second_t0 = check_init(env, second_start, second_done)
    last = due_cycle(env, second_t0, 1) + 60
    await run_and_check(env, second_t0, last)


def check_quiet_after_reset(env, first, last):
    """DFI reset state and no refresh due, owed or pending, from the first cycle after a reset."""
    for cycle in range(first, last + 1):
        sample = env.trace[cycle]
        assert sample["rst_n"], f"test setup: core reset still asserted in cycle {cycle}"
        for name in ("due_early", "owed", "pending", "status_pending", "init_done", "init_busy",
                     "reseq_busy", "ref_done", "cke", "reset_n", "init_start"):
            assert not sample[name], f"{name} high in cycle {cycle}, {cycle - first} after the reset"
        assert sample["own"], f"bus not owned by the engine in cycle {cycle}"
        assert not sample["issue"], f"command {sample['issue']} on DFI in cycle {cycle}"
    env.dut._log.info("quiet after the reset from cycle %d to %d", first, last)


async def core_reset(env, cycles):
    """Assert the core reset for some cycles and return the first cycle after it."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    released = [c for c in range(env.cycle - cycles - 3, env.cycle)
                if c in env.trace and env.trace[c]["rst_n"] and not env.trace.get(c - 1, {"rst_n": 1})["rst_n"]]
    assert len(released) == 1, f"test setup: reset release not found in the trace, {released}"
    return released[0]


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_nothing_due_after_reset(dut):
    """Nothing falls due in the first cycles after a core reset, at power-up and in a running schedule."""
    env = RefreshEnv(dut, *unit_timing(), seed())
    await env.start()
    await env.run_to(30)
    check_quiet_after_reset(env, 0, 30)

    # reset again while a refresh is pending
    start, done = await env.init()
    t0 = check_init(env, start, done)
    due = due_cycle(env, t0, 1)
    env.busy_windows.append(Window(due, due + 30, 0b1))
    await env.run_to(due + 4)
    assert env.trace[due + 3]["pending"], "test setup: no refresh pending before the reset"
    first = await core_reset(env, 2)
    await env.run_to(first + 30)
    check_quiet_after_reset(env, first, first + 30)

    # a new initialization starts its own schedule
    second_start, second_done = await env.init()
    second_t0 = check_init(env, second_start, second_done)
    last = due_cycle(env, second_t0, 1) + 60
    await run_and_check(env, second_t0, last)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_queued_refresh_delay(dut):
    """A refresh due just before, in and just after the cycle of the REF ahead of it, with its own delay."""
    env, t0 = await initialized_env(dut, odd_timing())
    timing = env.timing

    # Hold refresh 2k - 1 with busy flags, so that its REF lands at offset
    # cycles from the due cycle of refresh 2k. The drain takes the bus in the
    # cycle after the flags fall and places PREA a cycle later.
    offsets = (1, 0, -1)
    for pair, offset in enumerate(offsets):
        held_due = due_cycle(env, t0, 2 * pair + 1)
        queued_due = due_cycle(env, t0, 2 * pair + 2)
        ref = queued_due - offset
        prea = ref - max(1, ceil4(timing["tRP"]))
        busy_last = prea - 3
        assert busy_last > held_due, "test setup: the drain window is empty"
        env.busy_windows.append(Window(held_due, busy_last, 1 << pair))
    last = due_cycle(env, t0, 2 * len(offsets)) + 80
    expected = await run_and_check(env, t0, last)

    refs = [job for job in expected["jobs"] if job["kind"] == "ref"]
    assert len(refs) == 2 * len(offsets), f"{len(refs)} refreshes, expected {2 * len(offsets)}"
    for pair, offset in enumerate(offsets):
        held, queued = refs[2 * pair], refs[2 * pair + 1]
        assert queued["due"] - held["ref"] == offset, \
            f"test setup: refresh due {offset} cycles from the REF ahead, got {queued['due'] - held['ref']}"
        assert queued["prea"] == held["end"], \
            f"queued PREA in cycle {queued['prea']}, expected the end of tRFC {held['end']}"
        for job in (held, queued):
            delay = env.trace[job["ref"]]["ref_delay"]
            assert delay == job["ref"] - job["due"], \
                f"REF in cycle {job['ref']} reported delay {delay}, due cycle {job['due']}"
        env.dut._log.info("due %d cycles from the REF ahead: REF %d, PREA %d, delay %d", offset,
                          queued["ref"], queued["prea"], queued["ref"] - queued["due"])


def refs_by_due(expected):
    return {job["due"]: job for job in expected["jobs"] if job["kind"] == "ref"}


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_ref_in_due_cycle_with_one_owed(dut):
    """A held REF placed one cycle before and in the due cycle of the refresh after the owed one, which is served after it."""
    env, t0 = await initialized_env(dut, odd_timing())
    timing = env.timing

    # Hold refresh 3g + 1 so that its REF lands offset cycles before the due
    # cycle of refresh 3g + 3, with refresh 3g + 2 owed behind it.
    offsets = (1, 0)
    for group, offset in enumerate(offsets):
        held_due = due_cycle(env, t0, 3 * group + 1)
        ref = due_cycle(env, t0, 3 * group + 3) - offset
        prea = ref - max(1, ceil4(timing["tRP"]))
        env.busy_windows.append(Window(held_due, prea - 3, 1 << group))
    last = due_cycle(env, t0, 3 * len(offsets) + 1) + 80
    expected = await run_and_check(env, t0, last)

    # check each group against the refresh rules
    jobs = refs_by_due(expected)
    for group, offset in enumerate(offsets):
        held, owed, third = (due_cycle(env, t0, 3 * group + k) for k in (1, 2, 3))
        assert held in jobs and third - jobs[held]["ref"] == offset, \
            f"test setup: the held REF is not {offset} cycles before due cycle {third}"
        assert owed in jobs and jobs[owed]["prea"] == jobs[held]["end"], "the owed refresh was not served next"
        assert third in jobs and jobs[third]["prea"] == jobs[owed]["end"], \
            f"refresh due {offset} cycles after the held REF was not served after the owed one"
        served = [due for due in (held, owed, third) if due in jobs]
        delays = [env.trace[jobs[due]["ref"]]["ref_delay"] for due in served]
        assert delays == [jobs[due]["ref"] - due for due in served], f"delays {delays} for due cycles {served}"
        env.dut._log.info("held REF %d cycles before the third due cycle: %d of 3 refreshes served, delays %s",
                          offset, len(served), delays)
    served_total = 3 * len(offsets) + 1
    assert len(jobs) == served_total, f"{len(jobs)} refreshes served, expected {served_total}"


def hold_past_fourth_due(env, t0):
    """Hold refresh 1 with busy flags until halfway from the fourth to the fifth due cycle."""
    first_due = due_cycle(env, t0, 1)
    busy_last = (due_cycle(env, t0, 4) + due_cycle(env, t0, 5)) // 2
    env.busy_windows.append(Window(first_due, busy_last, 0b1000_0001))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_refresh_due_with_two_owed(dut):
    """A drain over three tREFI drops the refreshes that fall due while two wait and keeps the schedule."""
    env, t0 = await initialized_env(dut, odd_timing())
    hold_past_fourth_due(env, t0)
    last = due_cycle(env, t0, 6) + 80
    expected = await run_and_check(env, t0, last)

    # refreshes 3 and 4 fall due while 1 and 2 wait, 5 and 6 keep their cycles
    jobs = refs_by_due(expected)
    dues = [due_cycle(env, t0, k) for k in range(1, 7)]
    assert sorted(jobs) == [dues[0], dues[1], dues[4], dues[5]], f"served due cycles {sorted(jobs)}, all {dues}"
    assert jobs[dues[0]]["ref"] > dues[3], "test setup: the held REF is not after the fourth due cycle"
    assert jobs[dues[1]]["prea"] == jobs[dues[0]]["end"], "the owed refresh was not served next"
    for due in (dues[4], dues[5]):
        delay = env.trace[jobs[due]["ref"]]["ref_delay"]
        assert delay == jobs[due]["ref"] - due < 10, f"refresh due in cycle {due} reported delay {delay}"
    assert env.trace[jobs[dues[1]]["ref"]]["ref_delay"] == jobs[dues[1]]["ref"] - dues[1]


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_refresh_delay_saturates(dut):
    """A refresh held more than 65,535 cycles reports the largest 16-bit delay."""
    env, t0 = await initialized_env(dut, odd_timing())
    first_due = due_cycle(env, t0, 1)

    # End the hold 200 cycles after a due cycle, so that no refresh falls due
    # between the held REF and the owed one served after it.
    k = 1
    while due_cycle(env, t0, k) < first_due + REF_DELAY_MAX + 100:
        k += 1
    busy_last = due_cycle(env, t0, k) + 200
    env.busy_windows.append(Window(first_due, busy_last, 0b100))
    last = due_cycle(env, t0, k + 2) + 80
    env.dut._log.info("holding the refresh due in cycle %d until cycle %d", first_due, busy_last)
    expected = await run_and_check(env, t0, last)

    jobs = refs_by_due(expected)
    held = jobs[first_due]
    assert held["ref"] - first_due > REF_DELAY_MAX, f"test setup: REF only {held['ref'] - first_due} cycles late"
    assert env.trace[held["ref"]]["ref_delay"] == REF_DELAY_MAX, \
        f"REF {held['ref'] - first_due} cycles after its due cycle reported {env.trace[held['ref']]['ref_delay']}"
    owed = jobs[due_cycle(env, t0, 2)]
    assert owed["prea"] == held["end"], "the owed refresh was not served next"
    assert len(expected["dropped"]) == k - 2, f"{len(expected['dropped'])} refreshes dropped, expected {k - 2}"
    for due in (due_cycle(env, t0, k + 1), due_cycle(env, t0, k + 2)):
        assert due in jobs and env.trace[jobs[due]["ref"]]["ref_delay"] < 10, f"refresh due in cycle {due} not on time"


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_queue_bound_at_third_due(dut):
    """The refresh checker stops the hold of test_refresh_due_with_two_owed when the third refresh falls due."""
    env, t0 = await initialized_env(dut, odd_timing())
    hold_past_fourth_due(env, t0)
    first_due, second_due, third_due = (due_cycle(env, t0, k) for k in (1, 2, 3))

    # check that one refresh is held and one owed before the third due cycle
    await env.run_to(third_due - 2)
    refs = [command for command in env.maint_commands(first_due, third_due - 2) if command[2] == "REF"]
    assert not refs, f"test setup: REF placed before the third due cycle, {refs}"
    assert env.trace[second_due - 1]["due_early"] and env.trace[third_due - 2]["owed"], \
        "test setup: the second refresh is not owed behind the held one"

    # Hand the expected stop to the runner, which reads the checker's report
    # from the simulator log. The report carries the time of the clock edge
    # that starts the due cycle.
    stop_step = env.edge_steps[env.cycle] + (third_due - env.cycle) * get_sim_steps(CLOCK_NS, "ns")
    expect_path = os.environ.get("QUEUE_BOUND_EXPECT")
    assert expect_path, "test setup: QUEUE_BOUND_EXPECT names no file"
    Path(expect_path).write_text(json.dumps({"cycle": third_due, "step": stop_step}) + "\n")
    dut._log.info("third refresh due in cycle %d, a_queue_bound expected at step %d", third_due, stop_step)

    await env.run_to(third_due + 20)
    raise AssertionError(f"a_queue_bound stayed silent through cycle {third_due + 20}, "
                         f"the third refresh fell due in cycle {third_due}")
