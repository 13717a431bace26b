"""Contention-free slot assignment by backtracking"""

import random

from .bound_calc import check, occupancy
from .mesh import Schedule


class SearchFailed(Exception):
    pass


def _resources(schedule, flow, slot):
    src, _, _ = schedule.mesh.flow_ends(flow)
    keys = [("out", node, port, cycle) for node, port, cycle in occupancy(schedule, flow, slot)]
    keys.append(("table", src, slot))
    return keys


def assign(mesh, period, counts, seed=1, name="", node_limit=200_000):
    """Give flow f exactly counts[f] slots with no two flits on one router output in one cycle mod period.

    Returns a Schedule, or raises SearchFailed when the search space is exhausted or the node limit is hit.
    """
    rng = random.Random(seed)
    schedule = Schedule.empty(mesh, period, name)
    flows = [flow for flow in range(mesh.num_flow) if counts[flow]]
    candidates = {flow: {slot: _resources(schedule, flow, slot) for slot in range(period)} for flow in flows}
    used = set()
    chosen = {flow: [] for flow in flows}
    visited = [0]

    def free_slots(flow):
        return [slot for slot, keys in candidates[flow].items()
                if slot not in chosen[flow] and not any(key in used for key in keys)]

    def spread_key(flow, slot):
        # Prefer slots far from the flow's chosen ones, so that bounds stay short
        if not chosen[flow]:
            return rng.random()
        gap = min(min((slot - other) % period, (other - slot) % period) for other in chosen[flow])
        return -gap + rng.random() * 0.5

    def solve():
        visited[0] += 1
        if visited[0] > node_limit:
            raise SearchFailed(f"node limit {node_limit} reached at period {period}")
        open_flows = [flow for flow in flows if len(chosen[flow]) < counts[flow]]
        if not open_flows:
            return True

        # Branch on the flow with the least slack
        best, best_free = None, None
        for flow in open_flows:
            free = free_slots(flow)
            need = counts[flow] - len(chosen[flow])
            if len(free) < need:
                return False
            if best is None or len(free) - need < len(best_free) - (counts[best] - len(chosen[best])):
                best, best_free = flow, free
        for slot in sorted(best_free, key=lambda slot: spread_key(best, slot)):
            keys = candidates[best][slot]
            used.update(keys)
            chosen[best].append(slot)
            if solve():
                return True
            chosen[best].pop()
            used.difference_update(keys)
        return False

    if not solve():
        raise SearchFailed(f"no assignment at period {period}")
    for flow, slots in chosen.items():
        for slot in slots:
            schedule.assign(flow, slot)
    result = check(schedule)
    if not result.passed:
        raise SearchFailed(f"search result refused: {result}")
    return schedule


def lower_bound_period(mesh):
    """Most flows that share one router output or one source table, a floor for the period"""
    loads = {}
    for flow in range(mesh.num_flow):
        src, dst, _ = mesh.flow_ends(flow)
        for key in [("out",) + output for output in mesh.path(src, dst)] + [("table", src)]:
            loads[key] = loads.get(key, 0) + 1
    return max(loads.values())


def shortest(mesh, seed=1, node_limit=200_000):
    """Shortest period with one slot per flow, searched upward from the load floor"""
    floor = lower_bound_period(mesh)
    refused = []
    for period in range(floor, 33):
        try:
            return assign(mesh, period, [1] * mesh.num_flow, seed=seed, name=f"shortest_p{period}",
                          node_limit=node_limit), floor, refused
        except SearchFailed as error:
            refused.append((period, str(error)))
    raise SearchFailed(f"no period up to 32 found: {refused}")


SOLVER = "yices-smt2"


def solve_smt(mesh, period, counts, name="", solver=SOLVER, timeout_s=300):
    """Exact assignment through an SMT solver; returns a Schedule or None when the solver proves none exists"""
    import shutil
    import subprocess

    if shutil.which(solver) is None:
        raise SearchFailed(f"{solver} not found")
    schedule = Schedule.empty(mesh, period, name)
    users = {}
    names = {}
    lines = ["(set-logic QF_LIA)"]
    for flow in range(mesh.num_flow):
        for slot in range(period):
            var = f"x_{flow}_{slot}"
            names[var] = (flow, slot)
            lines.append(f"(declare-fun {var} () Bool)")
            for key in _resources(schedule, flow, slot):
                users.setdefault(key, []).append(var)

    # Exact slot count of every flow
    for flow in range(mesh.num_flow):
        terms = " ".join(f"(ite x_{flow}_{slot} 1 0)" for slot in range(period))
        lines.append(f"(assert (= (+ 0 {terms}) {counts[flow]}))")

    # At most one flit on every router output and table entry
    for key, variables in users.items():
        for first in range(len(variables)):
            for second in range(first + 1, len(variables)):
                lines.append(f"(assert (not (and {variables[first]} {variables[second]})))")
    lines.append("(check-sat)")
    lines.append("(get-value (" + " ".join(names) + "))")
    lines.append("(exit)")
    result = subprocess.run([solver], input="\n".join(lines), capture_output=True, text=True, timeout=timeout_s,
                            check=False)
    output = result.stdout.split()
    if not output:
        raise SearchFailed(f"{solver} printed nothing: {result.stderr.strip()}")
    if output[0] == "unsat":
        return None
    if output[0] != "sat":
        raise SearchFailed(f"{solver} answered {output[0]}: {result.stderr.strip()}")
    text = result.stdout.replace("(", " ").replace(")", " ").split()
    for index in range(1, len(text) - 1):
        if text[index] in names and text[index + 1] == "true":
            schedule.assign(*names[text[index]])
    verdict = check(schedule)
    if not verdict.passed:
        raise SearchFailed(f"solver assignment refused: {verdict}")
    return schedule


def shortest_exact(mesh, solver=SOLVER):
    """Shortest period with a slot for every flow, each shorter period proven impossible by the solver"""
    floor = lower_bound_period(mesh)
    impossible = []
    for period in range(floor, 33):
        schedule = solve_smt(mesh, period, [1] * mesh.num_flow, name=f"shortest_p{period}", solver=solver)
        if schedule is not None:
            return schedule, floor, impossible
        impossible.append(period)
    raise SearchFailed("no period up to 32")
