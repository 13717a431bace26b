#!/usr/bin/env python3
"""Scheduler proof results"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import known_issues  # noqa: E402

RUNNER = "formal"

# Proof tasks that take other tasks' properties as assumptions. Such a proof
# holds only when every task it relies on has passed in the same run.
BASE = ["vec_rank", "vec_bank", "vec_place", "own_slot", "led_capacity", "ord_kind", "ord_early",
        "tim_refresh"]
RELIES_ON = {
    "tim_rank": ["vec_rank", "vec_place"],
    "tim_bank": ["ledger", "ord_early"],
    "own_bank": ["ledger", "own_slot"],
    "ledger": BASE,
    "progress": ["ledger"] + BASE,
    "service": ["progress", "ledger"] + BASE,
    "prg_entry": ["service", "ledger"] + BASE,
}


def read_results(path):
    """Lines of name, status, seconds and note, separated by tabs."""
    results = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.rstrip("\n")
            if not line:
                continue
            fields = line.split("\t")
            if len(fields) != 4:
                raise ValueError(f"{os.path.basename(path)} line {number} has not four fields")
            results.append(tuple(fields))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results")
    parser.add_argument("--expect", nargs="*", default=[], help="names that must have a result")
    args = parser.parse_args()

    try:
        issues = known_issues.load()
    except known_issues.KnownIssuesError as error:
        print(f"{RUNNER}: FAIL known issues list, {error}", flush=True)
        print("0 passed, 1 failed, 0 known issues", flush=True)
        return 1
    tally = known_issues.Tally(RUNNER, issues)

    # read what the script recorded
    if not os.path.exists(args.results):
        tally.broken(f"results file {args.results} missing")
        return tally.finish()
    try:
        results = read_results(args.results)
    except ValueError as error:
        tally.broken(str(error))
        return tally.finish()
    status = {name: state for name, state, _, _ in results}

    # judge each run, and a proof through the runs it relies on
    for name, state, seconds, note in results:
        detail = f"{seconds} s" if seconds else ""
        if note:
            detail = f"{detail}, {note}" if detail else note
        if state != "pass":
            tally.record(name, False, f"{state}, {detail}" if detail else state)
            continue
        failed_bases = [base for base in RELIES_ON.get(name, []) if status.get(base) != "pass"]
        if failed_bases:
            bases = " ".join(failed_bases)
            tally.record(name, False, f"{detail}, relies on {bases}, which did not pass")
        else:
            tally.record(name, True, detail)

    # a run that left no result line
    for name in args.expect:
        if name not in status:
            tally.record(name, False, "no result")

    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
