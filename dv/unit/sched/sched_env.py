"""Scheduler unit testbench: drivers, DFI monitor and checks around bfy_sched.

The testbench drives accesses straight into the command generators, models
the write staging of each port, answers the DFI init and training
handshakes, and checks what appears on DFI with three independent pieces:
the DFI timing checker (every timing rule and bank ownership), the
reference model driven at the generator level (the cycle and phase of every
command), and its own bookkeeping of start cycles, classes and access order.
Cycle c is the clock period that ends with the c-th rising edge after reset.
"""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

DV = Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from env import params as param_sets  # noqa: E402
from env.dfi import decode  # noqa: E402

NUM_REQ = 8
NUM_PHASE = 4
NUM_BANK = 16
CMD_NAMES = {0: "NOP", 1: "ACT", 2: "RD", 3: "WR", 4: "PRE", 5: "PREA", 6: "REF", 7: "MRS", 8: "ZQCL"}
FIFO_CMDS = ("ACT", "PRE", "RD", "WR")

# packed widths of bfy_pkg structs
ACCESS_W = 31
ISSUE_W = 52
START_W = 3
TIMING_FIELDS = [
    ("CL", 8), ("CWL", 8), ("tRCD", 8), ("tRP", 8), ("tRAS", 8), ("tRC", 8), ("tRRD_S", 8),
    ("tRRD_L", 8), ("tFAW", 8), ("tCCD_S", 8), ("tCCD_L", 8), ("tWTR_S", 8), ("tWTR_L", 8),
    ("tWR", 8), ("tRTP", 8), ("tRTW", 8), ("tMRD", 8), ("tMOD", 8), ("tRFC", 11), ("tREFI", 16),
    ("tXPR", 11), ("tZQinit", 11), ("tDLLK", 11), ("T_RESET_CYC", 20), ("T_CKE_CYC", 20),
]

# short power-up waits, programmed as the CI tests do
UNIT_RESET_CYC = 16
UNIT_CKE_CYC = 32

# The model's two open points as the interface specification settles them. A
# port stages a write line in the cycle after the older WR is on DFI and the
# WR enters at 4 (w + 2) at the earliest, 3 cycles after the previous WR
# (Port stream and FIFO entry). PREA is on DFI no earlier than D + 2 (Refresh).
MODEL_READING = {"wr_stage_cycles": 3, "prea_min_delay": 2}


def load_params(name):
    """A parameter set of dv/tests/cases with the power-up waits shortened."""
    return param_sets.load(name).copy(T_RESET_CYC=UNIT_RESET_CYC, T_CKE_CYC=UNIT_CKE_CYC)


def pack_timing(p):
    value = 0
    for name, bits in TIMING_FIELDS:
        value = (value << bits) | (getattr(p, name) & ((1 << bits) - 1))
    return value


def pack_access(write, bank, row, col, buf_idx=0):
    return (int(write) << 30) | (bank << 26) | (row << 10) | (col << 3) | buf_idx


def unpack_issue(value):
    return {
        "valid": (value >> 51) & 1,
        "cmd": CMD_NAMES.get((value >> 47) & 0xF, "BAD"),
        "req": (value >> 44) & 0x7,
        "bank": (value >> 40) & 0xF,
        "row": (value >> 24) & 0xFFFF,
        "col": (value >> 17) & 0x7F,
        "buf_idx": (value >> 14) & 0x7,
    }


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Access:
    """One line access as the testbench sees it."""

    def __init__(self, req, write, bank, row, col, not_before=0, buf_idx=0):
        self.req = req
        self.write = write
        self.bank = bank
        self.row = row
        self.col = col
        self.buf_idx = buf_idx
        self.not_before = not_before
        self.enter = None
        self.start = None
        self.klass = None
        self.cas_clock = None

    def __repr__(self):
        kind = "WR" if self.write else "RD"
        return (f"{kind}(req {self.req} bank {self.bank} row {self.row:#x} col {self.col}, "
                f"enter {self.enter}, start {self.start}, cas {self.cas_clock})")


class SchedEnv:
    def __init__(self, dut, params, train_en=True, seed=1, watchdog=20000,
                 model=True, model_until_refresh=True, part=None):
        self.dut = dut
        self.p = params
        self.part = list(part if part is not None else params.part)
        self.train_en = train_en
        self.rng = random.Random(seed)
        self.watchdog = watchdog
        self.log = dut._log
        self.cycle = 0
        self.errors = []

        # A missing checker or model is an error of the run, never a skip.
        from env.dfi_checker import DfiChecker
        self.checker = DfiChecker(params, part=self.part, train_en=train_en, name="dfi")
        self.model = None
        self.model_until_refresh = model_until_refresh
        self.model_enabled = model
        if model:
            from model.bfy_model import BfyModel
            self.model_class = BfyModel
        self.compare_stop = None

        self.sources = [deque() for _ in range(NUM_REQ)]
        self.held = [deque() for _ in range(NUM_REQ)]
        self.done = [[] for _ in range(NUM_REQ)]
        self.last_cas_cycle = [None] * NUM_REQ
        self.commands = []
        self.starts = [[] for _ in range(NUM_REQ)]
        self.start_expect = [None] * NUM_REQ
        self.open_row = [None] * NUM_BANK
        self.ready_expect = [True] * NUM_REQ

        self.t0 = None
        self.refs = []
        self.dues = []
        self.init_start_seen = False
        self.init_complete_from = None
        self.train_done_from = None
        self.prev_reset_n = 0
        self.prev_cke = 0
        self.prev_train_start = 0
        self.compared = 0
        self.model_mismatch = None
        self.init_pulse = False
        self.init_pulse_sent = False
        self.valid_now = 0

    # setup

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        dut.cfg_timing.value = pack_timing(self.p)
        mr = 0
        for index in reversed(range(7)):
            mr = (mr << 14) | self.p.mr[index]
        dut.cfg_mr.value = mr
        part = 0
        for req in reversed(range(NUM_REQ)):
            part = (part << 16) | self.part[req]
        dut.cfg_part.value = part
        dut.cfg_train_en.value = int(self.train_en)
        dut.regs_sched_init_start.value = 0
        dut.regs_sched_reseq_start.value = 0
        dut.regs_sched_reseq_mrs.value = 0
        dut.port_sched_acc_valid.value = 0
        dut.port_sched_acc.value = 0
        dut.dfi_init_complete.value = 0
        dut.dfi_train_done.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(5):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.cycle = 0
        cocotb.start_soon(self._run())

    async def initialize(self):
        """Run the DRAM initialization and wait for T0."""
        self.log.info("sched: starting initialization")
        self.init_pulse = True
        while self.t0 is None:
            await self.next_cycle()
        self.log.info(f"sched: initialization done, T0 = cycle {self.t0}")

    async def next_cycle(self):
        await RisingEdge(self.dut.clk)
        if self.cycle > self.watchdog:
            raise AssertionError(f"cycle watchdog: {self.watchdog} cycles passed")
        if self.errors:
            raise AssertionError("; ".join(self.errors[:5]))

    async def wait_cycles(self, count):
        for _ in range(count):
            await self.next_cycle()

    async def wait_until(self, cycle):
        while self.cycle < cycle:
            await self.next_cycle()

    async def wait_idle(self, extra=8):
        while any(self.sources) or any(self.held):
            await self.next_cycle()
        await self.wait_cycles(extra)

    def add(self, access):
        self.sources[access.req].append(access)
        return access

    def pending_at(self, cycle):
        """Refresh pending from its due cycle until tRFC after its REF."""
        if self.t0 is None:
            return False
        if self.refs and 4 * cycle < self.refs[-1] + self.p.tRFC:
            return True
        return cycle >= self.due_cycle(len(self.refs) + 1)

    def due_cycle(self, number):
        return self.t0 + -(-number * self.p.tREFI // 4)

    # per-cycle loop

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.cycle
            issue = self._read_issue()
            self._drive(cycle, issue)
            await ReadOnly()
            try:
                self._sample(cycle, issue)
            except Exception as error:  # keep the loop alive and fail in the test
                self.errors.append(f"cycle {cycle}: monitor error {error!r}")
            await RisingEdge(dut.clk)
            self.cycle += 1

    def _read_issue(self):
        value = int(self.dut.sched_issue.value)
        return [unpack_issue(field(value, p, ISSUE_W)) for p in range(NUM_PHASE)]

    def _drive(self, cycle, issue):
        dut = self.dut

        # init pulse and PHY handshakes
        if self.init_pulse and not self.init_pulse_sent:
            dut.regs_sched_init_start.value = 1
            self.init_pulse_sent = True
        else:
            dut.regs_sched_init_start.value = 0
        dut.dfi_init_complete.value = int(self.init_complete_from is not None and cycle >= self.init_complete_from)
        dut.dfi_train_done.value = int(self.train_done_from is not None and cycle >= self.train_done_from)

        # accesses, one per requestor
        valid = 0
        data = 0
        for req in range(NUM_REQ):
            if self.sources[req] and self.sources[req][0].not_before <= cycle:
                access = self.sources[req][0]
                valid |= 1 << req
                data |= pack_access(access.write, access.bank, access.row, access.col,
                                    access.buf_idx) << (req * ACCESS_W)
        dut.port_sched_acc_valid.value = valid
        dut.port_sched_acc.value = data
        self.valid_now = valid

    def _sample(self, cycle, issue):
        dut = self.dut
        ready = int(dut.sched_port_acc_ready.value)
        starts = int(dut.sched_mon_start.value)

        # ready follows the held count of the cycle before
        for req in range(NUM_REQ):
            if bool((ready >> req) & 1) != self.ready_expect[req]:
                self.errors.append(f"cycle {cycle}: requestor {req} ready {(ready >> req) & 1}, "
                                   f"expected {int(self.ready_expect[req])} with {len(self.held[req])} held")

        self._signals(cycle)
        dfi = self._read_dfi()
        self._check_issue_bus(cycle, issue, dfi)

        # commands of this cycle, in phase order
        entered = []
        for req in range(NUM_REQ):
            if (self.valid_now >> req) & 1 and (ready >> req) & 1:
                access = self.sources[req].popleft()
                access.enter = cycle
                self.held[req].append(access)
                entered.append(access)

        rows_before = list(self.open_row)
        for phase, command in enumerate(dfi):
            if command is None:
                continue
            self.commands.append((cycle, phase, command))
            self.checker.feed(cycle, phase, command)
            name = command["cmd"]
            if name in ("PREA", "REF"):
                for bank in range(NUM_BANK):
                    self.open_row[bank] = None
                if name == "REF":
                    self.refs.append(4 * cycle + phase)
                continue
            if name not in FIFO_CMDS:
                continue
            req = command.get("req")
            held = self.held[req]
            if not held:
                self.errors.append(f"cycle {cycle}: {name} from requestor {req}, which holds no access")
                continue
            access = held[0]
            if command["bank"] != access.bank:
                self.errors.append(f"cycle {cycle}: {name} to bank {command['bank']}, access {access}")
            if name == "ACT":
                if command["row"] != access.row:
                    self.errors.append(f"cycle {cycle}: ACT row {command['row']:#x}, access {access}")
                self.open_row[access.bank] = access.row
            elif name == "PRE":
                self.open_row[access.bank] = None
            else:
                expected = "WR" if access.write else "RD"
                if name != expected or command["col"] != access.col << 3:
                    self.errors.append(f"cycle {cycle}: {name} col {command['col']}, access {access}")
                if self.open_row[access.bank] != access.row:
                    self.errors.append(f"cycle {cycle}: {name} without its row open, access {access}")
                access.cas_clock = 4 * cycle + phase
                self.done[req].append(held.popleft())
                self.last_cas_cycle[req] = cycle

        # An access starts in the first cycle it is the front one, which is the later of
        # its entry and the cycle of its requestor's previous RD or WR. Its start event
        # leaves a flop, so it is seen one cycle later and checked against the access
        # and class expected in the cycle before.
        for req in range(NUM_REQ):
            seen = field(starts, req, START_W)
            expected = self.start_expect[req]
            if seen & 0b100:
                if expected is None:
                    self.errors.append(f"cycle {cycle}: start event on requestor {req} with no access "
                                       f"to start in cycle {cycle - 1}")
                else:
                    start_cycle, access, klass = expected
                    access.start = start_cycle
                    access.klass = seen & 0b11
                    self.starts[req].append((start_cycle, seen & 0b11))
                    if klass != access.klass:
                        self.errors.append(f"cycle {start_cycle}: access {access} started with class "
                                           f"{access.klass}, expected {klass}")
            elif expected is not None:
                self.errors.append(f"cycle {expected[0]}: requestor {req} access {expected[1]} did not start")

        for req in range(NUM_REQ):
            held = self.held[req]
            front = held[0] if held and held[0].start is None else None
            if front is None:
                self.start_expect[req] = None
            else:
                closed = self.pending_at(cycle) or rows_before[front.bank] != front.row
                self.start_expect[req] = (cycle, front, 2 * int(front.write) + int(closed))

        # held count after this cycle sets next cycle's ready, and an access whose
        # RD or WR is on DFI this cycle keeps its place one cycle more (the port
        # window frees two cycles after the command)
        for req in range(NUM_REQ):
            finished = int(self.last_cas_cycle[req] == cycle)
            self.ready_expect[req] = len(self.held[req]) + finished < 3

        self._compare_model(cycle, dfi, entered)

    def _signals(self, cycle):
        dut = self.dut
        init_start = int(dut.dfi_init_start.value)
        if init_start and not self.init_start_seen:
            self.init_start_seen = True
            self.checker.event(cycle, "init_start")
            self.init_complete_from = cycle + 3
        if not init_start:
            self.init_start_seen = False
        if self.init_complete_from == cycle:
            self.checker.event(cycle, "init_complete")
        reset_n = int(dut.dfi_reset_n.value) & 1
        if reset_n and not self.prev_reset_n:
            self.checker.event(cycle, "reset_n_rise")
        self.prev_reset_n = reset_n
        cke = int(dut.dfi_cke.value) & 1
        if cke and not self.prev_cke:
            self.checker.event(cycle, "cke_rise")
        self.prev_cke = cke
        train_start = int(dut.dfi_train_start.value)
        if train_start and not self.prev_train_start:
            self.checker.event(cycle, "train_start")
            self.train_done_from = cycle + 5
        if self.train_done_from == cycle and train_start:
            self.checker.event(cycle, "train_done")
        self.prev_train_start = train_start
        if int(dut.sched_regs_init_done.value) and self.t0 is None:
            self.t0 = cycle
            self.log.info(f"sched: T0 = cycle {cycle}")
            if self.model_enabled:
                self.model = self.model_class(self.p, train_en=self.train_en, part=self.part,
                                              first_cycle=cycle, reading=MODEL_READING)
                self.model.set_t0(cycle)
                if self.model_until_refresh:
                    self.compare_stop = self.due_cycle(1)

    def _read_dfi(self):
        dut = self.dut
        cs_n = int(dut.dfi_cs_n.value)
        act_n = int(dut.dfi_act_n.value)
        address = int(dut.dfi_address.value)
        bank = int(dut.dfi_bank.value)
        group = int(dut.dfi_bg.value)
        issue_value = int(dut.sched_issue.value)
        phases = []
        for phase in range(NUM_PHASE):
            if (cs_n >> phase) & 1:
                phases.append(None)
                continue
            command = decode((act_n >> phase) & 1, field(address, phase, 18), field(group, phase, 2),
                             field(bank, phase, 2))
            issue = unpack_issue(field(issue_value, phase, ISSUE_W))
            if command["cmd"] in FIFO_CMDS:
                command["req"] = issue["req"]
            phases.append(command)
        return phases

    def _check_issue_bus(self, cycle, issue, dfi):
        for phase in range(NUM_PHASE):
            bus = issue[phase]
            pins = dfi[phase]
            if bool(bus["valid"]) != (pins is not None):
                self.errors.append(f"cycle {cycle} phase {phase}: issue bus valid {bus['valid']}, "
                                   f"DFI chip select {'low' if pins else 'high'}")
            elif pins is not None and bus["cmd"] != pins["cmd"]:
                self.errors.append(f"cycle {cycle} phase {phase}: issue bus {bus['cmd']}, DFI {pins['cmd']}")

    # reference model at the generator boundary

    def _compare_model(self, cycle, dfi, entered):
        model = self.model
        if model is None or cycle < model.cycle:
            return
        from model.bfy_model import Access as ModelAccess
        for access in entered:
            shadow = ModelAccess(access.req, access.write, access.bank, access.row, access.col, 0, cycle - 2)
            access.shadow = shadow
            model.gens[access.req].queue.append(shadow)
            model.accesses.append(shadow)
        predicted = model.step()
        if self.compare_stop is not None and cycle >= self.compare_stop:
            return
        if self.model_mismatch is not None:
            return
        seen = [(phase, c["cmd"], c.get("bank"), c.get("req")) for phase, c in enumerate(dfi)
                if c is not None and c["cmd"] in FIFO_CMDS + ("PREA", "REF")]
        expect = [(c.phase, c.cmd, c.bank, c.req) for c in predicted]
        self.compared += 1
        if seen != expect:
            self.model_mismatch = f"cycle {cycle}: DFI {seen}, reference model {expect}"
            recent = [(c, ph, cmd["cmd"], cmd.get("req")) for c, ph, cmd in self.commands if c >= cycle - 40]
            self.log.info(f"sched: DFI commands before the mismatch {recent}")
            refresh = model.refreshes[-1] if model.refreshes else model.refresh
            if refresh is not None:
                self.log.info(f"sched: model refresh due {refresh.due}, PREA {refresh.prea_clock}, "
                              f"REF {refresh.ref_clock}, end {refresh.end_clock}")
            self.errors.append("model mismatch at " + self.model_mismatch)

    def check_model_starts(self):
        """Start cycles and classes against the model, for accesses it saw."""
        for req in range(NUM_REQ):
            for access in self.done[req] + list(self.held[req]):
                shadow = getattr(access, "shadow", None)
                if shadow is None or shadow.start is None or access.start is None:
                    continue
                if self.compare_stop is not None and access.start >= self.compare_stop:
                    continue
                if (shadow.start, shadow.klass) != (access.start, access.klass):
                    self.errors.append(f"access {access}: start {access.start} class {access.klass}, "
                                       f"model start {shadow.start} class {shadow.klass}")

    def finish(self):
        """Final checks of a test: all accesses done, checker clean, starts as the model has them."""
        self.checker.finish(self.cycle)
        self.check_model_starts()
        left = [access for req in range(NUM_REQ) for access in list(self.sources[req]) + list(self.held[req])]
        if left:
            self.errors.append(f"{len(left)} accesses not done, first {left[0]}")
        self.log.info(self.checker.report().splitlines()[0])
        if self.model is not None:
            self.log.info(f"sched: {self.compared} cycles compared with the reference model"
                          + (f", up to cycle {self.compare_stop}" if self.compare_stop else ""))
        if self.checker.error_count:
            self.errors.append(self.checker.report())
        if self.errors:
            raise AssertionError("\n".join(self.errors[:10]))
