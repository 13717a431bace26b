"""Butterfly-DMC worst-case latency bound calculator."""

import itertools
import sys

NUM_REQ = 8
NUM_CLASS = 4
BOUND_MAX = 0xFFFF
MIN_TRFC = 8
T_RRD_S_MIN = 4
ACT_TO_ACT_MIN = 13

# PREA is on DFI no earlier than two cycles after the due cycle and after the last drained RD or WR
PREA_DELAY = 2

# Latest FIFO entry of a drained RD or WR from clock 4 D, two cycles after a command in cycle D - 1
DRAIN_ENTRY = 4

# The victim's previous ACT, relative to clock 4 S: its RD or WR issued by clock 3 and entered no earlier than
# two cycles after the ACT's cycle, so the ACT was at clock -2 at the latest (tRCD would give 3 - tRCD, which
# would make the bound fall as tRCD grows)
OWN_ACT_LATEST = -2
CLASS_NAMES = ("open read", "closed read", "open write", "closed write")


def _round_up4(clock):
    return -(-clock // 4) * 4


def _cycle(clock):
    return clock // 4


def _wait_end(cycle, wait):
    """First cycle e with 4 e >= 4 cycle + wait and e >= cycle + 1, the wait rule of Initialization"""
    return max(-(-(4 * cycle + wait) // 4), cycle + 1)


class Terms:
    """Named intermediate values of one bound, for reports and tests."""

    def __init__(self):
        self.values = {}

    def __setitem__(self, name, value):
        self.values[name] = value

    def __getitem__(self, name):
        return self.values[name]

    def __repr__(self):
        return ", ".join(f"{name} {value}" for name, value in self.values.items())


# closed bounds of the tRCD sweep, shared by every calculator of one run
_SWEEP_CACHE = {}


def _sweep_key(params, part, trcd):
    timing = dict(params.timing, tRCD=trcd)
    return (tuple(sorted(timing.items())), tuple(sorted(params.dfi.items())), tuple(params.mr), tuple(part))


class BoundCalculator:
    """Bounds for one parameter set and partition table.

    params: an object with the specification's timing and DFI names as
    attributes (CL, CWL, tRCD, ..., tphy_wrlat, ...). part: 8 bank masks.

    The bound follows the single-request analysis of "Worst Case Analysis of DRAM
    Latency in Multi-Requestor Systems" (Wu, Krish, Pellizzoni): the latency of
    an access splits into arrival to column command, which depends on the state
    of its bank (PRE, ACT, tRP, tRCD, tRAS, tRC and the other requestors' ACTs
    under tRRD and tFAW), and column command to data, which is worst when the
    other requestors alternate reads and writes (tRTW, tWTR, tCCD). Each
    interfering requestor delays a command of the requestor under analysis at
    most once per command type, because it holds at most one command in the
    global FIFO and a younger command never passes an older one of its type.

    The calculator extends the analysis with the controller's own rules, as the
    interface specification states them:

    * latency runs from the start cycle to the completion cycle, in cycles;
    * a command enters the FIFO no earlier than 4 (d + 2), two cycles after the
      requestor's previous command or the start (front end), and data completes
      a fixed number of clocks after RD or WR (back end);
    * at most one ACT, one RD or WR and one PRE issue per cycle, a candidate
      that finds its phase taken by an older candidate moves to a later phase,
      and a second PRE waits for the next cycle;
    * refresh: at most one refresh falls into a bound; its drain, PREA (two
      cycles after the due cycle and after the last drained RD or WR at the
      earliest), tRP, REF and tRFC are counted. The refresh can fall due
      before the victim's PRE, so that the refresh's PREA replaces it, or
      after the PRE and before the ACT, so that the victim pays both; the
      bound takes the worse of the two instead of adding the refresh to the
      whole closed path;
    * bank groups: every gap between two commands of the chain is taken at its
      _L value, because the order of the interfering commands is not known and
      consecutive ones may share a bank group; the _S values can only shorten a
      gap, so they do not enter the bound.

    All times below are DRAM clocks (nCK) relative to clock 4 S, where S is the
    start cycle, unless a name ends in _cyc.
    """

    def __init__(self, params, part=None, envelope=True):
        self.p = params
        self.part = list(part if part is not None else params.part)
        self.active = [req for req in range(NUM_REQ) if self.part[req]]
        self.envelope = envelope
        self._cache = {}

    # gaps between column commands

    def gap(self, first, second):
        """Longest legal gap from a column command of type first to one of type second ('R' or 'W').

        W to R is write latency plus burst plus tWTR_L (the spec's CWL + 4 +
        tWTR), R to W is tRTW, and a repeat of one type is tCCD_L. tCCD_L is
        the floor of every gap.
        """
        p = self.p
        if first == "W" and second == "R":
            return max(p.CWL + 4 + p.tWTR_L, p.tCCD_L)
        if first == "R" and second == "W":
            return max(p.tRTW, p.tCCD_L)
        return p.tCCD_L

    def chain(self, links, last):
        """Longest chain of column commands with the given number of links ending in type last.

        The longest sum of adjacent gaps bounds the issue time of the last
        command, because every non-adjacent constraint (W to a later R,
        R to a later W, any to a later one of its type) is covered by the
        sum of the gaps between them.
        """
        best = {"R": 0, "W": 0}
        for _ in range(links):
            best = {kind: max(best[before] + self.gap(before, kind) for before in "RW") for kind in "RW"}
        return best[last]

    def chain_sequences(self, links):
        """Every type sequence of links + 1 column commands, with their issue times from 0."""
        for kinds in itertools.product("RW", repeat=links + 1):
            times = [0]
            for before, kind in zip(kinds, kinds[1:]):
                times.append(times[-1] + self.gap(before, kind))
            yield kinds, times

    def older_splits(self, entry, older, interferers):
        """(count, collisions, last_before) for every split of the older commands ahead of a column command.

        count older RD or WR issue ahead of it, and every other interferer
        takes its phase once (collisions). When every requestor that can hold
        an older column command holds one, the command just before entry is
        not one of theirs unless its requestor's next command entered by
        clock entry, which needs it in cycle entry div 4 - 2 at the latest
        (FIFO entry is two cycles after the previous command).
        """
        for count in range(older + 1):
            last_before = entry - 1
            if count == older:
                last_before = min(last_before, 4 * (_cycle(entry) - 2) + 3)
            yield count, interferers - count, last_before

    def column_wait(self, entry, older, interferers, last):
        """Issue clock of a column command entering the FIFO at entry.

        older: most older RD or WR in the FIFO at entry (one per interfering
        requestor). The last column command before entry is placed at
        last_before with the worst type (history). Every older ACT or PRE can
        take the victim chain's phase once, one clock each (interferers minus
        the older column commands). The worst split is searched.
        """
        return max(max(entry, last_before + self.chain(count + 1, last)) + collisions
                   for count, collisions, last_before in self.older_splits(entry, older, interferers))

    def post_refresh_column_wait(self, entry, older, interferers, last, block_end):
        """Issue clock of the victim's first RD or WR after a refresh, entering the FIFO at entry.

        PREA leaves every bank idle, so every RD or WR after the refresh
        follows an ACT at block_end or later and issues no earlier than
        first_column below. The last RD or WR before the refresh is on DFI
        before PREA, at least tRP + tRFC before block_end. The chain of
        column_wait therefore starts in one of two ways. Either a RD or WR
        issued after the refresh and before entry, at first_column or later,
        and the rule of column_wait holds with that history, which is
        impossible for a count of older commands whose history would have to
        come before first_column. Or none did, and the oldest of the older
        commands is the first RD or WR after the refresh, legal at its entry
        or the longest gap after the last RD or WR before the refresh.
        """
        p = self.p
        first_column = max(block_end + p.tRCD, 4 * (_cycle(block_end) + 2))
        quiet = block_end - p.tRFC - p.tRP - 1
        longest = max(self.gap(before, after) for before in "RW" for after in "RW")
        worst = 0
        for count, collisions, last_before in self.older_splits(entry, older, interferers):
            if last_before >= first_column:
                worst = max(worst, max(entry, last_before + self.chain(count + 1, last)) + collisions)
            if count == 0:
                issue = max(entry, quiet + self.gap("W" if last == "R" else "R", last))
            else:
                issue = max(entry, quiet + longest) + self.chain(count, last)
            worst = max(worst, issue + collisions)
        return worst

    # activates

    def act_sequence(self, entries, victim_entry):
        """Issue clock of the victim's ACT after the given earlier and older ACTs.

        Every ACT is taken in entry order (an ACT that already issued counts
        with its issue clock as entry) and issues at its entry, tRRD_L after
        the previous ACT or tFAW after the fourth-last one, whichever is
        latest. Treating an issued ACT as one that may still wait only makes
        the result later. The victim's ACT comes last.
        """
        p = self.p
        times = []
        for entry in sorted(entries) + [victim_entry]:
            following = [entry]
            if times:
                following.append(times[-1] + p.tRRD_L)
            if len(times) >= 4:
                following.append(times[-4] + p.tFAW)
            times.append(max(following))
        return times[-1]

    def access_step(self):
        """Least clocks from a requestor's ACT to the entry of its next access's PRE or ACT.

        The RD or WR enters at ACT + tRCD at the earliest and the next command
        two cycles after that RD or WR's cycle, which is tRCD + 5 clocks when
        the ACT is at phase 2 of its cycle. ACT_TO_ACT_MIN holds for a short
        tRCD, where the two-cycle entry rule of the RD or WR binds instead.
        """
        return max(ACT_TO_ACT_MIN, self.p.tRCD + 5)

    def act_history(self, entry, others, coupled_entries, pending=0):
        """The four latest ACTs of earlier accesses that can still matter.

        An ACT of a requestor comes at least ACT_TO_ACT_MIN clocks after its
        previous one: its RD or WR enters no earlier than two cycles after the
        ACT's cycle, and the next access's ACT two cycles after that RD or WR.
        The first pending interferers hold an ACT that is older than the
        victim's, so their previous ACT is a whole access earlier (see
        access_step). A coupled interferer's previous ACT is at least tRP +
        access_step (its other bank) or tRP + tRAS (the same bank) before its
        current one, and the victim's previous ACT is at clock OWN_ACT_LATEST
        at the latest. The four latest of these, at least T_RRD_S_MIN apart,
        are kept.
        """
        p = self.p
        step = ACT_TO_ACT_MIN
        access = self.access_step()
        candidates = []
        for index in range(others):
            spacing = access if index < pending else step
            candidates += [entry - spacing, entry - 2 * spacing]
        candidates += [time - p.tRP - min(p.tRAS, access) for time in coupled_entries]
        candidates.append(OWN_ACT_LATEST)
        history = []
        for candidate in sorted(candidates, reverse=True):
            if len(history) == 4:
                break
            history.append(candidate if not history else min(candidate, history[-1] - T_RRD_S_MIN))
        return history

    def pre_act_wait(self, pre_entry, interferers, terms=None):
        """Worst PRE and ACT issue of the victim, searched over how the interferers split.

        An interferer's PRE is older than the victim's (coupled), or its ACT
        is older than the victim's ACT, or it holds an older RD or WR that can
        take the victim's phase once (one clock). A coupled interferer's ACT
        enters at its PRE + tRP (or tRC after its previous ACT), and the
        coupled PREs issue one per cycle ahead of the victim's, so their ACTs
        enter at least a cycle apart. Every other older ACT is taken to enter
        with the victim's.
        """
        p = self.p
        worst = None
        for coupled in range(interferers + 1):
            pre = self.pre_issue(pre_entry, coupled)
            entry = max(pre + p.tRP, 4 * (_cycle(pre) + 2), OWN_ACT_LATEST + p.tRC)
            coupled_entries = []
            for index in range(1, coupled + 1):
                earlier = 4 * (_cycle(pre) - index) + 3
                coupled_entries.append(min(entry, max(earlier + max(p.tRP, p.tRC - p.tRAS), 4 * (_cycle(earlier) + 2))))
            rest = interferers - coupled
            for older in range(rest + 1):
                history = self.act_history(entry, rest, coupled_entries, older)
                act = self.act_sequence(history + coupled_entries + [entry] * older, entry) + rest - older
                if worst is None or act > worst[2]:
                    worst = (pre, entry, act, coupled, older)
        if terms is not None:
            terms["pre_issue"] = worst[0]
            terms["act_entry"] = worst[1]
            terms["act_issue"] = worst[2]
            terms["act_split"] = worst[3:]
        return worst[:3]

    def refresh_race(self, req, entry):
        """Issue clock of the victim's ACT after a refresh.

        Every waiting requestor's ACT enters at the end of tRFC with the same
        age, so they issue in requestor order. Two consecutive ACTs are
        tRRD_L apart when their requestors own banks in a common bank group,
        else tRRD_S, and tFAW holds across every four.
        """
        p = self.p
        groups = {other: {bank >> 2 for bank in range(16) if (self.part[other] >> bank) & 1} for other in self.active}
        issued = []
        for other in [other for other in self.active if other <= req]:
            clock = entry
            for before, time in issued:
                gap = p.tRRD_L if groups[before] & groups[other] else p.tRRD_S
                clock = max(clock, time + gap)
            if len(issued) >= 4:
                clock = max(clock, issued[-4][1] + p.tFAW)
            issued.append((other, clock))
        return issued[-1][1]

    # front end and back end

    @staticmethod
    def front():
        """Earliest entry of the first command after the start: 4 (S + 2)."""
        return 8

    def data_delay(self, write):
        """Clocks from RD or WR to the last data clock, whose cycle is the completion cycle."""
        p = self.p
        if write:
            return p.tphy_wrlat + p.tphy_wrdata + 3
        return p.trddata_en + p.tphy_rdlat + 3

    def pre_entry(self):
        """Entry of the victim's PRE.

        The victim's previous RD or WR issued at clock 3 at the latest, so its
        write recovery (WR + CWL + 4 + tWR), tRTP and the tRAS of the ACT before
        it (OWN_ACT_LATEST) can all hold the PRE back.
        """
        p = self.p
        return max(self.front(), 3 + p.CWL + 4 + p.tWR, 3 + p.tRTP, OWN_ACT_LATEST + p.tRAS)

    def pre_issue(self, entry, interferers):
        """Issue clock of a PRE entering at entry behind at most one older PRE per interferer.

        One PRE issues per cycle. A candidate PRE whose only legal phases in
        its entry cycle (2 and 3) are taken by older ACT and column candidates
        loses that cycle. In a later cycle two phases at most are taken, so the
        PRE lands at phase 2 at the latest.
        """
        cycle = _cycle(entry)
        phase = entry % 4
        lost = 1 if phase >= 2 else 0
        if interferers + lost == 0:
            return 4 * cycle + min(3, phase + 2)
        return 4 * (cycle + interferers + lost) + 2

    # one class at a time

    def open_bound(self, req, write, terms=None):
        """Row hit: the RD or WR enters at 4 (S + 2) and waits for the column chain, then data."""
        kind = "W" if write else "R"
        interferers = len(self.active) - 1
        entry = self.front()
        issue = self.column_wait(entry, interferers, interferers, kind)
        done = issue + self.data_delay(write)
        if terms is not None:
            terms["cas_entry"] = entry
            terms["cas_issue"] = issue
            terms["done_clock"] = done
        return _cycle(done)

    def closed_path(self, write, terms=None):
        """Closed access without refresh: PRE, ACT and RD or WR, each behind one command per interferer."""
        p = self.p
        kind = "W" if write else "R"
        interferers = len(self.active) - 1

        pre_entry = self.pre_entry()
        pre, act_entry, act = self.pre_act_wait(pre_entry, interferers)
        cas_entry = max(act + p.tRCD, 4 * (_cycle(act) + 2))
        cas = self.column_wait(cas_entry, interferers, interferers, kind)
        done = cas + self.data_delay(write)
        if terms is not None:
            terms["pre_entry"] = pre_entry
            terms["pre_issue"] = pre
            terms["act_entry"] = act_entry
            terms["act_issue"] = act
            terms["cas_entry"] = cas_entry
            terms["cas_issue"] = cas
            terms["done_clock"] = done
        return {"pre": pre, "act": act, "cas": cas, "done": done}

    def drain_issue(self, kinds, count):
        """Issue clocks of a history command and count drain commands of the given types, from clock 4 D.

        A drain command i (oldest first) enters by the later of 4 (D + 1)
        (its requestor's previous command, or the start of a row hit, is in
        cycle D - 1 at the latest) and its requestor's ACT + tRCD, where the
        j-th latest ACT before D issued at clock -1 - 4 j at the latest.
        Drain commands issue in age order with nothing else between them, so
        each issues at its entry or one gap after the command before it, and
        the one before the first is a command issued at clock -1 at the
        latest.
        """
        p = self.p
        issue = [-1]
        for index, (before, kind) in enumerate(zip(kinds, kinds[1:])):
            entry = max(DRAIN_ENTRY, p.tRCD - 1 - T_RRD_S_MIN * (count - 1 - index))
            issue.append(max(entry, issue[-1] + self.gap(before, kind)))
        return issue

    def refresh_block(self, interferers, terms=None):
        """Clocks from the due cycle to the end of tRFC, relative to clock 4 D.

        Drain: every other requestor may hold one RD or WR of an access that
        started before the due cycle (see drain_issue). PREA then waits for a later cycle, tRAS of the last
        ACT, tRTP of every RD and write recovery of every WR; REF follows
        tRP later at phase 0, and tRFC after it the bus is free again.
        """
        if ("block", interferers) not in self._cache:
            self._cache[("block", interferers)] = self._refresh_block(interferers)
        worst = self._cache[("block", interferers)]
        end, prea, ref, drain = worst
        if terms is not None:
            terms["drain"] = drain
            terms["prea_clock"] = prea
            terms["ref_clock"] = ref
            terms["refresh_end"] = end
        return end

    def _refresh_block(self, interferers):
        p = self.p
        recovery = {"R": p.tRTP, "W": p.CWL + 4 + p.tWR}
        floor = max(4 * PREA_DELAY, -1 + p.tRAS, -1 + recovery["W"], -1 + recovery["R"])
        worst = None
        for count in range(interferers + 1):
            candidates = [(_round_up4(floor), (0, "", None))]
            for kinds, times in self.chain_sequences(count):
                if count == 0:
                    break
                issue = self.drain_issue(kinds, count)
                last = issue[-1]
                need = max(floor, 4 * (_cycle(last) + PREA_DELAY))
                need = max([need] + [time + recovery[kind] for kind, time in zip(kinds, issue)])
                candidates.append((_round_up4(need), (count, "".join(kinds[1:]), last)))
            for prea, drain in candidates:
                ref = _round_up4(prea + p.tRP)
                end = ref + p.tRFC
                if worst is None or end > worst[0]:
                    worst = (end, prea, ref, drain)
        return worst

    def after_refresh(self, req, write, block_end, terms=None):
        """From the end of tRFC to completion, relative to clock 4 D.

        Every bank is idle, so every waiting requestor's ACT enters at the
        end of tRFC with the same age, and the requestors of lower index go
        first. Their RD or WR commands are then the only older ones. The
        ACTs of requestors of higher index are older than the victim's RD or
        WR and can take its phase once each.
        """
        p = self.p
        kind = "W" if write else "R"
        interferers = len(self.active) - 1
        lower = len([other for other in self.active if other < req])
        act = self.refresh_race(req, block_end)
        cas_entry = max(act + p.tRCD, 4 * (_cycle(act) + 2))
        cas = self.post_refresh_column_wait(cas_entry, lower, interferers, kind, block_end)
        done = cas + self.data_delay(write)
        if terms is not None:
            terms["post_act"] = act
            terms["post_cas_entry"] = cas_entry
            terms["post_cas"] = cas
            terms["post_done"] = done
        return done

    def closed_bound(self, req, write, terms=None):
        """Worst of a closed access without refresh and with one refresh.

        With refresh, the due cycle D can fall anywhere before the victim's
        ACT issues (a later refresh only drains the victim's own RD or WR,
        which the no-refresh chain already covers). If D comes before the
        victim's PRE, the refresh's PREA replaces that PRE and the victim
        loses only the time up to D; if D comes after the PRE and before the
        ACT, the victim has paid its own PRE and tRP and loses its ACT as
        well. The latter is the worse case, so D is placed in the cycle in
        which the victim's ACT would have issued at the latest.

        D in that cycle does not cost the drain or the accesses after the
        refresh anything. One ACT issues per cycle, so every ACT older than
        the victim's issued before D, and every other requestor can still hold
        an RD or WR of an access that started before D. The drain chain and
        the refresh race are therefore taken at their own worst. What limits D
        is how long the victim's ACT can wait. An interferer whose ACT or PRE
        is older than the victim's holds it as its only FIFO command, so its
        previous ACT was at least access_step clocks before it (act_history).
        At the reset values this puts D at cycle 32 after the start instead of
        cycle 36 with the 13-clock spacing.
        """
        path = self.closed_path(write, terms)
        plain = _cycle(path["done"])

        interferers = len(self.active) - 1
        block_end = self.refresh_block(interferers, terms)
        done = self.after_refresh(req, write, block_end, terms)
        due_after_pre = _cycle(path["act"])
        due_before_pre = _cycle(path["pre"])
        with_refresh = due_after_pre + _cycle(done)
        prea_replaces_pre = due_before_pre + _cycle(done)
        if terms is not None:
            terms["no_refresh_cyc"] = plain
            terms["due_cyc"] = due_after_pre
            terms["refresh_after_pre_cyc"] = with_refresh
            terms["refresh_before_pre_cyc"] = prea_replaces_pre
        return max(plain, with_refresh, prea_replaces_pre)

    def shorter_trcd_bound(self, req, write, terms=None):
        """Largest closed bound over every shorter tRCD, so that a longer tRCD never lowers a bound.

        access_step grows with tRCD and moves the pending interferers' earlier
        ACTs back, so the victim's ACT and with it the due cycle can come a
        clock earlier while the rest of the path is a clock later. The bound
        of the programmed tRCD is taken with these, so the largest one is still
        an upper bound.
        """
        if not self.envelope:
            return 0
        worst, worst_trcd = 0, self.p.tRCD
        for trcd in range(self.p.tRCD):
            value = self._shorter_closed(trcd, req, write)
            if value > worst:
                worst, worst_trcd = value, trcd
        if terms is not None:
            terms["shorter_trcd_cyc"] = worst
            terms["shorter_trcd"] = worst_trcd
        return worst

    def _shorter_closed(self, trcd, req, write):
        """Closed bound at a shorter tRCD, computed once per run for every caller."""
        key = _sweep_key(self.p, self.part, trcd)
        if key not in _SWEEP_CACHE:
            _SWEEP_CACHE[key] = {"calc": BoundCalculator(self.p.copy(tRCD=trcd), self.part, envelope=False)}
        entry = _SWEEP_CACHE[key]
        if (req, write) not in entry:
            entry[(req, write)] = entry["calc"].closed_bound(req, write)
        return entry[(req, write)]

    def refresh_pending_cycles(self):
        """Longest time from a due cycle to the end of its refresh's pending time, in cycles."""
        return -(-self.refresh_block(len(self.active) - 1) // 4)

    def reconfiguration_cycles(self):
        """Longest time from the start cycle S of a reconfiguration to its end cycle F, in cycles.

        The PREA waits from S + 3 until every bank allows a PRE. A drained
        controller has placed its last ACT, RD or WR well before S, but the
        recovery is taken from cycle S - 1 to keep this an upper bound. Seven
        MRS follow (MR6 too, as with CTRL.TRAIN_EN clear), then tMOD.
        """
        p = self.p
        recovery = max(p.tRAS, p.tRTP, p.CWL + 4 + p.tWR)
        prea = max(3, -(-(recovery - 1) // 4))
        mrs = _wait_end(prea, p.tRP)
        for _ in range(6):
            mrs = _wait_end(mrs, p.tMRD)
        return _wait_end(mrs, p.tMOD)

    def reconfiguration_pending_cycles(self):
        """Longest time from the due cycle of a refresh that waits for a reconfiguration to its pending end, in cycles.

        Such a refresh falls due in S + 2 at the earliest and places its PREA
        in F + 3, with every bank idle after the reconfiguration. No access
        is in flight before F, so the refresh delays accesses no more than
        one falling due at their start, and only its pending time matters.
        A reconfiguration that first waits for a pending refresh ends later,
        but the next refresh then falls due tREFI div 4 cycles after that
        one, which leaves the later case shorter whenever any bound fits.
        """
        p = self.p
        prea = self.reconfiguration_cycles() + 3 - 2
        ref = _round_up4(4 * prea + p.tRP)
        return -(-(ref + p.tRFC) // 4)

    def largest_bound(self):
        """Largest bound for which every access meets at most one refresh.

        Refreshes fall due at least tREFI div 4 cycles apart, and a refresh
        delays only accesses that start before its pending time ends, at most
        refresh_pending_cycles() - 1 cycles after its due cycle, or
        reconfiguration_pending_cycles() - 1 when it waited for a
        reconfiguration. An access that finishes within a bound of tREFI div 4
        less the longer of the two is therefore done before the next refresh
        falls due.
        """
        return self.p.tREFI // 4 - max(self.refresh_pending_cycles(), self.reconfiguration_pending_cycles())

    def bound(self, req, klass, terms=None):
        if req not in self.active:
            return BOUND_MAX
        write = klass >= 2

        # The first ACT after a refresh enters the FIFO no earlier than 8 clocks after the REF's cycle starts, and the
        # analysis takes it at REF + tRFC, so a shorter tRFC is outside it.
        if self.p.tRFC < MIN_TRFC:
            raise BoundRangeError(f"tRFC is {self.p.tRFC} clocks, below the {MIN_TRFC} clocks the analysis assumes")
        if klass % 2 == 0:
            value = self.open_bound(req, write, terms)
        else:
            value = max(self.closed_bound(req, write, terms), self.shorter_trcd_bound(req, write, terms))
        limit = self.largest_bound()
        if value > limit:
            raise BoundRangeError(
                f"BOUND[{req}][{klass}] would be {value} cycles, above the largest supported bound {limit} "
                f"(tREFI div 4 = {self.p.tREFI // 4} minus {self.p.tREFI // 4 - limit} cycles of refresh), "
                f"so an access could meet two refreshes")
        return min(value, BOUND_MAX)

    def table(self):
        """BOUND[r][k] for every requestor and class."""
        return [[self.bound(req, klass) for klass in range(NUM_CLASS)] for req in range(NUM_REQ)]

    def valid(self):
        """True when every bound is within largest_bound()."""
        try:
            self.table()
        except BoundRangeError:
            return False
        return True


class BoundRangeError(ValueError):
    """A bound of the parameter set is above the largest one the analysis supports."""


def bounds(params, part=None):
    return BoundCalculator(params, part).table()


def main():
    import argparse
    import os

    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    from env import params as param_sets

    parser = argparse.ArgumentParser(description="Print the BOUND register values of a parameter set")
    parser.add_argument("sets", nargs="*", default=param_sets.ALL_SETS)
    args = parser.parse_args()
    failed = False
    for name in args.sets:
        params = param_sets.load(name)
        calc = BoundCalculator(params)
        try:
            table = calc.table()
        except BoundRangeError as error:
            print(f"{name}: refused, {error}")
            failed = True
            continue
        print(f"{name}: bounds in cycles, classes {', '.join(CLASS_NAMES)}, largest supported {calc.largest_bound()}")
        for req, row in enumerate(table):
            print(f"  requestor {req}: " + " ".join(f"{value:5d}" for value in row))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
