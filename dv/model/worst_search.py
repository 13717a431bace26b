#!/usr/bin/env python3
"""Closed-write worst pattern search."""

import argparse
import json
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
DV = os.path.dirname(HERE)
sys.path[:0] = [DV, HERE]

from bfy_model import BfyModel  # noqa: E402
from bound_calc import BoundCalculator  # noqa: E402
from env import params as param_sets  # noqa: E402
from env.address import map_line, unmap  # noqa: E402
from traffic import Burst, run_model  # noqa: E402

T0 = 10
WARM_UP = 400
CLOSED_WRITE = 3

# Cycles between the bursts of one port, so that an AXI master sends each burst's data before the next address
SPACING = 5

# Largest spacing of the victim's two writes that the search tries
MAX_VICTIM_GAP = 8

# Bursts that arrive around the end of the refresh, at most MAX_LATE per requestor, cycles after the due cycle
MAX_LATE = 3
LATE_WINDOW = (140, 230)
LATE_CHOICES = (7, 8, 9, 10)

# Testbench master timing: address handshake a cycle after the request, first W beat a cycle after AW
LAUNCH_LAG = 1
WRITE_LAG = 1

# Starting point: ACTs of the other requestors just ahead of the victim's, read and write mixed
START = (-32, [18, 17, 15, 17, 15, 17, 17, 17], [0, 0, 1, 0, 1, 0, 0, 0],
         [[1], [1, 2], [0, 2, 2, 1], [2, 0], [1, 1], [0, 2, 1], [1, 2, 1], [1, 1]])


def case_path(victim):
    """Case file of a victim's pattern: closed_write_worst.json for requestor 0, closed_write_worst_reqN.json else."""
    name = "closed_write_worst.json" if victim == 0 else f"closed_write_worst_req{victim}.json"
    return os.path.join(DV, "tests", "cases", name)


def owned(mask):
    return [bank for bank in range(16) if (mask >> bank) & 1]


def bursts_of(params, victim, genome):
    """Bursts of the pattern with their cycles relative to the due cycle."""
    offset, deltas, types, tails = genome[:4]
    victim_gap = genome[4] if len(genome) > 4 else SPACING
    late = genome[5] if len(genome) > 5 else [[] for _ in range(8)]
    part = params.part
    bank = owned(part[victim])[0]
    bursts = [
        (victim, False, unmap(part[victim], bank, 1, 0), -WARM_UP),
        (victim, True, unmap(part[victim], bank, 1, 1), offset),
        (victim, True, unmap(part[victim], bank, 2, 2), offset + victim_gap),
    ]
    for req in range(8):
        if req == victim or not part[req]:
            continue
        other = owned(part[req])[-1]
        at = offset + deltas[req]
        bursts.append((req, bool(types[req]), unmap(part[req], other, 3, 0), at))
        for index, kind in enumerate(tails[req]):
            row = 4 if index == 0 and kind == 2 else 3
            bursts.append((req, bool(kind), unmap(part[req], other, row, 1 + index), at + SPACING * (index + 1)))
        for index, (late_at, write, row) in enumerate(late[req]):
            bursts.append((req, bool(write), unmap(part[req], other, row, 16 + index), late_at))
    return bursts


def genome_of(params, case):
    """The genome of a case file, rebuilt from its bursts when the file does not hold it."""
    if "genome" in case:
        return tuple(case["genome"])
    victim = case["victim"]
    bursts = case["bursts"]
    own = [burst for burst in bursts if burst["port"] == victim]
    offset = own[1]["at"]
    deltas, types, tails = [0] * 8, [0] * 8, [[] for _ in range(8)]
    for req in range(8):
        mine = [burst for burst in bursts if burst["port"] == req]
        if req == victim or not mine:
            continue
        deltas[req] = mine[0]["at"] - offset
        types[req] = int(mine[0]["write"])
        for burst in mine[1:]:
            row = map_line(params.part[req], int(burst["addr"], 0))[1]
            tails[req].append(2 if row == 4 else int(burst["write"]))
    return offset, deltas, types, tails, own[2]["at"] - offset, [[] for _ in range(8)]


def relabel(genome, old_victim, new_victim):
    """Move a pattern to another victim, requestor r taking the role of r xor (old xor new).

    The reset partition gives requestor r bank group r mod 4, so the exchange
    keeps every pair of requestors in a common group or in different groups.
    """
    flip = old_victim ^ new_victim
    offset, deltas, types, tails, victim_gap = genome[:5]
    late = genome[5] if len(genome) > 5 else [[] for _ in range(8)]
    order = [req ^ flip for req in range(8)]
    moved = [[None] * 8 for _ in range(4)]
    for req in range(8):
        for index, values in enumerate((deltas, types, tails, late)):
            moved[index][order[req]] = values[req]
    return offset, moved[0], moved[1], moved[2], victim_gap, moved[3]


def evaluate(params, victim, bursts, write_lag=WRITE_LAG, launch_lag=LAUNCH_LAG):
    model = BfyModel(params, train_en=False)
    model.set_t0(T0)
    due = T0 + -(-params.tREFI // 4)
    traffic = {req: [] for req in range(8)}
    for req, write, addr, at in bursts:
        traffic[req].append(Burst(write, addr, 4, at=due + at))
    run_model(model, traffic, due + 700, write_lag=write_lag, launch_lag=launch_lag)
    latencies = [access.latency for access in model.completed if access.req == victim and access.klass == CLOSED_WRITE]
    return max(latencies, default=0)


def mutate(genome, rng, choices=None):
    offset, deltas, types, tails = genome[:4]
    victim_gap = genome[4] if len(genome) > 4 else SPACING
    late = [[list(burst) for burst in bursts] for bursts in (genome[5] if len(genome) > 5 else [[]] * 8)]
    deltas, types, tails = list(deltas), list(types), [list(tail) for tail in tails]
    choice = rng.choice(choices) if choices else rng.randrange(11)
    req = rng.randrange(8)
    if choice == 0:
        offset += rng.choice((-2, -1, 1, 2))
    elif choice == 1:
        deltas[req] += rng.choice((-2, -1, 1, 2))
    elif choice == 2:
        types[req] ^= 1
    elif choice == 3 and tails[req]:
        tails[req][rng.randrange(len(tails[req]))] = rng.randrange(3)
    elif choice == 4 and len(tails[req]) < 4:
        tails[req].append(rng.randrange(3))
    elif choice == 5 and tails[req]:
        tails[req].pop()
    elif choice == 6:
        victim_gap = min(MAX_VICTIM_GAP, max(1, victim_gap + rng.choice((-1, 1))))
    elif choice == 7 and len(late[req]) < MAX_LATE:
        late[req].append([rng.randrange(*LATE_WINDOW), rng.randrange(2), rng.choice((3, 4))])
        late[req].sort()
    elif choice == 8 and late[req]:
        late[req].pop(rng.randrange(len(late[req])))
    elif choice == 9 and late[req]:
        burst = late[req][rng.randrange(len(late[req]))]
        burst[0] += rng.choice((-3, -2, -1, 1, 2, 3))
        late[req].sort()
    elif choice == 10 and late[req]:
        burst = late[req][rng.randrange(len(late[req]))]
        index = rng.choice((1, 2))
        burst[index] = 1 - burst[index] if index == 1 else 7 - burst[index]
    return offset, deltas, types, tails, victim_gap, late


def search(params, victim, seed, iterations, write_lag=WRITE_LAG, log=print, on_better=None, start=START,
           choices=None):
    """Hill climb from START towards the longest closed write of the victim.

    The pattern puts the victim's closed write just ahead of a refresh. The
    victim first writes a row-hit line and then a line of another row in the
    same bank, so its PRE waits for write recovery. Every other requestor
    touches an idle bank of its own at a chosen cycle around the victim's
    writes, so its ACT competes with the victim's and its RD or WR joins the
    refresh drain, and follows with row hits that compete after the refresh.
    A hill climb over the cycles and the read or write choices maximizes the
    victim's latency in the model. The result is written as a test case file.
    """
    rng = random.Random(seed)
    best_genome = start
    best = evaluate(params, victim, bursts_of(params, victim, best_genome), write_lag)
    log(f"start: victim latency {best} cycles")
    for step in range(iterations):
        genome = mutate(best_genome, rng, choices)
        if rng.random() < 0.4:
            genome = mutate(genome, rng, choices)
        latency = evaluate(params, victim, bursts_of(params, victim, genome), write_lag)
        if latency >= best:
            if latency > best:
                log(f"step {step}: victim latency {latency} cycles")
                if on_better is not None:
                    on_better(latency, genome)
            best, best_genome = latency, genome
    return best, best_genome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--set", default="ddr4_2933_jedec")
    parser.add_argument("--victim", type=int, default=0)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--iterations", type=int, default=3000)
    parser.add_argument("--write-lag", type=int, default=WRITE_LAG, help="cycles from AW handshake to the first W handshake")
    parser.add_argument("--start", help="case file whose pattern the search starts from")
    parser.add_argument("--relabel", action="store_true",
                        help="start from the pattern of --start moved to this victim (reset partition)")
    parser.add_argument("--late-only", action="store_true",
                        help="change only the bursts that arrive around the end of the refresh")
    parser.add_argument("--output", help="case file to write, by default the victim's own in dv/tests/cases")
    args = parser.parse_args()
    if args.output is None:
        args.output = case_path(args.victim)
    # Carry the commands that made the starting pattern, so that the chain can be run again from START
    start = START
    history = []
    if args.start:
        with open(args.start, encoding="utf-8") as handle:
            previous = json.load(handle)
        start = genome_of(param_sets.load(args.set), previous)
        if args.relabel:
            start = relabel(start, previous["victim"], args.victim)
        history = previous["generator"] if isinstance(previous["generator"], list) else [previous["generator"]]
    command = (f"dv/model/worst_search.py --set {args.set} --victim {args.victim} --seed {args.seed} "
               f"--iterations {args.iterations} --write-lag {args.write_lag}"
               + (f" --start {os.path.relpath(os.path.abspath(args.start), os.path.dirname(DV))}" if args.start else "")
               + (" --relabel" if args.relabel else "")
               + (" --late-only" if args.late_only else ""))

    params = param_sets.load(args.set)
    bound = BoundCalculator(params).table()[args.victim][CLOSED_WRITE]
    def write_case(best, genome):
        case = {
            "description": ("Closed-write worst pattern around one refresh, generated by dv/model/worst_search.py "
                            "with the commands under generator, run in order, each starting from the file the one "
                            "before wrote; cycles are relative to the due cycle of the refresh"),
            "generator": history + [command],
            "set": args.set,
            "victim": args.victim,
            "model_latency": best,
            "bound": bound,
            "genome": list(genome),
            "bursts": [{"port": req, "write": write, "addr": f"0x{addr:x}", "at": at}
                       for req, write, addr, at in bursts_of(params, args.victim, genome)],
        }
        with open(args.output, "w", encoding="utf-8") as handle:
            json.dump(case, handle, indent=1)
            handle.write("\n")

    choices = LATE_CHOICES if args.late_only else None
    best, genome = search(params, args.victim, args.seed, args.iterations, args.write_lag, on_better=write_case,
                          start=start, choices=choices)
    write_case(best, genome)
    print(f"{args.set}: victim {args.victim} closed write {best} cycles, bound {bound}, ratio {best / bound:.3f}")
    print(f"written {os.path.relpath(args.output, os.getcwd())}")


if __name__ == "__main__":
    main()
