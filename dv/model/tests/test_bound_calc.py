"""Bound calculator checks."""

import pytest

from bound_calc import BOUND_MAX, BoundCalculator, BoundRangeError, Terms
from env import params as param_sets

TIMING_IN_BOUND = ["CL", "CWL", "tRCD", "tRP", "tRAS", "tRC", "tRRD_S", "tRRD_L", "tFAW", "tCCD_S", "tCCD_L",
                   "tWTR_S", "tWTR_L", "tWR", "tRTP", "tRTW", "tRFC"]
DFI_IN_BOUND = ["tphy_wrlat", "tphy_wrdata", "trddata_en", "tphy_rdlat"]
LIMITS = {"tRRD_S": 255, "tCCD_S": 255}


def table(params, part=None):
    return BoundCalculator(params, part).table()


@pytest.mark.parametrize("set_name", param_sets.ALL_SETS)
@pytest.mark.parametrize("name", TIMING_IN_BOUND + DFI_IN_BOUND)
def test_monotonic(set_name, name):
    base = param_sets.load(set_name)
    before = table(base)
    for step in (1, 2, 3, 5, 13):
        value = getattr(base, name) + step
        changed = base.copy(**{name: value})
        after = table(changed)
        for req in range(8):
            for klass in range(4):
                assert after[req][klass] >= before[req][klass], (
                    f"{set_name}: {name} {getattr(base, name)} -> {value} lowers BOUND[{req}][{klass}] "
                    f"from {before[req][klass]} to {after[req][klass]}")


@pytest.mark.parametrize("set_name", param_sets.ALL_SETS)
def test_open_below_closed(set_name):
    for req, row in enumerate(table(param_sets.load(set_name))):
        assert row[0] < row[1], f"requestor {req}: open read {row[0]} not below closed read {row[1]}"
        assert row[2] < row[3], f"requestor {req}: open write {row[2]} not below closed write {row[3]}"


@pytest.mark.parametrize("set_name", param_sets.ALL_SETS)
def test_bounds_cover_one_refresh(set_name):
    params = param_sets.load(set_name)
    calc = BoundCalculator(params)
    limit = calc.largest_bound()
    assert calc.valid(), f"{set_name}: a bound is above the largest supported bound {limit}"
    assert limit == params.tREFI // 4 - -(-calc.refresh_block(len(calc.active) - 1) // 4)
    for row in calc.table():
        assert all(0 < value <= limit for value in row)


@pytest.mark.parametrize("set_name", param_sets.ALL_SETS)
def test_refuses_bound_over_one_refresh(set_name):
    """tREFI is set so that the largest bound equals the largest table value, then one clock lower."""
    params = param_sets.load(set_name)
    calc = BoundCalculator(params)
    largest = max(max(row) for row in calc.table())
    pending = calc.refresh_pending_cycles()
    print(f"{set_name}: largest bound {largest} cycles, refresh pending for up to {pending} cycles")

    fits = params.copy(tREFI=4 * (largest + pending))
    assert BoundCalculator(fits).largest_bound() == largest
    assert BoundCalculator(fits).table() == calc.table()

    tight = params.copy(tREFI=4 * (largest + pending) - 1)
    with pytest.raises(BoundRangeError, match="two refreshes"):
        BoundCalculator(tight).table()
    assert not BoundCalculator(tight).valid()


def test_refuses_short_trfc():
    """A tRFC below 8 clocks lets the first ACT after a refresh enter later than the analysis takes it."""
    params = param_sets.load("short_timing")
    assert BoundCalculator(params.copy(tRFC=8)).valid()
    with pytest.raises(BoundRangeError, match="tRFC is 7 clocks"):
        BoundCalculator(params.copy(tRFC=7)).table()


def test_more_requestors_never_lower():
    params = param_sets.load("ddr4_2933_jedec")
    masks = list(params.part)
    previous = None
    for count in range(1, 9):
        part = masks[:count] + [0] * (8 - count)
        row = table(params, part)[0]
        if previous is not None:
            assert all(now >= before for now, before in zip(row, previous)), f"{count} requestors: {row} < {previous}"
        previous = row


def test_requestor_without_banks():
    params = param_sets.load("ddr4_2933_jedec")
    part = list(params.part)
    part[3] = 0
    assert table(params, part)[3] == [BOUND_MAX] * 4


def test_single_requestor_by_hand():
    """One requestor on the short set, every term worked out by hand.

    Gaps: W to R 9 + 4 + 4 = 17, R to W tRTW 7, same type tCCD_L 5.
    The last column command before an entry in cycle c is in cycle c - 2 at
    the latest, because no other requestor can hold a command.
    Open read: entry 8, history at 3, W to R 17, RD at 20, data + 8 + 4 + 3 = 35, cycle 8.
    Open write: entry 8, history at 3, R to W 7, WR at 10, data + 8 + 1 + 3 = 22, cycle 5.
    Closed: PRE entry max(8, 3 + 9 + 4 + 6, 3 + 4, -2 + 12) = 22 (phase 2, so the
    cycle may be lost), PRE at 4 (5 + 1) + 2 = 26, ACT entry max(26 + 6, 4 (6 + 2)) = 32,
    ACT at 32 (the only earlier ACT is the victim's own at -2), column entry
    max(38, 4 (8 + 2)) = 40, history at 35, WR at 42 (data 54, cycle 13), RD at 52 (data 67, cycle 16).
    Refresh: PREA waits for WR + 19 from clock -1 (and for D + 2), so 20, REF
    at 28, bus free at 88.
    The victim's ACT issues at 88, RD or WR enters at max(94, 96) = 96 and issues
    there (no history after the refresh), WR done 108, RD done 111, cycle 27 either way.
    The due cycle is the ACT's cycle 8, so both closed bounds are 8 + 27 = 35.
    """
    params = param_sets.load("short_timing")
    part = [params.part[0]] + [0] * 7
    calc = BoundCalculator(params, part)
    assert calc.table()[0] == [8, 35, 5, 35]

    terms = Terms()
    calc.bound(0, 3, terms)
    assert terms["pre_entry"] == 22
    assert terms["pre_issue"] == 26
    assert terms["act_issue"] == 32
    assert terms["cas_issue"] == 42
    assert terms["prea_clock"] == 20
    assert terms["refresh_end"] == 88
    assert terms["post_cas"] == 96


def test_column_chain_alternates():
    params = param_sets.load("ddr4_2933_jedec")
    calc = BoundCalculator(params)
    write_to_read = params.CWL + 4 + params.tWTR_L
    assert calc.chain(1, "R") == write_to_read
    assert calc.chain(2, "W") == write_to_read + params.tRTW
    assert calc.chain(8, "W") == 4 * (write_to_read + params.tRTW)


def test_largest_bound_reset_values():
    """Reset values: REF at clock 204 after the due cycle, tRFC 514, so the pending time ends 180 cycles after it.

    Refreshes fall due 11440 div 4 = 2860 cycles apart, which leaves 2860 - 180 = 2680 cycles.
    """
    calc = BoundCalculator(param_sets.load("ddr4_2933_jedec"))
    terms = Terms()
    calc.refresh_block(7, terms)
    assert (terms["ref_clock"], terms["refresh_end"]) == (204, 718)
    assert calc.refresh_pending_cycles() == 180
    assert calc.largest_bound() == 2680


def test_older_act_holder_spacing():
    """An interferer whose ACT is older than the victim's had its previous ACT a whole access earlier.

    Reset values: the previous ACT's RD or WR enters at ACT + tRCD at the
    earliest and the next PRE or ACT two cycles after that RD or WR's cycle,
    so the spacing is tRCD + 5 = 26 (ACT at phase 2). With entry 100, one
    pending interferer gives 74 and 48, one other interferer 87 and 74, and
    the four latest, at least 4 apart, are 87, 74, 70 and 48. A coupled ACT
    entering at 84 had its PRE tRP earlier and its previous ACT at 84 - 21 - 26.
    """
    params = param_sets.load("ddr4_2933_jedec")
    calc = BoundCalculator(params)
    assert calc.access_step() == params.tRCD + 5 == 26
    assert BoundCalculator(params.copy(tRCD=8)).access_step() == 13
    assert BoundCalculator(params.copy(tRCD=2)).access_step() == 13
    assert calc.act_history(100, 2, [], pending=1) == [87, 74, 70, 48]
    assert calc.act_history(100, 2, [], pending=0) == [87, 83, 74, 70]
    assert calc.act_history(100, 0, [84]) == [37, -2]


def test_due_cycle_reset_values():
    """Latest due cycle with the victim's ACT still waiting, reset values.

    The victim's PRE enters at 45 (its WR at 3, then 16 + 4 + 22) and five
    older PREs put it at 4 (11 + 5) + 2 = 66, so its ACT enters at 87. The
    coupled ACTs enter at 68, 72, 76, 80 and 84, and the two other
    interferers' earlier ACTs are at 74 and 61, which leaves 74, 70, 61 and 57
    as history. With tRRD_L 8 and tFAW 31 the victim's ACT comes at 129, and
    the two others' column commands take its phase twice, so 131, cycle 32.
    A 13-clock spacing for the coupled interferers would give cycle 36.
    """
    calc = BoundCalculator(param_sets.load("ddr4_2933_jedec"))
    terms = Terms()
    calc.bound(0, 3, terms)
    assert terms["pre_issue"] == 66
    assert terms["act_entry"] == 87
    assert terms["act_issue"] == 131
    assert terms["due_cyc"] == 32


def test_longer_trcd_never_lowers():
    """Every tRCD step from 0 on keeps every bound, although the pending ACT spacing grows with tRCD."""
    base = param_sets.load("ddr4_2933_jedec")
    before = None
    for trcd in range(base.tRCD + 5):
        after = table(base.copy(tRCD=trcd))
        print(f"tRCD {trcd}: closed write bounds {[row[3] for row in after]}")
        if before is not None:
            for req in range(8):
                for klass in range(4):
                    assert after[req][klass] >= before[req][klass], (
                        f"tRCD {trcd - 1} -> {trcd} lowers BOUND[{req}][{klass}] "
                        f"from {before[req][klass]} to {after[req][klass]}")
        before = after


def test_first_column_after_refresh():
    """Requestor 1's write after a refresh, reset values, relative to the due cycle.

    The refresh ends at 718. Requestor 0's ACT comes first at 718 and
    requestor 1's at 722, so its WR enters at 743. Every bank is idle after
    the refresh, so no RD or WR is on DFI before requestor 0's ACT + tRCD =
    739. Either requestor 0's RD issued at 739 to 742 and the WR follows
    tRTW later, or it still waits at 743 and issues first, which gives
    743 + 11. With 7 or 6 phases taken by older ACTs that is 760. A history
    command at 4 (185 - 2) + 3 = 735, as before any other command, would give
    735 + 31 + 11 + 6 = 783.
    """
    calc = BoundCalculator(param_sets.load("ddr4_2933_jedec"))
    terms = Terms()
    calc.closed_bound(1, True, terms)
    assert (terms["refresh_end"], terms["post_act"], terms["post_cas_entry"]) == (718, 722, 743)
    assert terms["post_cas"] == 760
    assert calc.post_refresh_column_wait(743, 1, 7, "W", 718) == 760
    assert calc.column_wait(743, 1, 7, "W") == 783

    # Later entries leave room for a history command after the refresh, as before
    assert calc.post_refresh_column_wait(774, 5, 7, "W", 718) == calc.column_wait(774, 5, 7, "W")
