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
