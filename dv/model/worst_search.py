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

# Burst-level search: most bursts in a pattern, rows a burst may take, and the span a new burst is placed in
MAX_BURSTS = 60
ROW_CHOICES = (3, 4, 5)
NEW_BURST_SPAN = 20

BURSTS_NOTE = ("The last command searched the bursts of the file before it (--bursts), so this file holds no "
               "genome, and the bursts are the test input")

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
    if case.get("search") == "bursts":
        raise ValueError("a pattern of the burst-level search has no genome, start from it with --bursts")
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


def explicit_of(params, bursts):
    """A pattern's bursts as [port, write, bank index, row, column, cycle] for the burst-level search."""
    genome = []
    for req, write, addr, at in bursts:
        bank, row, col = map_line(params.part[req], addr)
        genome.append([req, int(write), owned(params.part[req]).index(bank), row, col, at])
    return genome


def bursts_from(params, genome):
    return [(req, bool(write), unmap(params.part[req], owned(params.part[req])[bank], row, col), at)
            for req, write, bank, row, col, at in genome]


def evaluate_bursts(params, victim, genome, write_lag=WRITE_LAG, launch_lag=LAUNCH_LAG):
    """Longest closed write of the victim that starts within 200 cycles of the due cycle."""
    due = T0 + -(-params.tREFI // 4)

    # Start the model just before the first burst, because nothing happens earlier
    model = BfyModel(params, train_en=False, first_cycle=due + min(burst[5] for burst in genome) - 10)
    model.set_t0(T0)
    traffic = {req: [] for req in range(8)}
    for req, write, addr, at in sorted(bursts_from(params, genome), key=lambda burst: burst[3]):
        traffic[req].append(Burst(write, addr, 4, at=due + at))
    run_model(model, traffic, due + 700, write_lag=write_lag, launch_lag=launch_lag)
    latencies = [access.latency for access in model.completed
                 if access.req == victim and access.klass == CLOSED_WRITE and abs(access.start - due) < 200]
    return max(latencies, default=0)


def mutate_bursts(genome, victim, rng):
    genome = [list(burst) for burst in genome]
    others = [index for index, burst in enumerate(genome) if burst[0] != victim]
    choice = rng.randrange(10)
    index = rng.choice(others)
    burst = genome[index]
    if choice == 0:
        burst[5] += rng.choice((-3, -2, -1, 1, 2, 3))
    elif choice == 1:
        burst[1] ^= 1
    elif choice == 2:
        burst[2] ^= 1
    elif choice == 3:
        burst[3] = rng.choice(ROW_CHOICES)
    elif choice == 4 and len(genome) < MAX_BURSTS:
        added = list(burst)
        added[5] += rng.randrange(-NEW_BURST_SPAN, NEW_BURST_SPAN + 1)
        added[4] = rng.randrange(20, 120)
        added[1] = rng.randrange(2)
        if rng.random() < 0.3:
            added[3] = rng.choice(ROW_CHOICES)
        if rng.random() < 0.2:
            added[2] ^= 1
        genome.append(added)
    elif choice == 5 and len(others) > 7:
        del genome[index]
    elif choice == 6:
        step = rng.choice((-2, -1, 1, 2))
        for other in genome:
            if other[0] == burst[0]:
                other[5] += step
    elif choice == 7:
        # Move the victim's two writes together, or the second one alone
        own = sorted((other for other in genome if other[0] == victim), key=lambda other: other[5])
        if rng.random() < 0.5:
            step = rng.choice((-2, -1, 1, 2))
            for other in own[1:]:
                other[5] += step
        else:
            own[2][5] = max(own[1][5] + 1, own[2][5] + rng.choice((-1, 1)))
    elif choice == 8:
        step = rng.choice((-2, -1, 1, 2))
        for other in genome:
            if other[0] != victim and other[5] > 60:
                other[5] += step
    elif choice == 9:
        step = rng.choice((-2, -1, 1, 2))
        for other in genome:
            if -100 < other[5] < 60:
                other[5] += step
    genome.sort(key=lambda burst: (burst[5], burst[0]))
    return genome


def search_bursts(params, victim, seed, iterations, start, write_lag=WRITE_LAG, log=print, on_better=None):
    """Hill climb over the bursts themselves, from a pattern given as bursts.

    Every burst of another requestor may move, change between read and write,
    bank and row, or go, and new bursts may join, so that the search reaches
    patterns that the genome of search() cannot express. The victim keeps
    its three bursts, which may move. Moves that keep the latency are taken,
    so that the climb can cross level ground.
    """
    rng = random.Random(seed)
    best_genome = current = start
    best = score = evaluate_bursts(params, victim, start, write_lag)
    log(f"start: victim latency {best} cycles")
    for step in range(iterations):
        genome = mutate_bursts(current, victim, rng)
        if rng.random() < 0.4:
            genome = mutate_bursts(genome, victim, rng)
        latency = evaluate_bursts(params, victim, genome, write_lag)
        if latency >= score:
            current, score = genome, latency
            if latency > best:
                best, best_genome = latency, genome
                log(f"step {step}: victim latency {latency} cycles")
                if on_better is not None:
                    on_better(latency, genome)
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
    parser.add_argument("--bursts", action="store_true",
                        help="search over the bursts of the --start pattern themselves (search_bursts)")
    parser.add_argument("--output", help="case file to write, by default the victim's own in dv/tests/cases")
    args = parser.parse_args()
    if args.bursts and (not args.start or args.relabel or args.late_only):
        parser.error("--bursts needs --start and takes neither --relabel nor --late-only")
    if args.output is None:
        args.output = case_path(args.victim)
    # Carry the commands that made the starting pattern, so that the chain can be run again from START
    start = START
    history = []
    note = None
    if args.start:
        with open(args.start, encoding="utf-8") as handle:
            previous = json.load(handle)
        note = previous.get("note")
        if args.bursts:
            # Keep what the earlier note says about the commands, but not about a genome, which this file lacks
            kept = [sentence for sentence in (note or "").split(". ") if sentence and "genome" not in sentence]
            note = ". ".join(kept + [BURSTS_NOTE]) + "."
            start = explicit_of(param_sets.load(args.set), [(burst["port"], burst["write"], int(burst["addr"], 0),
                                                              burst["at"]) for burst in previous["bursts"]])
        else:
            start = genome_of(param_sets.load(args.set), previous)
        if args.relabel:
            start = relabel(start, previous["victim"], args.victim)
        history = previous["generator"] if isinstance(previous["generator"], list) else [previous["generator"]]
    command = (f"dv/model/worst_search.py --set {args.set} --victim {args.victim} --seed {args.seed} "
               f"--iterations {args.iterations} --write-lag {args.write_lag}"
               + (f" --start {os.path.relpath(os.path.abspath(args.start), os.path.dirname(DV))}" if args.start else "")
               + (" --relabel" if args.relabel else "")
               + (" --late-only" if args.late_only else "")
               + (" --bursts" if args.bursts else ""))

    params = param_sets.load(args.set)
    bound = BoundCalculator(params).table()[args.victim][CLOSED_WRITE]
    def write_case(best, genome):
        case = {
            "description": ("Closed-write worst pattern around one refresh, generated by dv/model/worst_search.py "
                            "with the commands under generator, run in order, each starting from the file the one "
                            "before wrote; cycles are relative to the due cycle of the refresh"),
        }
        if note:
            case["note"] = note
        case.update({
            "generator": history + [command],
            "set": args.set,
            "victim": args.victim,
            "model_latency": best,
            "bound": bound,
        })
        if args.bursts:
            case["search"] = "bursts"
            bursts = bursts_from(params, genome)
        else:
            case["genome"] = list(genome)
            bursts = bursts_of(params, args.victim, genome)
        case["bursts"] = [{"port": req, "write": write, "addr": f"0x{addr:x}", "at": at}
                          for req, write, addr, at in bursts]
        with open(args.output, "w", encoding="utf-8") as handle:
            json.dump(case, handle, indent=1)
            handle.write("\n")

    if args.bursts:
        best, genome = search_bursts(params, args.victim, args.seed, args.iterations, start, args.write_lag,
                                     on_better=write_case)
    else:
        choices = LATE_CHOICES if args.late_only else None
        best, genome = search(params, args.victim, args.seed, args.iterations, args.write_lag, on_better=write_case,
                              start=start, choices=choices)
    write_case(best, genome)
    print(f"{args.set}: victim {args.victim} closed write {best} cycles, bound {bound}, ratio {best / bound:.3f}")
    print(f"written {os.path.relpath(args.output, os.getcwd())}")


if __name__ == "__main__":
    main()
