"""DFI command timing checker, independent of the RTL and of the reference model.

API
    DfiChecker(params, part=None, train_en=True, ref_limit_cyc=None, name="dfi")
        params: an env.params.Params. part: 8 bank masks (default params.part).
        ref_limit_cyc: largest due-to-REF delay accepted, in cycles
        (default tREFI / 4 - 1, the point at which the next refresh falls due).
    feed(cycle, phase, command)
        One command on DFI at clock 4 cycle + phase. command is a dict as
        made by env.dfi.decode ({"cmd": "RD", "bank": 5, "col": 64, ...}),
        optionally with "req" (the issuing requestor, checked against the
        bank's owner). Commands must be fed in clock order.
    event(cycle, name, phase=0)
        Signal-level events: "init_start" (dfi_init_start rises),
        "init_complete" (first cycle dfi_init_complete is high),
        "reset_n_rise", "reset_n_fall", "cke_rise", "train_start",
        "train_done", "init_done" (STATUS.INIT_DONE set, cycle T0). T0 is
        the cycle after dfi_train_done is first high, or without training
        the cycle in which the tZQinit and tDLLK waits end. An "init_done"
        event sets T0 when neither is known and must fall on T0 otherwise.
    set_params(params), set_partition(part), set_train_en(flag)
        Reconfiguration while drained. New MRS values are expected from then on.
    finish(cycle)
        Checks that no refresh is overdue at the end of the run.
    errors (list of text), error_count, stats (dict), report() -> text,
    assert_clean() raises AssertionError with the report.
"""

INIT_MR_ORDER = (3, 6, 5, 4, 2, 1, 0)
MAINTENANCE = ("PREA", "REF", "MRS", "ZQCL")
MAX_STORED_ERRORS = 50
NEVER = -(10**12)


class DfiChecker:
    def __init__(self, params, part=None, train_en=True, ref_limit_cyc=None, name="dfi"):
        self.name = name
        self.params = params
        self.part = list(part if part is not None else params.part)
        self.train_en = train_en
        self.ref_limit_cyc = ref_limit_cyc
        self.errors = []
        self.error_count = 0
        self.stats = {
            "commands": {},
            "act_by_req": [0] * 8,
            "pre_by_req": [0] * 8,
            "refreshes": 0,
            "ref_delay_max": None,
            "init_sequences": 0,
            "reconfig_sequences": 0,
        }
        self.last_clock = None
        self._dram_reset()

    # state

    def _dram_reset(self):
        self.open_row = [None] * 16
        self.bank_act = [NEVER] * 16
        self.bank_pre = [NEVER] * 16
        self.bank_rd = [NEVER] * 16
        self.bank_wr = [NEVER] * 16
        self.act_history = []
        self.bg_act = [NEVER] * 4
        self.bg_rdwr = [NEVER] * 4
        self.bg_wr = [NEVER] * 4
        self.last_rdwr = NEVER
        self.last_rd = NEVER
        self.last_ref = NEVER
        self.last_mrs = NEVER
        self.last_zqcl = NEVER
        self.mr0_dll_reset = NEVER
        self.prea_pending = None
        self.reconfig_index = None

        self.init_phase = "reset"
        self.init_start_cycle = None
        self.init_complete_cycle = None
        self.reset_rise_cycle = None
        self.cke_rise_clock = None
        self.mrs_sequence = []
        self.mrs_expected_clock = None
        self.zqcl_clock = None

        # T0 is exact, and t0_low and t0_high stay equal for the tests that read them
        self.t0_low = None
        self.t0_high = None
        self.init_done_seen = False
        self.refs_done = 0

    def set_params(self, params):
        self.params = params

    def set_partition(self, part):
        self.part = list(part)

    def set_train_en(self, flag):
        self.train_en = flag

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
            f"refreshes {self.stats['refreshes']}, largest due-to-REF delay {self.stats['ref_delay_max']} cycles"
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

    def finish(self, cycle):
        self._check_overdue(cycle)

    # signal events

    def event(self, cycle, name, phase=0):
        clock = 4 * cycle + phase
        if name == "reset_n_fall":
            self._dram_reset()
        elif name == "init_start":
            self._dram_reset()
            self.init_phase = "handshake"
            self.init_start_cycle = cycle
        elif name == "init_complete":
            if self.init_phase == "handshake" and self.init_complete_cycle is None:
                self.init_complete_cycle = cycle
        elif name == "reset_n_rise":
            self.reset_rise_cycle = cycle
            if self.init_complete_cycle is None:
                self._error(clock, "dfi_reset_n rose before the PHY init handshake completed")
            else:
                expected = self.init_complete_cycle + 1 + self.params.T_RESET_CYC
                if cycle != expected:
                    self._error(clock, f"dfi_reset_n rose in cycle {cycle}, expected {expected} (I + 1 + T_RESET_CYC)")
            self.init_phase = "reset_released"
        elif name == "cke_rise":
            self.cke_rise_clock = clock
            if self.reset_rise_cycle is None:
                self._error(clock, "dfi_cke rose while DRAM reset was asserted")
            else:
                expected = self.reset_rise_cycle + self.params.T_CKE_CYC
                if cycle != expected:
                    self._error(clock, f"dfi_cke rose in cycle {cycle}, expected {expected} (T_CKE_CYC after dfi_reset_n)")
            self.init_phase = "mrs"
            self.mrs_sequence = []
            self.mrs_expected_clock = self._phase0_at_or_after(clock + self.params.tXPR)
        elif name == "train_start":
            if self.init_phase != "zq_wait" or self.zqcl_clock is None:
                self._error(clock, "dfi_train_start rose before the MRS and ZQCL steps were done")
            else:
                self._need(clock, self.zqcl_clock + self.params.tZQinit, "dfi_train_start after ZQCL + tZQinit")
                self._need(clock, self.mr0_dll_reset + self.params.tDLLK, "dfi_train_start after MR0 + tDLLK")
            self.init_phase = "training"
        elif name == "train_done":
            if self.init_phase != "training":
                self._error(clock, "dfi_train_done seen with no training requested")
            else:
                self._start_running(cycle + 1)
        elif name == "init_done":
            self._on_init_done(cycle)
        else:
            raise ValueError(f"unknown event {name}")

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

        if self.last_clock is not None and clock <= self.last_clock:
            what = "second command on one DRAM clock" if clock == self.last_clock else "commands fed out of clock order"
            self._error(clock, f"{name}: {what}")
        self.last_clock = clock

        if command.get("error"):
            self._error(clock, f"{name}: bad encoding, {command['error']}")
        if name == "BAD":
            return

        # A PREA that no REF follows at its tRP belongs to a reconfiguration.
        if self.prea_pending is not None and clock > self._phase0_at_or_after(self.prea_pending + self.params.tRP):
            self.prea_pending = None

        self._check_overdue(cycle)
        self._check_init_step(clock, command)
        self._check_quiet_periods(clock, name)
        if "bank" in command and name in ("ACT", "PRE", "RD", "WR"):
            self._check_owner(clock, command)

        handler = getattr(self, "_on_" + name.lower())
        handler(clock, command)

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
        p = self.params
        if name != "MRS":
            self._need(clock, self.last_mrs + p.tMOD, f"{name} after MRS + tMOD")
        else:
            self._need(clock, self.last_mrs + p.tMRD, "MRS after MRS + tMRD")
        self._need(clock, self.last_ref + p.tRFC, f"{name} after REF + tRFC")
        self._need(clock, self.last_zqcl + p.tZQinit, f"{name} after ZQCL + tZQinit")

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
                self.mrs_sequence.append(command["mr"])
                gap = self.params.tMOD if len(self.mrs_sequence) == len(INIT_MR_ORDER) else self.params.tMRD
                self.mrs_expected_clock = self._phase0_at_or_after(clock + gap)
            else:
                self.zqcl_clock = clock
                self.init_phase = "zq_wait"
                if not self.train_en:
                    self._start_running(max(self._wait_end(clock // 4, self.params.tZQinit),
                                            self._wait_end(self.mr0_dll_reset // 4, self.params.tDLLK)))
            return
        if self.init_phase in ("zq_wait", "training") or clock < 4 * self.t0_low:
            self._error(clock, f"{name} before initialization was done")
            return
        if name in MAINTENANCE and clock % 4:
            self._error(clock, f"{name} not at phase 0")

    # per command

    def _all_idle(self, clock, name):
        open_banks = [b for b in range(16) if self.open_row[b] is not None]
        if open_banks:
            self._error(clock, f"{name} with banks {open_banks} open")

    def _precharge_done(self, clock, name):
        for bank in range(16):
            self._need(clock, self.bank_pre[bank] + self.params.tRP, f"{name} after bank {bank} precharge + tRP")

    def _pre_bank(self, clock, bank, name):
        p = self.params
        self._need(clock, self.bank_act[bank] + p.tRAS, f"{name} bank {bank} after ACT + tRAS")
        self._need(clock, self.bank_rd[bank] + p.tRTP, f"{name} bank {bank} after RD + tRTP")
        self._need(clock, self.bank_wr[bank] + p.CWL + 4 + p.tWR, f"{name} bank {bank} after WR + CWL + 4 + tWR")
        self.open_row[bank] = None
        self.bank_pre[bank] = clock

    def _on_act(self, clock, command):
        p = self.params
        bank = command["bank"]
        group = bank >> 2
        if self.open_row[bank] is not None:
            self._error(clock, f"ACT to bank {bank}, which holds row {self.open_row[bank]}")
        self._need(clock, self.bank_pre[bank] + p.tRP, f"ACT bank {bank} after PRE + tRP")
        self._need(clock, self.bank_act[bank] + p.tRC, f"ACT bank {bank} after ACT + tRC")
        for other in range(4):
            gap = p.tRRD_L if other == group else p.tRRD_S
            self._need(clock, self.bg_act[other] + gap, f"ACT bank {bank} after ACT in group {other} + tRRD_{'L' if other == group else 'S'}")
        if len(self.act_history) >= 4:
            self._need(clock, self.act_history[-4] + p.tFAW, f"ACT bank {bank} after fourth-last ACT + tFAW")
        self._check_refresh_drain(clock, "ACT")

        self.open_row[bank] = command["row"]
        self.bank_act[bank] = clock
        self.bank_rd[bank] = NEVER
        self.bank_wr[bank] = NEVER
        self.bg_act[group] = clock
        self.act_history = (self.act_history + [clock])[-4:]

    def _column(self, clock, command):
        p = self.params
        name = command["cmd"]
        bank = command["bank"]
        group = bank >> 2
        if self.open_row[bank] is None:
            self._error(clock, f"{name} to idle bank {bank}")
        self._need(clock, self.bank_act[bank] + p.tRCD, f"{name} bank {bank} after ACT + tRCD")
        for other in range(4):
            same = other == group
            self._need(clock, self.bg_rdwr[other] + (p.tCCD_L if same else p.tCCD_S),
                       f"{name} bank {bank} after RD/WR in group {other} + tCCD_{'L' if same else 'S'}")
        return bank, group

    def _on_rd(self, clock, command):
        p = self.params
        bank, group = self._column(clock, command)
        for other in range(4):
            same = other == group
            self._need(clock, self.bg_wr[other] + p.CWL + 4 + (p.tWTR_L if same else p.tWTR_S),
                       f"RD bank {bank} after WR in group {other} + CWL + 4 + tWTR_{'L' if same else 'S'}")
        self._need(clock, self.mr0_dll_reset + p.tDLLK, f"RD bank {bank} after DLL reset + tDLLK")
        self._check_refresh_drain(clock, "RD")
        self.bank_rd[bank] = clock
        self.bg_rdwr[group] = clock
        self.last_rdwr = clock
        self.last_rd = clock

    def _on_wr(self, clock, command):
        bank, group = self._column(clock, command)
        self._need(clock, self.last_rd + self.params.tRTW, f"WR bank {bank} after RD + tRTW")
        self._check_refresh_drain(clock, "WR")
        self.bank_wr[bank] = clock
        self.bg_rdwr[group] = clock
        self.bg_wr[group] = clock
        self.last_rdwr = clock

    def _on_pre(self, clock, command):
        bank = command["bank"]
        if self.open_row[bank] is None:
            self._error(clock, f"PRE to idle bank {bank}")
        self._check_refresh_drain(clock, "PRE")
        self._pre_bank(clock, bank, "PRE")

    def _on_prea(self, clock, command):
        for bank in range(16):
            if self.open_row[bank] is not None:
                self._pre_bank(clock, bank, "PREA")
            else:
                self.bank_pre[bank] = max(self.bank_pre[bank], clock)
        self.prea_pending = clock
        if self.init_phase == "running":
            self.reconfig_index = 0

    def _on_ref(self, clock, command):
        self._all_idle(clock, "REF")
        self._precharge_done(clock, "REF")
        if self.prea_pending is None:
            self._error(clock, "REF without a PREA before it at the first phase 0 after PREA + tRP")
        else:
            expected = self._phase0_at_or_after(self.prea_pending + self.params.tRP)
            if clock != expected:
                self._error(clock, f"REF at clock {clock}, expected the first phase 0 after PREA + tRP, {expected}")
        self.prea_pending = None
        self.reconfig_index = None
        self.last_ref = clock
        self.stats["refreshes"] += 1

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
        self.refs_done = k

    def _check_refresh_drain(self, clock, name):
        if self.t0_low is None:
            return
        due, _ = self._refresh_window(self.refs_done + 1)
        cycle = clock // 4
        if name in ("ACT", "PRE") and cycle >= due:
            self._error(clock, f"{name} while refresh {self.refs_done + 1} is pending (due in cycle {due})")
        if name in ("RD", "WR") and self.prea_pending is not None:
            self._error(clock, f"{name} between PREA and REF")

    def _on_mrs(self, clock, command):
        p = self.params
        self._all_idle(clock, "MRS")
        self._precharge_done(clock, "MRS")
        if self.init_phase == "running":
            self._check_reconfig_mrs(clock, command)
        self.last_mrs = clock
        self.prea_pending = None
        if command["mr"] == 0 and (command["value"] >> 8) & 1:
            self.mr0_dll_reset = clock

    def _check_reconfig_mrs(self, clock, command):
        order = [m for m in INIT_MR_ORDER if not (m == 6 and self.train_en)]
        if self.reconfig_index is None:
            self._error(clock, f"MRS to MR{command['mr']} outside a sequence that starts with PREA")
            return
        if self.reconfig_index == 0:
            self.stats["reconfig_sequences"] += 1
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
        self.last_zqcl = clock
