"""DFI command timing checker, independent of the RTL and of the reference model.

API
    DfiChecker(params, part=None, train_en=True, ref_limit_cyc=None, name="dfi",
               pending_limit_cyc=None, check_arbitration=True)
        params: an env.params.Params. part: 8 bank masks (default params.part).
        ref_limit_cyc: largest due-to-REF delay accepted, in cycles
        (default tREFI / 4 - 1, the point at which the next refresh falls due).
        pending_limit_cyc: largest time from a due cycle to the end of that
        refresh's pending time (P of the bound analysis), or None for no
        limit. The attribute of the same name can be set later. A refresh
        that waited for a reconfiguration is judged instead against the
        attribute reconfig_pending_limit_cyc (None for no limit, the
        default), and its longest pending time is in stats
        "reconfig_pending_max".
        check_arbitration: apply the rules of the generators and the
        arbiter, that a FIFO command comes 2 cycles after its requestor's
        previous one at the earliest and takes the earliest phase of its
        cycle at which it is legal and which no older candidate took. A
        phase taken by another command counts as taken unless that command
        is provably younger (see _entry_bounds). Hand-made timing streams,
        which place commands at arbitrary clocks, turn them off.
    feed(cycle, phase, command)
        One command on DFI at clock 4 cycle + phase. command is a dict as
        made by env.dfi.decode ({"cmd": "RD", "bank": 5, "col": 64, ...}),
        optionally with "req" (the issuing requestor, checked against the
        bank's owner). Commands must be fed in clock order.
    event(cycle, name, phase=0)
        Signal-level events: "init_start" (dfi_init_start rises),
        "init_complete" (first cycle dfi_init_complete is high),
        "reset_n_rise", "reset_n_fall", "cke_rise", "cke_fall",
        "init_start_fall", "train_start", "train_start_fall", "train_done",
        "init_done" (STATUS.INIT_DONE set, cycle T0), "core_reset" (rst_n
        asserted, which ends any initialization), and "watch_levels",
        which a feeder sends once to say that it reports falling edges too,
        so that the level rules apply. T0 is
        the cycle after dfi_train_done is first high, or without training
        the cycle in which the tZQinit and tDLLK waits end. An "init_done"
        event sets T0 when neither is known and must fall on T0 otherwise.
    set_params(params), set_partition(part), set_train_en(flag)
        Reconfiguration while drained. New MRS values are expected from then on.
    arm_reconfig(mrs)
        A reconfiguration was armed while drained: with mrs true the next
        PREA outside a refresh must be followed by the MRS replay, with mrs
        false by no MRS.
    release_start(cycle), release_done(cycle)
        The first cycle in which apb_psel is high for a CTRL write that
        clears DRAIN_REQ, and the cycle in which that write completes. The
        start cycle S of a reconfiguration lies after the first and no later
        than the second, and its PREA is judged against that window. With
        the attribute watch_releases set, a reconfiguration PREA without
        such a write before it is an error, otherwise its cycle is not
        judged (stats "reconfig_prea_unjudged").
    finish(cycle)
        Checks that no refresh is overdue and no armed reconfiguration or
        MRS replay is left unfinished at the end of the run.
    errors (list of text), error_count, stats (dict), report() -> text,
    assert_clean() raises AssertionError with the report.
"""

INIT_MR_ORDER = (3, 6, 5, 4, 2, 1, 0)
MAINTENANCE = ("PREA", "REF", "MRS", "ZQCL")
FIFO_KINDS = {"ACT": "ACT", "RD": "RD or WR", "WR": "RD or WR", "PRE": "PRE"}
MAX_STORED_ERRORS = 50
NEVER = -(10**12)

# Fields that fix whether a FIFO command is legal at a clock
TIMING_FIELDS = ("open_row", "bank_act", "bank_pre", "bank_rd", "bank_wr", "act_history", "bg_act", "bg_rdwr",
                 "bg_wr", "last_rd", "last_ref", "last_mrs", "last_zqcl", "mr0_dll_reset", "prea_pending")


class DfiChecker:
    def __init__(self, params, part=None, train_en=True, ref_limit_cyc=None, name="dfi", pending_limit_cyc=None,
                 check_arbitration=True):
        self.name = name
        self.check_arbitration = check_arbitration
        self.params = params
        self.part = list(part if part is not None else params.part)
        self.train_en = train_en
        self.ref_limit_cyc = ref_limit_cyc
        self.pending_limit_cyc = pending_limit_cyc
        self.reconfig_pending_limit_cyc = None
        self.errors = []
        self.error_count = 0
        self.stats = {
            "commands": {},
            "act_by_req": [0] * 8,
            "pre_by_req": [0] * 8,
            "refreshes": 0,
            "ref_delay_max": None,
            "pending_max": None,
            "hold_rdwr_max": 0,
            "queued_refreshes": 0,
            "refreshes_after_reconfig": 0,
            "reconfig_wait_extra": None,
            "reconfig_pending_max": None,
            "init_sequences": 0,
            "reconfig_sequences": 0,
            "reconfig_prea_judged": 0,
            "reconfig_prea_unjudged": 0,
            "late_phase_checks": 0,
            "age_order_checks": 0,
        }
        self.last_clock = None

        # Pin levels, known only from a feeder that reports falling edges
        self.watch_levels = False
        self.reset_n_level = 0
        self.cke_level = 0
        self.reset_fall_with_cke = None
        self.armed_reconfig = None
        self.watch_releases = False
        self._dram_reset()

    # state

    def _dram_reset(self):
        self.open_row = [None] * 16
        self.closed_row = [None] * 16
        self.bank_act = [NEVER] * 16
        self.bank_pre = [NEVER] * 16
        self.bank_rd = [NEVER] * 16
        self.bank_wr = [NEVER] * 16
        self.act_history = []
        self.bg_act = [NEVER] * 4
        self.bg_rdwr = [NEVER] * 4
        self.bg_wr = [NEVER] * 4
        self.last_rd = NEVER
        self.last_ref = NEVER
        self.last_mrs = NEVER
        self.last_zqcl = NEVER
        self.mr0_dll_reset = NEVER
        self.prea_pending = None
        self.reconfig_index = None
        self.reconfig_next_mrs = None
        self.reconfig_expect_mrs = None
        self.reconfig_end = NEVER
        self.reconfig_start_low = None
        self.release = None

        self.init_phase = "reset"
        self.init_start_cycle = None
        self.init_complete_cycle = None
        self.reset_rise_cycle = None
        self.cke_rise_clock = None
        self.mrs_sequence = []
        self.mrs_expected_clock = None
        self.zqcl_clock = None
        self.init_mr0_clock = None
        self.train_done_cycle = None

        # T0 is exact, and t0_low and t0_high stay equal for the tests that read them
        self.t0_low = None
        self.t0_high = None
        self.init_done_seen = False
        self.refs_done = 0
        self.hold_owners = set()
        self.hold_last_rdwr = None
        self.refresh_overlap = False
        self.prea_undecided = None
        self.pending_end = NEVER
        self.request_cycle = [NEVER] * 8
        self.request_last = [None] * 8
        self.maintenance_clock = NEVER

        self.cycle = None
        self.cycle_commands = []
        self.cycle_entries = {}
        self.cycle_kinds = set()
        self.snapshot = None

    def set_params(self, params):
        self.params = params

    def set_partition(self, part):
        self.part = list(part)
        self.closed_row = [None] * 16
        self.request_cycle = [NEVER] * 8
        self.request_last = [None] * 8

    def set_train_en(self, flag):
        self.train_en = flag

    def arm_reconfig(self, mrs):
        self.armed_reconfig = bool(mrs)

    def release_start(self, cycle):
        self.release = [cycle, None]

    def release_done(self, cycle):
        if self.release is not None and self.release[1] is None:
            self.release[1] = cycle

    @property
    def _limit(self):
        if self.ref_limit_cyc is not None:
            return self.ref_limit_cyc
        return self.params.tREFI // 4 - 1

    # reporting

    def _error(self, clock, text):
        self.error_count += 1
        if len(self.errors) < MAX_STORED_ERRORS:
            self.errors.append(f"{self.name}: clock {clock} (cycle {clock // 4} phase {clock % 4}): {text}")

    def _need(self, clock, earliest, what):
        if clock < earliest:
            self._error(clock, f"{what} needs clock {earliest}, {earliest - clock} early")

    def report(self):
        counts = ", ".join(f"{name} {count}" for name, count in sorted(self.stats["commands"].items()))
        lines = [
            f"{self.name}: {self.error_count} errors, commands: {counts or 'none'}, "
            f"refreshes {self.stats['refreshes']}, largest due-to-REF delay {self.stats['ref_delay_max']} cycles, "
            f"longest pending time {self.stats['pending_max']} cycles"
        ]
        lines += self.errors
        if self.error_count > len(self.errors):
            lines.append(f"{self.name}: {self.error_count - len(self.errors)} further errors not listed")
        return "\n".join(lines)

    def assert_clean(self):
        if self.error_count:
            raise AssertionError(self.report())

    # refresh schedule

    def _due_cycle(self, t0, k):
        return -(-(4 * t0 + k * self.params.tREFI) // 4)

    def _refresh_window(self, k):
        """Due cycle and latest legal REF cycle of refresh k."""
        due = self._due_cycle(self.t0_low, k)
        return due, due + self._limit

    def _check_overdue(self, cycle):
        if self.t0_low is None:
            return
        k = self.refs_done + 1
        _, late = self._refresh_window(k)
        if cycle > late:
            self._error(4 * cycle, f"refresh {k} not issued by cycle {late} (due-to-REF limit {self._limit} cycles)")
            self.refs_done += 1

    def _in_hold(self, cycle):
        if self.t0_low is None or self.init_phase != "running":
            return False
        due, _ = self._refresh_window(self.refs_done + 1)
        return cycle >= due

    def finish(self, cycle):
        self._settle(cycle + 1)
        self._resolve_prea("end")
        self._check_overdue(cycle)
        if self.armed_reconfig is not None:
            self._error(4 * cycle, "an armed reconfiguration placed no PREA by the end of the run")
        if self.reconfig_index is not None and (self.reconfig_index or self.reconfig_expect_mrs):
            self._error(4 * cycle, f"reconfiguration MRS replay unfinished at the end of the run, {self.reconfig_index} MRS placed")

    # signal events

    def _settle(self, cycle):
        if self.reset_fall_with_cke is not None and cycle > self.reset_fall_with_cke:
            self._error(4 * self.reset_fall_with_cke, "dfi_reset_n fell while dfi_cke stayed high")
            self.reset_fall_with_cke = None

    def event(self, cycle, name, phase=0):
        clock = 4 * cycle + phase
        self._settle(cycle)
        if name == "watch_levels":
            self.watch_levels = True
        elif name == "core_reset":
            self.armed_reconfig = None
            self._dram_reset()
        elif name == "reset_n_fall":
            self.reset_n_level = 0
            if self.watch_levels and self.cke_level:
                self.reset_fall_with_cke = cycle
            self._dram_reset()
        elif name == "cke_fall":
            self.cke_level = 0
            if self.reset_fall_with_cke == cycle:
                self.reset_fall_with_cke = None
            if self.reset_n_level and self.init_phase in ("mrs", "zq_wait", "training", "running"):
                self._error(clock, "dfi_cke fell while dfi_reset_n stayed high, with no new initialization")
        elif name == "init_start":
            self._dram_reset()
            self.armed_reconfig = None
            self.init_phase = "handshake"
            self.init_start_cycle = cycle
        elif name == "init_start_fall":
            if self.init_phase == "handshake" and self.init_complete_cycle is None:
                self._error(clock, "dfi_init_start fell before dfi_init_complete was seen")
            elif self.init_complete_cycle is not None and self.init_phase != "reset" and cycle != self.init_complete_cycle + 1:
                self._error(clock, f"dfi_init_start fell in cycle {cycle}, expected {self.init_complete_cycle + 1} (high until I)")
        elif name == "init_complete":
            if self.init_phase == "handshake" and self.init_complete_cycle is None:
                self.init_complete_cycle = cycle
                if self.watch_levels and (self.reset_n_level or self.cke_level):
                    self._error(clock, "dfi_reset_n or dfi_cke high when dfi_init_complete was seen")
        elif name == "reset_n_rise":
            self.reset_n_level = 1
            self.reset_rise_cycle = cycle
            if self.init_complete_cycle is None:
                self._error(clock, "dfi_reset_n rose before the PHY init handshake completed")
            else:
                expected = self.init_complete_cycle + 1 + max(self.params.T_RESET_CYC, 1)
                if cycle != expected:
                    self._error(clock, f"dfi_reset_n rose in cycle {cycle}, expected {expected} (I + 1 + T_RESET_CYC)")
            self.init_phase = "reset_released"
        elif name == "cke_rise":
            self.cke_level = 1
            self.cke_rise_clock = clock
            if self.reset_rise_cycle is None:
                self._error(clock, "dfi_cke rose while DRAM reset was asserted")
            else:
                expected = self.reset_rise_cycle + max(self.params.T_CKE_CYC, 1)
                if cycle != expected:
                    self._error(clock, f"dfi_cke rose in cycle {cycle}, expected {expected} (T_CKE_CYC after dfi_reset_n)")
            self.init_phase = "mrs"
            self.mrs_sequence = []
            self.mrs_expected_clock = 4 * self._wait_end(cycle, self.params.tXPR)
        elif name == "train_start":
            if self.init_phase != "zq_wait" or self.zqcl_clock is None:
                self._error(clock, "dfi_train_start rose before the MRS and ZQCL steps were done")
            else:
                expected = self._init_waits_end()
                if cycle != expected:
                    self._error(clock, f"dfi_train_start rose in cycle {cycle}, expected {expected}, "
                                       f"the end of the waits for ZQCL + tZQinit and MR0 + tDLLK")
            self.init_phase = "training"
        elif name == "train_start_fall":
            if self.init_phase == "training":
                self._error(clock, "dfi_train_start fell before dfi_train_done was seen")
            elif self.train_done_cycle is not None and self.init_phase == "running" and cycle != self.train_done_cycle + 1:
                self._error(clock, f"dfi_train_start fell in cycle {cycle}, expected {self.train_done_cycle + 1}")
        elif name == "train_done":
            if self.init_phase != "training":
                self._error(clock, "dfi_train_done seen with no training requested")
            else:
                self.train_done_cycle = cycle
                self._start_running(cycle + 1)
        elif name == "init_done":
            self._on_init_done(cycle)
        else:
            raise ValueError(f"unknown event {name}")

    def _init_waits_end(self):
        mr0_cycle = self.init_mr0_clock // 4 if self.init_mr0_clock is not None else self.zqcl_clock // 4
        return max(self._wait_end(self.zqcl_clock // 4, self.params.tZQinit), self._wait_end(mr0_cycle, self.params.tDLLK))

    def _on_init_done(self, cycle):
        clock = 4 * cycle
        if self.init_done_seen:
            self._error(clock, "initialization done twice")
        elif self.init_phase == "running" and self.t0_low is not None:
            if cycle != self.t0_low:
                self._error(clock, f"initialization done in cycle {cycle}, T0 is cycle {self.t0_low}")
        elif self.init_phase not in ("zq_wait", "training"):
            self._error(clock, f"initialization done during step {self.init_phase}")
        else:
            if self.zqcl_clock is not None:
                self._need(clock, self.zqcl_clock + self.params.tZQinit, "init done after ZQCL + tZQinit")
                self._need(clock, self.mr0_dll_reset + self.params.tDLLK, "init done after MR0 + tDLLK")
            self._start_running(cycle)
        self.init_done_seen = True

    def _start_running(self, t0):
        self.t0_low = t0
        self.t0_high = t0
        self.refs_done = 0
        self.init_phase = "running"
        self.stats["init_sequences"] += 1

    @staticmethod
    def _wait_end(cycle, wait):
        """First cycle e with 4 e >= 4 cycle + wait and e >= cycle + 1."""
        return max(-(-(4 * cycle + wait) // 4), cycle + 1)

    @staticmethod
    def _phase0_at_or_after(clock):
        return -(-clock // 4) * 4

    # commands

    def feed(self, cycle, phase, command):
        if command is None:
            return
        clock = 4 * cycle + phase
        name = command["cmd"]
        self.stats["commands"][name] = self.stats["commands"].get(name, 0) + 1
        self._settle(cycle)

        if self.last_clock is not None and clock <= self.last_clock:
            what = "second command on one DRAM clock" if clock == self.last_clock else "commands fed out of clock order"
            self._error(clock, f"{name}: {what}")
        self.last_clock = clock
        if cycle != self.cycle:
            self._new_cycle(cycle)

        if command.get("error"):
            self._error(clock, f"{name}: bad encoding, {command['error']}")
        if name == "BAD":
            return

        # A PREA that no REF follows at its tRP belongs to a reconfiguration.
        if self.prea_pending is not None and clock > self._phase0_at_or_after(self.prea_pending + self.params.tRP):
            self.prea_pending = None

        self._check_overdue(cycle)
        self._resolve_prea(name)
        self._check_reconfig_end(clock, name)
        self._check_init_step(clock, command)
        self._check_quiet_periods(clock, name)
        entry = None
        if "bank" in command and name in FIFO_KINDS:
            self._check_owner(clock, command)
            self._check_cycle_share(clock, name)
            if self.check_arbitration:
                entry = self._entry_bounds(command)
                self._check_requestor_gap(clock, command)
            if self.check_arbitration and self.init_phase == "running" and not (name in ("ACT", "PRE") and self._in_hold(cycle)):
                self._check_phase(clock, command, entry)
        elif name in MAINTENANCE:
            self.maintenance_clock = clock

        handler = getattr(self, "_on_" + name.lower())
        handler(clock, command)
        self.cycle_commands.append((clock, command))
        self.cycle_entries[clock] = entry

    def _owner(self, command):
        owners = [r for r, mask in enumerate(self.part) if (mask >> command["bank"]) & 1]
        return owners[0] if len(owners) == 1 else None

    def _check_owner(self, clock, command):
        bank = command["bank"]
        owners = [r for r, mask in enumerate(self.part) if (mask >> bank) & 1]
        if len(owners) != 1:
            self._error(clock, f"{command['cmd']} to bank {bank}, which {'no requestor' if not owners else 'several requestors'} own")
            return
        owner = owners[0]
        if "req" in command and command["req"] is not None and command["req"] != owner:
            self._error(clock, f"{command['cmd']} to bank {bank} by requestor {command['req']}, owner is {owner}")
        if command["cmd"] == "ACT":
            self.stats["act_by_req"][owner] += 1
        elif command["cmd"] == "PRE":
            self.stats["pre_by_req"][owner] += 1

    def _check_quiet_periods(self, clock, name):
        for earliest, what in self._quiet_limits(vars(self), name):
            self._need(clock, earliest, what)

    def _quiet_limits(self, state, name):
        p = self.params
        if name != "MRS":
            limits = [(state["last_mrs"] + p.tMOD, f"{name} after MRS + tMOD")]
        else:
            limits = [(state["last_mrs"] + p.tMRD, "MRS after MRS + tMRD")]
        limits.append((state["last_ref"] + p.tRFC, f"{name} after REF + tRFC"))
        limits.append((state["last_zqcl"] + p.tZQinit, f"{name} after ZQCL + tZQinit"))
        return limits

    def _bank_limits(self, state, name, bank):
        """Earliest clock and rule of every bank, group and rank timing that an ACT, RD, WR, PRE or PREA to bank waits for"""
        p = self.params
        group = bank >> 2
        limits = []
        if name == "ACT":
            limits.append((state["bank_pre"][bank] + p.tRP, f"ACT bank {bank} after PRE + tRP"))
            limits.append((state["bank_act"][bank] + p.tRC, f"ACT bank {bank} after ACT + tRC"))
            for other in range(4):
                same = other == group
                limits.append((state["bg_act"][other] + (p.tRRD_L if same else p.tRRD_S),
                               f"ACT bank {bank} after ACT in group {other} + tRRD_{'L' if same else 'S'}"))
            if len(state["act_history"]) >= 4:
                limits.append((state["act_history"][-4] + p.tFAW, f"ACT bank {bank} after fourth-last ACT + tFAW"))
        elif name in ("RD", "WR"):
            limits.append((state["bank_act"][bank] + p.tRCD, f"{name} bank {bank} after ACT + tRCD"))
            for other in range(4):
                same = other == group
                limits.append((state["bg_rdwr"][other] + (p.tCCD_L if same else p.tCCD_S),
                               f"{name} bank {bank} after RD/WR in group {other} + tCCD_{'L' if same else 'S'}"))
            if name == "RD":
                for other in range(4):
                    same = other == group
                    limits.append((state["bg_wr"][other] + p.CWL + 4 + (p.tWTR_L if same else p.tWTR_S),
                                   f"RD bank {bank} after WR in group {other} + CWL + 4 + tWTR_{'L' if same else 'S'}"))
                limits.append((state["mr0_dll_reset"] + p.tDLLK, f"RD bank {bank} after DLL reset + tDLLK"))
            else:
                limits.append((state["last_rd"] + p.tRTW, f"WR bank {bank} after RD + tRTW"))
        else:
            limits.append((state["bank_act"][bank] + p.tRAS, f"{name} bank {bank} after ACT + tRAS"))
            limits.append((state["bank_rd"][bank] + p.tRTP, f"{name} bank {bank} after RD + tRTP"))
            limits.append((state["bank_wr"][bank] + p.CWL + 4 + p.tWR, f"{name} bank {bank} after WR + CWL + 4 + tWR"))
        return limits

    def _check_init_step(self, clock, command):
        name = command["cmd"]
        if self.init_phase in ("reset", "handshake", "reset_released"):
            self._error(clock, f"{name} before the CKE rise of initialization")
            return
        if self.init_phase == "mrs":
            if name != "MRS" and not (name == "ZQCL" and len(self.mrs_sequence) == len(INIT_MR_ORDER)):
                self._error(clock, f"{name} during the initialization MRS sequence")
                return
            if clock % 4:
                self._error(clock, f"initialization {name} not at phase 0")
            if clock != self.mrs_expected_clock:
                self._error(clock, f"initialization {name} at clock {clock}, expected {self.mrs_expected_clock}")
            if name == "MRS":
                index = len(self.mrs_sequence)
                expected = INIT_MR_ORDER[index] if index < len(INIT_MR_ORDER) else None
                if command["mr"] != expected:
                    self._error(clock, f"initialization MRS to MR{command['mr']}, expected MR{expected}")
                elif command["value"] != self.params.mr[expected]:
                    self._error(clock, f"MRS MR{expected} value 0x{command['value']:04X}, programmed 0x{self.params.mr[expected]:04X}")
                if command["mr"] == 0:
                    self.init_mr0_clock = clock
                self.mrs_sequence.append(command["mr"])
                gap = self.params.tMOD if len(self.mrs_sequence) == len(INIT_MR_ORDER) else self.params.tMRD
                self.mrs_expected_clock = 4 * self._wait_end(clock // 4, gap)
            else:
                self.zqcl_clock = clock
                self.init_phase = "zq_wait"
                if not self.train_en:
                    self._start_running(self._init_waits_end())
            return
        if self.init_phase in ("zq_wait", "training") or clock < 4 * self.t0_low:
            self._error(clock, f"{name} before initialization was done")
            return
        if name in MAINTENANCE and clock % 4:
            self._error(clock, f"{name} not at phase 0")

    # placement within a cycle

    def _new_cycle(self, cycle):
        self.cycle = cycle
        self.cycle_commands = []
        self.cycle_entries = {}
        self.cycle_kinds = set()
        self.snapshot = {field: list(value) if isinstance(value, list) else value
                         for field, value in ((field, getattr(self, field)) for field in TIMING_FIELDS)}

    def _check_cycle_share(self, clock, name):
        kind = FIFO_KINDS[name]
        if kind in self.cycle_kinds:
            self._error(clock, f"{name}: second {kind} in one cycle")
        self.cycle_kinds.add(kind)

    def _check_requestor_gap(self, clock, command):
        """A command enters the FIFO 2 cycles after its requestor's previous command at the earliest."""
        owner = command.get("req")
        if owner is None:
            owner = self._owner(command)
        if owner is None:
            return
        cycle = clock // 4
        if cycle < self.request_cycle[owner] + 2:
            self._error(clock, f"{command['cmd']} of requestor {owner} in cycle {cycle}, "
                               f"its previous command was in cycle {self.request_cycle[owner]}")
        self.request_cycle[owner] = cycle
        self.request_last[owner] = (clock, command["cmd"], command["bank"])

    def _entry_bounds(self, command):
        """(requestor, lowest entry clock, exact entry clock or None) of a FIFO command, from the FIFO entry rules

        The entry clock is exact for an ACT after its requestor's PRE to the same bank, and for a RD or WR
        after its requestor's ACT to the same bank, because both commands then serve one access. A
        refresh or reconfiguration in between makes it a lower bound only.
        """
        owner = command.get("req")
        if owner is None:
            owner = self._owner(command)
        if owner is None:
            return None
        name = command["cmd"]
        bank = command["bank"]
        lowest = max([4 * (self.request_cycle[owner] + 2)] + [earliest for earliest, _ in self._entry_limits(name, bank)])
        previous = self.request_last[owner]
        exact = None
        if previous is not None and previous[0] > self.maintenance_clock and previous[2] == bank and (
                (name == "ACT" and previous[1] == "PRE") or (name in ("RD", "WR") and previous[1] == "ACT")):
            exact = lowest
        return owner, lowest, exact

    def _entry_limits(self, name, bank):
        p = self.params
        if name == "ACT":
            return [(self.bank_pre[bank] + p.tRP, "PRE"), (self.bank_act[bank] + p.tRC, "ACT"), (self.last_ref + p.tRFC, "REF")]
        if name in ("RD", "WR"):
            return [(self.bank_act[bank] + p.tRCD, "ACT")]
        return [(self.bank_act[bank] + p.tRAS, "ACT"), (self.bank_rd[bank] + p.tRTP, "RD"),
                (self.bank_wr[bank] + p.CWL + 4 + p.tWR, "WR")]

    def _check_phase(self, clock, command, entry=None):
        """A FIFO command takes the earliest phase of its cycle at which it is legal and which no older candidate took."""
        phase = clock % 4
        if not phase:
            return
        self.stats["late_phase_checks"] += 1
        taken = {when for when, _ in self.cycle_commands}
        for free in range(clock - phase, clock):
            if free not in taken and self._legal_at(free, command["cmd"], command["bank"]):
                self._error(clock, f"{command['cmd']} bank {command['bank']} placed at phase {phase}, "
                                   f"but it was legal at the free phase {free % 4}")
                return

        # Count a phase taken by a provably younger candidate as free
        if entry is None or entry[2] is None:
            return
        owner, _, exact = entry
        for when, other in self.cycle_commands:
            other_entry = self.cycle_entries.get(when)
            if when < clock - phase or other_entry is None:
                continue
            self.stats["age_order_checks"] += 1
            if (other_entry[1], other_entry[0]) > (exact, owner) and self._legal_at(when, command["cmd"], command["bank"]):
                self._error(clock, f"{command['cmd']} bank {command['bank']} of requestor {owner} (entry clock {exact}) "
                                   f"placed at phase {phase}, but it was legal at phase {when % 4}, which the younger "
                                   f"{other['cmd']} of requestor {other_entry[0]} (entry clock {other_entry[1]} or later) took")
                return

    def _legal_at(self, clock, name, bank):
        state = {field: list(value) if isinstance(value, list) else value for field, value in self.snapshot.items()}
        for when, command in self.cycle_commands:
            if when < clock:
                self._apply(state, when, command)
        return self._legal(state, clock, name, bank)

    @staticmethod
    def _apply(state, clock, command):
        name = command["cmd"]
        bank = command.get("bank")
        if name == "ACT":
            state["open_row"][bank] = command["row"]
            state["bank_act"][bank] = clock
            state["bank_rd"][bank] = NEVER
            state["bank_wr"][bank] = NEVER
            state["bg_act"][bank >> 2] = clock
            state["act_history"] = (state["act_history"] + [clock])[-4:]
        elif name in ("RD", "WR"):
            state["bank_rd" if name == "RD" else "bank_wr"][bank] = clock
            state["bg_rdwr"][bank >> 2] = clock
            if name == "RD":
                state["last_rd"] = clock
            else:
                state["bg_wr"][bank >> 2] = clock
        elif name == "PRE":
            state["open_row"][bank] = None
            state["bank_pre"][bank] = clock
        elif name == "PREA":
            for index in range(16):
                if state["open_row"][index] is not None:
                    state["bank_pre"][index] = clock
                else:
                    state["bank_pre"][index] = max(state["bank_pre"][index], clock)
                state["open_row"][index] = None
            state["prea_pending"] = clock
        elif name == "REF":
            state["last_ref"] = clock
            state["prea_pending"] = None
        elif name == "MRS":
            state["last_mrs"] = clock
            state["prea_pending"] = None
            if command["mr"] == 0 and (command["value"] >> 8) & 1:
                state["mr0_dll_reset"] = clock
        elif name == "ZQCL":
            state["last_zqcl"] = clock

    def _legal(self, state, clock, name, bank):
        if state["prea_pending"] is not None:
            return False

        # ACT needs a closed bank, RD, WR and PRE an open one
        if (state["open_row"][bank] is None) != (name == "ACT"):
            return False
        limits = self._quiet_limits(state, name) + self._bank_limits(state, name, bank)
        return clock >= max(earliest for earliest, _ in limits)

    # per command

    def _all_idle(self, clock, name):
        open_banks = [b for b in range(16) if self.open_row[b] is not None]
        if open_banks:
            self._error(clock, f"{name} with banks {open_banks} open")

    def _precharge_done(self, clock, name):
        for bank in range(16):
            self._need(clock, self.bank_pre[bank] + self.params.tRP, f"{name} after bank {bank} precharge + tRP")

    def _check_bank_limits(self, clock, name, bank):
        for earliest, what in self._bank_limits(vars(self), name, bank):
            self._need(clock, earliest, what)

    def _on_act(self, clock, command):
        bank = command["bank"]
        if self.open_row[bank] is not None:
            self._error(clock, f"ACT to bank {bank}, which holds row {self.open_row[bank]}")
        if self.closed_row[bank] is not None and command["row"] == self.closed_row[bank]:
            self._error(clock, f"ACT to bank {bank} opens row {command['row']} again, which the PRE before it closed (open-row policy)")
        self._check_bank_limits(clock, "ACT", bank)
        self._check_refresh_drain(clock, command)
        self.closed_row[bank] = None
        self._apply(vars(self), clock, command)

    def _column(self, clock, command):
        name = command["cmd"]
        bank = command["bank"]
        if self.open_row[bank] is None:
            self._error(clock, f"{name} to idle bank {bank}")
        self._check_bank_limits(clock, name, bank)
        self._check_refresh_drain(clock, command)
        self._apply(vars(self), clock, command)

    _on_rd = _column
    _on_wr = _column

    def _on_pre(self, clock, command):
        bank = command["bank"]
        if self.open_row[bank] is None:
            self._error(clock, f"PRE to idle bank {bank}")
        self._check_refresh_drain(clock, command)
        self._check_bank_limits(clock, "PRE", bank)
        self.closed_row[bank] = self.open_row[bank]
        self._apply(vars(self), clock, command)

    def _on_prea(self, clock, command):
        # A PREA from the due cycle on is a refresh's when a REF follows it, else a reconfiguration's.
        if self.init_phase == "running" and self._in_hold(clock // 4):
            self.prea_undecided = (clock, self._refresh_prea_expectation(), self._reconfig_prea_window(clock))
        elif self.init_phase == "running":
            self._start_reconfig(clock, self._reconfig_prea_window(clock))
        for bank in range(16):
            if self.open_row[bank] is not None:
                self._check_bank_limits(clock, "PREA", bank)
        self._apply(vars(self), clock, command)

    def _start_reconfig(self, clock, window):
        self.reconfig_index = 0
        self.reconfig_next_mrs = 4 * self._wait_end(clock // 4, self.params.tRP)
        self.reconfig_expect_mrs = self.armed_reconfig
        self.armed_reconfig = None
        self.reconfig_end = self._wait_end(clock // 4, self.params.tRP)
        self.reconfig_start_low = None
        self._check_reconfig_prea(clock, window)

    def _resolve_prea(self, name):
        if self.prea_undecided is None:
            return
        clock, expectation, window = self.prea_undecided
        self.prea_undecided = None
        if name in ("MRS", "PREA"):
            self._start_reconfig(clock, window)
        else:
            self._check_refresh_prea(clock, *expectation)

    def _prea_ready(self):
        """Earliest clock at which every open bank allows a PRE"""
        ready = NEVER
        for bank in range(16):
            if self.open_row[bank] is not None:
                ready = max([ready] + [earliest for earliest, _ in self._bank_limits(vars(self), "PREA", bank)])
        return ready

    def _refresh_prea_expectation(self):
        """PREA at phase 0 of the first cycle from max(D + 2, L + 2, F + 3) at which every bank allows a PRE.

        F is the end cycle of the last reconfiguration placed before it,
        unless its CTRL write shows that it started in cycle D - 1 or later.
        Returns the clock and F when F + 3 lies past D + 2, else None.
        """
        p = self.params
        due, _ = self._refresh_window(self.refs_done + 1)
        floor = due + 2
        if self.hold_last_rdwr is not None:
            floor = max(floor, self.hold_last_rdwr // 4 + 2)
        end = None
        if self.reconfig_end != NEVER and (self.reconfig_start_low is None or self.reconfig_start_low <= due - 2):
            end = self.reconfig_end
            floor = max(floor, end + 3)
        ready = max(4 * floor, self.last_ref + p.tRFC, self._prea_ready())
        return self._phase0_at_or_after(ready), end if end is not None and end + 3 > due + 2 else None

    def _check_refresh_prea(self, clock, expected, end):
        k = self.refs_done + 1
        due, _ = self._refresh_window(k)
        self.refresh_overlap = end is not None
        why = f"due cycle {due}, last drain RD or WR at {self.hold_last_rdwr}, then tRAS, tRTP and write recovery"

        # Count the refreshes that waited for the end cycle F of a reconfiguration
        if end is not None:
            self.stats["refreshes_after_reconfig"] += 1
            extra = clock // 4 - end
            self.stats["reconfig_wait_extra"] = max(self.stats["reconfig_wait_extra"] or 0, extra)
            if clock != expected:
                self._error(clock, f"refresh {k} PREA at clock {clock}, expected {expected} ({why}, "
                                   f"reconfiguration end cycle {end} + 3)")
        elif clock != expected:
            self._error(clock, f"refresh {k} PREA at clock {clock}, expected {expected} ({why})")

    def _reconfig_prea_window(self, clock):
        """Earliest and latest clock of a reconfiguration PREA from the window of its start cycle S.

        S lies after the first cycle of its CTRL write and no later than
        the cycle in which that write completes. A refresh due in cycle
        S + 1 or earlier goes first, so a refresh already pending here
        bounds S from above and the last refresh placed bounds it from
        below. A write that has not completed yet leaves the latest clock
        open, because it then completes after this PREA.
        """
        if self.release is None:
            return None
        first, done = self.release
        low, high = first + 1, done
        pending_due = last_due = None
        if self.t0_low is not None:
            due, _ = self._refresh_window(self.refs_done + 1)
            if clock // 4 >= due:
                pending_due = due
                high = due - 2 if high is None else min(high, due - 2)
            if self.refs_done:
                last_due, _ = self._refresh_window(self.refs_done)
                low = max(low, last_due - 1)

        # Name the refresh that the start window puts on the other side
        order = None
        if high is not None and low > high:
            if pending_due is not None and first + 1 > pending_due - 2:
                order = (f"ahead of refresh {self.refs_done + 1}, due in cycle {pending_due}, though its CTRL write "
                         f"began in cycle {first}, so the reconfiguration started in cycle {pending_due - 1} or later")
            else:
                order = (f"after refresh {self.refs_done}, due in cycle {last_due}, though its CTRL write "
                         f"completed in cycle {done}, so the reconfiguration started in cycle {last_due - 2} or earlier")
        ready = self._prea_ready()

        def placed(start):
            return self._phase0_at_or_after(max(4 * (max(start, self.pending_end) + 3), ready))

        earliest = placed(low)
        latest = placed(high) if high is not None else None
        why = (f"CTRL write from cycle {first} to {done}, pending end {self.pending_end if self.pending_end != NEVER else 'none'}, "
               f"then the PRE limits of every bank")
        return {"earliest": earliest, "latest": latest, "start_low": low, "order": order, "why": why}

    def _check_reconfig_prea(self, clock, window):
        if window is None:
            if self.watch_releases:
                self._error(clock, "reconfiguration PREA without a CTRL write that cleared DRAIN_REQ before it")
            else:
                self.stats["reconfig_prea_unjudged"] += 1
            return
        self.release = None
        self.reconfig_start_low = window["start_low"]
        self.stats["reconfig_prea_judged"] += 1
        earliest, latest = window["earliest"], window["latest"]
        if window["order"]:
            self._error(clock, f"reconfiguration PREA at clock {clock} {window['order']}")
        elif earliest == latest and clock != earliest:
            self._error(clock, f"reconfiguration PREA at clock {clock}, expected {earliest} ({window['why']})")
        elif clock < earliest or (latest is not None and clock > latest):
            self._error(clock, f"reconfiguration PREA at clock {clock}, outside clocks {earliest} to {latest} ({window['why']})")

    def _on_ref(self, clock, command):
        self._all_idle(clock, "REF")
        self._precharge_done(clock, "REF")
        if self.prea_pending is None:
            self._error(clock, "REF without a PREA before it at the first phase 0 after PREA + tRP")
        else:
            expected = self._phase0_at_or_after(self.prea_pending + self.params.tRP)
            if clock != expected:
                self._error(clock, f"REF at clock {clock}, expected the first phase 0 after PREA + tRP, {expected}")
        self.reconfig_index = None
        self._apply(vars(self), clock, command)
        self.stats["refreshes"] += 1
        self.stats["hold_rdwr_max"] = max(self.stats["hold_rdwr_max"], len(self.hold_owners))
        self.hold_owners = set()
        self.hold_last_rdwr = None

        if self.t0_low is None:
            return
        k = self.refs_done + 1
        due, late = self._refresh_window(k)
        cycle = clock // 4
        if cycle < due:
            self._error(clock, f"REF {k} in cycle {cycle}, before its due cycle {due}")
        elif cycle > late:
            self._error(clock, f"REF {k} in cycle {cycle}, over the due-to-REF limit (latest {late})")
        delay = cycle - due
        best = self.stats["ref_delay_max"]
        self.stats["ref_delay_max"] = delay if best is None else max(best, delay)

        if self.pending_end > due:
            self.stats["queued_refreshes"] += 1
        self.pending_end = -(-(clock + self.params.tRFC) // 4)
        pending = self.pending_end - due
        longest = self.stats["pending_max"]
        self.stats["pending_max"] = pending if longest is None else max(longest, pending)
        if self.pending_limit_cyc is not None and pending > self.pending_limit_cyc and not self.refresh_overlap:
            self._error(clock, f"refresh {k} pending for {pending} cycles from its due cycle {due}, "
                               f"over the largest pending time {self.pending_limit_cyc}")

        # Judge a refresh that waited for a reconfiguration against its own limit
        if self.refresh_overlap:
            longest = self.stats["reconfig_pending_max"]
            self.stats["reconfig_pending_max"] = pending if longest is None else max(longest, pending)
            limit = self.reconfig_pending_limit_cyc
            if limit is not None and pending > limit:
                self._error(clock, f"refresh {k} waited for a reconfiguration and was pending for {pending} cycles "
                                   f"from its due cycle {due}, over the largest such pending time {limit}")
        self.refresh_overlap = False
        self.refs_done = k

    def _check_refresh_drain(self, clock, command):
        if self.t0_low is None:
            return
        name = command["cmd"]
        due, _ = self._refresh_window(self.refs_done + 1)
        cycle = clock // 4
        if name in ("ACT", "PRE") and cycle >= due:
            self._error(clock, f"{name} while refresh {self.refs_done + 1} is pending (due in cycle {due})")
        if name in ("RD", "WR") and self.prea_pending is not None:
            self._error(clock, f"{name} between PREA and REF")
        if name in ("RD", "WR") and cycle >= due and self.init_phase == "running":
            owner = command.get("req")
            if owner is None:
                owner = self._owner(command)
            if owner in self.hold_owners:
                self._error(clock, f"second {name} of requestor {owner} in the hold of refresh {self.refs_done + 1} "
                                   f"(due in cycle {due}), only an access started before the due cycle may drain")
            self.hold_owners.add(owner)
            self.hold_last_rdwr = clock

    def _check_reconfig_end(self, clock, name):
        """A started MRS replay runs to its end, and an armed one starts."""
        if self.reconfig_index is None or name == "MRS":
            return
        if self.reconfig_index or self.reconfig_expect_mrs:
            self._error(clock, f"{name} after {self.reconfig_index} reconfiguration MRS, before the replay was complete")
        self.reconfig_index = None

    def _on_mrs(self, clock, command):
        self._all_idle(clock, "MRS")
        self._precharge_done(clock, "MRS")
        if self.init_phase == "running":
            self._check_reconfig_mrs(clock, command)
        self._apply(vars(self), clock, command)

    def _check_reconfig_mrs(self, clock, command):
        order = [m for m in INIT_MR_ORDER if not (m == 6 and self.train_en)]
        if self.reconfig_index is None:
            self._error(clock, f"MRS to MR{command['mr']} outside a sequence that starts with PREA")
            return
        if self.reconfig_expect_mrs is False:
            self._error(clock, f"MRS to MR{command['mr']} in a reconfiguration that changed no mode register, CL or CWL")
        if self.reconfig_index == 0:
            self.stats["reconfig_sequences"] += 1
        if clock != self.reconfig_next_mrs:
            first = "tRP after PREA" if self.reconfig_index == 0 else "tMRD after the MRS before"
            self._error(clock, f"reconfiguration MRS to MR{command['mr']} at clock {clock}, expected {self.reconfig_next_mrs} ({first})")
        self.reconfig_next_mrs = 4 * self._wait_end(clock // 4, self.params.tMRD)
        self.reconfig_end = self._wait_end(clock // 4, self.params.tMOD)
        expected = order[self.reconfig_index]
        value = self.params.mr[expected]
        if expected == 0:
            value &= ~(1 << 8)
        if command["mr"] != expected:
            self._error(clock, f"reconfiguration MRS to MR{command['mr']}, expected MR{expected}")
        elif command["value"] != value:
            self._error(clock, f"reconfiguration MRS MR{expected} value 0x{command['value']:04X}, expected 0x{value:04X}")
        self.reconfig_index += 1
        if self.reconfig_index == len(order):
            self.reconfig_index = None

    def _on_zqcl(self, clock, command):
        self._all_idle(clock, "ZQCL")
        self._precharge_done(clock, "ZQCL")
        # The initialization step has already moved a run without training on to running.
        if self.init_phase == "running" and clock != self.zqcl_clock:
            self._error(clock, "ZQCL outside initialization")
        self._apply(vars(self), clock, command)
