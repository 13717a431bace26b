"""Constructed closed-write worst pattern against the calculator's bound"""

import json
import os

import cocotb
from cocotb.triggers import FallingEdge

from model_common import model_checks, model_setup, rng_for
from tb_common import LINE, pattern

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")
TARGET = 0.90
CLOSED_WRITE = 3

# Shift of the whole pattern and of its writes against the model's cycles
SHIFTS = [(0, 0), (1, 0), (0, 1)]


async def launch(env, bursts, rng):
    """Start every burst in its cycle without waiting for its response."""
    pending = sorted(bursts, key=lambda burst: burst[0])
    tasks = []
    while pending:
        await FallingEdge(env.dut.clk)
        while pending and pending[0][0] <= env.cycle:
            _, port, write, addr = pending.pop(0)
            master = env.axi[port]
            if write:
                tasks.append(cocotb.start_soon(master.write(addr, pattern(rng, LINE))))
            else:
                tasks.append(cocotb.start_soon(master.read(addr, LINE)))
    for task in tasks:
        await task


def case_file(requestor):
    name = "closed_write_worst.json" if requestor == 0 else f"closed_write_worst_req{requestor}.json"
    return os.path.join(CASES, name)


@cocotb.test()
@cocotb.parametrize(requestor=[0, 1, 2, 3, 4, 5, 6, 7])
async def test_closed_write_tightness(dut, requestor):
    """The requestor's worst constructed closed write must reach TARGET of its closed-write bound."""
    with open(case_file(requestor), encoding="utf-8") as handle:
        case = json.load(handle)
    assert case["victim"] == requestor, f"{case_file(requestor)} holds the pattern of requestor {case['victim']}"
    env, probe, bounds = await model_setup(dut, case["set"], max_cycles=60_000)
    env.max_cycles = env.cycle + 2 * len(SHIFTS) * (env.params.tREFI // 4) + 6_000
    victim = case["victim"]
    bound = bounds[victim][CLOSED_WRITE]
    model = probe.model
    params = env.params
    rng = rng_for(7, "worst")
    env.log.info("worst pattern for requestor %d on %s: model latency %d of bound %d when generated",
                 victim, case["set"], case["model_latency"], case["bound"])
    if case["bound"] != bound:
        env.log.warning("the bound changed since the pattern was generated (%d then, %d now)", case["bound"], bound)

    # Use every other refresh, so that the refresh between attempts leaves every bank idle again
    best = 0
    number = -1
    for attempt, (shift, write_shift) in enumerate(SHIFTS):
        while True:
            number += 2
            due = model.t0 + -(-number * params.tREFI // 4)
            if due + min(burst["at"] for burst in case["bursts"]) > env.cycle + 20:
                break
        bursts = [(due + burst["at"] + shift + (write_shift if burst["write"] else 0), burst["port"],
                   burst["write"], int(burst["addr"], 0)) for burst in case["bursts"]]
        await launch(env, bursts, rng)
        while env.cycle < due + 700:
            await FallingEdge(dut.clk)
        latencies = [access.latency for access in model.completed
                     if access.req == victim and access.klass == CLOSED_WRITE and abs(access.start - due) < 200]
        latency = max(latencies, default=0)
        best = max(best, latency)
        env.log.info("attempt %d (shift %d, writes %d) at refresh %d: victim closed write %d cycles in the model "
                     "(%d model mismatches so far), %.3f of the bound", attempt, shift, write_shift, number, latency,
                     probe.mismatch_count, latency / bound)

    problems = await model_checks(env, probe, bounds, f"worst_req{victim}", compare=False)
    seen = await env.read_reg(f"MAXLAT[{victim}][{CLOSED_WRITE}]")
    ratio = seen / bound
    env.log.info("closed-write tightness: MAXLAT[%d][3] %d cycles, model %d, bound %d, ratio %.3f (target %.2f)",
                 victim, seen, best, bound, ratio, TARGET)
    if ratio < TARGET:
        problems.append(f"worst pattern reached {seen} of {bound} cycles ({ratio:.3f}), below {TARGET:.2f} of the bound")
    assert not problems, "\n".join(problems)
