#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them on copies.

draw: pick lines of a unit's RTL with shuf (fixed random source) and give
each the first fault of the operator list that applies to it. New rows are
appended; existing rows are never changed.
run: apply each row to a copy of the tree and run its catching test there.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci"]

# operators tried in this order, first match on the line wins
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (" ~", " "),
]
SUMMARY = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed")
CONTROL_WORDS = ("if ", "if(", "case", "==", "!=", "&&", "||", "valid", "ready",
                 "state", "busy", "enter", "issue", "done", "pending", "ok")


def unit_files(unit: str) -> list[Path]:
    with open(ROOT / "dv/mutants/units.tsv") as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and row[0] == unit:
                return [ROOT / name for name in row[2].split(",")]
    raise SystemExit(f"mutants: unknown unit {unit}")


def unit_test(unit: str) -> str:
    with open(ROOT / "dv/mutants/units.tsv") as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and row[0] == unit:
                return row[1]
    raise SystemExit(f"mutants: unknown unit {unit}")


def mutate(text: str):
    stripped = text.strip()
    if stripped.startswith(("//", "import", "module", "localparam", "parameter", "input", "output",
                            "logic", "typedef", "`")):
        return None
    for old, new in OPERATORS:
        if old in text:
            return old, new
    return None


def read_table() -> list[dict]:
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows: list[dict]) -> None:
    header = ("# Deliberate test bugs. Every row is a one-line fault that is applied to a\n"
              "# copy of the tree and run against its catching test. None of these is ever\n"
              "# part of the product.\n")
    with open(TABLE, "w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(unit: str, count: int, kind: str, seed: str) -> None:
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for path in unit_files(unit):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            rel = str(path.relative_to(ROOT))
            if (rel, str(number)) in taken:
                continue
            fault = mutate(text)
            if fault is None:
                continue
            is_control = any(word in text for word in CONTROL_WORDS)
            if (kind == "control") != is_control:
                continue
            candidates.append(f"{rel}:{number}")
    seed_file = ROOT / "build/mutants/seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((seed * 4096).encode())
    shuffled = subprocess.run(["shuf", "--random-source", str(seed_file)], input="\n".join(candidates),
                              text=True, capture_output=True, check=True).stdout.split()
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for place in shuffled[:count]:
        rel, number = place.rsplit(":", 1)
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        old, new = mutate(text)
        rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": number, "kind": kind,
                     "old": text.strip(), "new": text.strip().replace(old, new, 1),
                     "test": unit_test(unit), "ci": "no"})
        print(f"mutants: drew {next_id} {rel}:{number} ({kind})", flush=True)
        next_id += 1
    write_table(rows)


def run_one(row: dict) -> tuple[str, str]:
    work = ROOT / "build/mutants" / f"m{int(row['id']):03d}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, work / part, ignore=shutil.ignore_patterns("__pycache__", "build"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    log = work / "mutant.log"
    try:
        result = subprocess.run([sys.executable, row["test"]], cwd=work, text=True,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=1800)
    except subprocess.TimeoutExpired:
        return row["id"], "wall-clock time-out (no kill)"
    log.write_text(result.stdout)
    summary = [line for line in result.stdout.splitlines() if SUMMARY.match(line)]
    if not summary:
        return row["id"], "no test result, build error or crash (no kill)"
    # a runner exits non-zero only on a failure that is not a listed known issue
    return row["id"], "killed" if result.returncode != 0 else "survived"


def run(select_ci: bool, jobs: int) -> int:
    rows = [row for row in read_table() if row["ci"] == "yes" or not select_ci]
    if not rows:
        print("mutants: no rows selected")
        return 1
    survivors = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for mutant_id, verdict in pool.map(run_one, rows):
            print(f"mutants: {mutant_id} {verdict}", flush=True)
            if verdict != "killed":
                survivors += 1
    print(f"mutants: {len(rows) - survivors} passed, {survivors} failed")
    return 1 if survivors else 0


def main() -> int:
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--unit", required=True)
    draw_cmd.add_argument("--count", type=int, required=True)
    draw_cmd.add_argument("--kind", choices=["control", "data"], required=True)
    draw_cmd.add_argument("--seed", default="butterfly")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--ci", action="store_true")
    run_cmd.add_argument("--all", action="store_true")
    run_cmd.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.count, args.kind, args.seed)
        return 0
    return run(args.ci and not args.all, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
