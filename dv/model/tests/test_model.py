"""Reference model checks: directed cases worked out from the specification, and self-consistency."""

import random

import pytest

from bfy_model import BfyModel
from bound_calc import BoundCalculator
from env import params as param_sets
from env.address import INCR, unmap
from env.dfi_checker import DfiChecker
from traffic import Burst, adversarial_traffic, random_traffic, run_model

T0 = 10


def jedec():
    return param_sets.load("ddr4_2933_jedec")


def fresh(params=None):
    model = BfyModel(params or jedec(), train_en=False)
    model.set_t0(T0)
    return model


def run_until(model, cycle, events=None):
    """Step the model to cycle, calling events[c](model) before the step of cycle c."""
    events = events or {}
    issued = []
    while model.cycle <= cycle:
        for action in events.get(model.cycle, []):
            action(model)
        issued += model.step()
    return issued


def address(model, req, bank_index, row, col):
    mask = model.part[req]
    bank = [b for b in range(16) if (mask >> b) & 1][bank_index]
    return unmap(mask, bank, row, col)


def test_closed_read_from_idle_bank():
    """AR in cycle 100: stream 101, generator and start 103, ACT at 4 (103 + 2), RD at ACT + tRCD, data 30 clocks later."""
    model = fresh()
    addr = address(model, 0, 0, 0x12, 5)
    issued = run_until(model, 120, {100: [lambda m: m.ar(0, addr, 4, 4, INCR)]})
    seen = [(c.cycle, c.phase, c.cmd, c.bank) for c in issued]
    assert seen == [(105, 0, "ACT", 0), (110, 1, "RD", 0)]
    access = model.completed[0]
    assert (access.start, access.klass, access.completion, access.latency) == (103, 1, 117, 14)


def test_write_enters_first_on_a_tie():
    """The write line completes with its W beat in cycle 103 and the read's AR is in cycle 103, so both are ready in 104."""
    model = fresh()
    write_addr = address(model, 0, 0, 1, 0)
    read_addr = address(model, 0, 1, 1, 0)
    events = {100: [lambda m: m.aw(0, write_addr, 4, 4, INCR)]}
    for cycle in range(100, 104):
        events.setdefault(cycle, []).append(lambda m: m.w(0))
    events[103].append(lambda m: m.ar(0, read_addr, 4, 4, INCR))
    run_until(model, 110, events)
    order = [(access.write, access.stream_cycle, access.entry_cycle) for access in model.accesses]
    assert order == [(True, 104, 106), (False, 105, 107)]


def test_read_return_buffer_limits_entry():
    """Nine one-line reads: the ninth waits until the first line is freed, the cycle after its last R beat."""
    model = fresh()
    events = {}
    for index in range(9):
        addr = address(model, 0, 0, 3, index)
        events.setdefault(100 + index, []).append(lambda m, addr=addr: m.ar(0, addr, 4, 4, INCR))
    run_until(model, 300, events)
    assert len(model.accesses) == 8 and len(model.completed) == 8
    beats = {301 + beat: [lambda m: m.r(0)] for beat in range(4)}
    run_until(model, 320, beats)
    assert len(model.accesses) == 9
    assert model.accesses[8].stream_cycle == 305


def test_port_window_holds_five_accesses():
    """Six lines of one AR: five enter at once, the sixth two cycles after the first line's RD (cycle 110)."""
    model = fresh()
    addr = address(model, 0, 0, 4, 0)
    run_until(model, 120, {100: [lambda m: m.ar(0, addr, 24, 4, INCR)]})
    assert [access.stream_cycle for access in model.accesses] == [101, 102, 103, 104, 105, 112]
    assert model.completed[0].cas_clock // 4 == 110


def test_r1_write_waiting_for_trcd_does_not_block_a_row_hit():
    """Requestor 1's WR enters only at its ACT + tRCD, so requestor 0's row-hit RD goes first."""
    model = fresh()
    hit_first = address(model, 0, 0, 7, 0)
    hit_second = address(model, 0, 0, 7, 1)
    closed = address(model, 1, 0, 9, 0)
    events = {100: [lambda m: m.ar(0, hit_first, 4, 4, INCR)],
              160: [lambda m: m.aw(1, closed, 4, 4, INCR)]}
    for cycle in range(160, 164):
        events.setdefault(cycle, []).append(lambda m: m.w(1))
    act_cycle = 164 + 2 + 2
    events[act_cycle - 2] = [lambda m: m.ar(0, hit_second, 4, 4, INCR)]
    run_until(model, 260, events)
    hit = [a for a in model.completed if a.req == 0][1]
    write = [a for a in model.completed if a.req == 1][0]
    assert hit.klass == 0 and write.klass == 3
    assert hit.cas_clock < write.cas_clock
    assert hit.cas_clock == 4 * (hit.start + 2)


def test_refresh_drain_and_reclassification():
    """A row miss, then row hits, arrive at swept offsets before the due cycle.

    For every offset: no PRE or ACT from the due cycle to the end of tRFC,
    every RD of an access started before the due cycle issues before PREA,
    PREA comes in a later cycle than that RD, REF follows tRP later at phase
    0, and an access that starts while the refresh is pending is closed. Some
    offset must show a drained RD and a reclassified row hit.
    """
    params = jedec()
    due = T0 + -(-params.tREFI // 4)
    drains = reclassified = 0
    for offset in range(-40, -4):
        model = fresh(params)
        bursts = [Burst(False, address(model, 0, 0, 5 + (index == 0), index), 4, at=due + offset) for index in range(6)]
        run_model(model, {0: bursts}, due + 400)
        prea = [c for c in model.commands if c.cmd == "PREA"]
        ref = [c for c in model.commands if c.cmd == "REF"]
        assert len(prea) == 1 and len(ref) == 1
        assert ref[0].clock == prea[0].clock + -(-params.tRP // 4) * 4
        late = [a for a in model.completed if a.start < due <= a.cas_clock // 4]
        drained = [a for a in late if a.cas_clock < prea[0].clock]
        reopened = [a for a in late if any(c.cmd == "ACT" and c.bank == a.bank and ref[0].clock < c.clock < a.cas_clock
                                           for c in model.commands)]
        assert len(drained) + len(reopened) == len(late)
        assert all(a.cas_clock // 4 < prea[0].cycle for a in drained)
        pending = [a for a in model.accesses if a.start is not None and due <= a.start < ref[0].clock // 4]
        assert all(a.closed and a.cas_clock > ref[0].clock + params.tRFC for a in pending)
        blocked = [c for c in model.commands
                   if c.cmd in ("ACT", "PRE") and due <= c.cycle and c.clock < ref[0].clock + params.tRFC]
        assert not blocked
        assert model.ref_max() == ref[0].cycle - due
        drains += bool(drained)
        reclassified += any(a.reclassified for a in pending)
    assert drains and reclassified


@pytest.mark.parametrize("set_name", param_sets.ALL_SETS)
@pytest.mark.parametrize("kind", ["random", "adversarial"])
def test_model_trace_passes_checker_and_bounds(set_name, kind):
    params = param_sets.load(set_name)
    model = BfyModel(params, train_en=True)
    model.init_complete()
    checker = DfiChecker(params, train_en=True)
    checker.event(0, "init_start")
    checker.event(0, "init_complete")

    def events(model, cycle):
        for name in ("reset_n_rise", "cke_rise", "train_start"):
            if model.events.get(name) == cycle:
                checker.event(cycle, name)
        if model.events.get("train_start") == cycle - 5:
            model.train_done()
        if model.events.get("t0") == cycle:
            checker.event(cycle, "init_done")

    rng = random.Random(f"{set_name}-{kind}")
    if kind == "random":
        traffic = random_traffic(params.part, rng, 120)
    else:
        traffic = adversarial_traffic(params.part, rng, 120, victim=3)
    first_due = 3100 + params.tREFI // 4
    for bursts in traffic.values():
        for burst in bursts:
            burst.at = first_due - 400
    run_model(model, traffic, 100_000, checker=checker, on_cycle=events)
    checker.finish(model.cycle)
    assert checker.error_count == 0, checker.report()
    assert len(model.completed) == 8 * 120
    assert model.refreshes, "no refresh during the run"

    bounds = BoundCalculator(params).table()
    over = [a for a in model.completed if a.latency > bounds[a.req][a.klass]]
    assert not over, f"{len(over)} model latencies over the calculator's bound, first {over[0]}"
    assert model.violations(bounds) == [0] * 8


def test_queued_refresh_waits_rfc():
    """Refresh 2 falls due in cycle 107, while refresh 1 (due 98, PREA at 400, REF at 440) is pending.

    Its PREA is at the first phase-0 clock at or after 4 (107 + 2) = 436 and
    REF + tRFC = 448, so 448, and its REF follows tRP later at 488.
    """
    params = param_sets.load("short_timing").copy(tREFI=36, tRP=40, tRFC=8)
    model = BfyModel(params, train_en=False)
    model.set_t0(89)
    assert [model._due_cycle(number) for number in (1, 2)] == [98, 107]
    run_until(model, 140)

    maintenance = [(c.clock, c.cmd) for c in model.commands if c.cmd in ("PREA", "REF")]
    assert maintenance[:4] == [(400, "PREA"), (440, "REF"), (448, "PREA"), (488, "REF")]
    assert [refresh.due for refresh in model.refreshes[:2]] == [98, 107]
    assert model.refreshes[1].ref_clock // 4 - model.refreshes[1].due == 15


def test_consecutive_writes_enter_two_cycles_after_wr():
    """Two write lines of one burst to an idle bank: the second WR enters 4 (d + 2) after the first WR's cycle d.

    AW in cycle 140 and W beats 140 to 147: the lines enter their generator in
    146 and 150. ACT at 4 (146 + 2) = 592, first WR at ACT + tRCD = 613 (cycle
    153), which is also the second access's start. The second WR enters at
    4 (153 + 2) = 620 and issues at 613 + tCCD_L = 621, cycle 155.
    """
    model = fresh()
    lines = address(model, 0, 0, 6, 2)
    events = {140: [lambda m: m.aw(0, lines, 8, 4, INCR)]}
    for cycle in range(140, 148):
        events.setdefault(cycle, []).append(lambda m: m.w(0))
    run_until(model, 200, events)
    writes = [c for c in model.commands if c.cmd == "WR"]
    assert [c.clock for c in model.commands] == [592, 613, 621], model.commands
    accesses = [a for a in model.completed if a.write]
    assert [a.entry_cycle for a in accesses] == [146, 150]
    assert accesses[1].start == writes[0].cycle == 153
    assert writes[1].cycle == writes[0].cycle + 2


def test_incr_burst_wraps_inside_4kb_page():
    """An INCR burst of 4 lines from 0xF80 crosses the 4 KB boundary and wraps to 0x000 and 0x040 of its page."""
    model = fresh()
    events = {100: [lambda m: m.ar(0, 0xF80, 16, 4, INCR)]}
    run_until(model, 140, events)
    assert [access.line_addr for access in model.accesses] == [0xF80, 0xFC0, 0x000, 0x040]


@pytest.mark.parametrize("start, fixed", [(0x000, False), (0x010, True), (0x020, True), (0x030, True), (0x040, False)])
def test_256_beat_burst_back_to_its_first_line(start, fixed):
    """256 beats of 16 bytes cover exactly 4 KB, so a start with bit 4 or 5 set wraps back to its first line."""
    model = fresh()
    addr = 0x1000 + start
    run_until(model, 101, {100: [lambda m: m.aw(0, addr, 256, 4, INCR)]})
    burst = model.ports[0].w_bursts[0]
    assert burst.fixed == fixed
    assert len(burst.lines) == (0 if fixed else 64)
