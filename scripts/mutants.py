#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them on copies.

draw: pick lines of a unit's RTL with shuf (fixed random source) and give
each the first fault of the operator list that applies to it. New rows are
appended; existing rows are never changed.
run: apply each row to a copy of the tree and run its catching test there.
A row whose test is an .eqy file is proved equivalent instead, once the
same proof has refuted the control fault listed for it.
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
sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

# table folders of the two blocks
BLOCKS = {"dmc": ROOT / "dv/mutants", "noc": ROOT / "dv/noc/mutants"}
TABLE = BLOCKS["dmc"] / "mutants.tsv"
CONTROLS = BLOCKS["dmc"] / "equiv/controls.tsv"
UNITS = BLOCKS["dmc"] / "units.tsv"
KNOWN_RUNNER = "mutants"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci"]
EQY_DONE = re.compile(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)\b")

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
CONTROL_WORDS = ("if ", "if(", "case", "==", "!=", "&&", "||", "valid", "ready",
                 "state", "busy", "enter", "issue", "done", "pending", "ok")


def unit_files(unit: str) -> list[Path]:
    with open(UNITS) as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and row[0] == unit:
                return [ROOT / name for name in row[2].split(",")]
    raise SystemExit(f"mutants: unknown unit {unit}")


def unit_test(unit: str) -> str:
    with open(UNITS) as handle:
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


def select_block(block: str) -> None:
    """Point the table, controls and unit list at one block's folder."""
    global TABLE, CONTROLS, UNITS, KNOWN_RUNNER
    folder = BLOCKS[block]
    TABLE = folder / "mutants.tsv"
    CONTROLS = folder / "equiv/controls.tsv"
    UNITS = folder / "units.tsv"
    KNOWN_RUNNER = "mutants" if block == "dmc" else f"{block}_mutants"


def read_table(path: Path | None = None) -> list[dict]:
    path = TABLE if path is None else path
    if not path.exists():
        return []
    with open(path) as handle:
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
        # Replace on the indented line, because an operator that opens the line
        # matches only with the indentation before it.
        rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": number, "kind": kind,
                     "old": text.strip(), "new": text.replace(old, new, 1).strip(),
                     "test": unit_test(unit), "ci": "no"})
        print(f"mutants: drew {next_id} {rel}:{number} ({kind})", flush=True)
        next_id += 1
    write_table(rows)


def apply_fault(tree: Path, row: dict) -> bool:
    """Apply one row's fault to the copy at tree, False when its line is gone."""
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def run_eqy(work: Path, proof: str, fault: dict, jobs: int) -> str:
    """Compare the RTL with a faulty copy and return the eqy status."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    if not apply_fault(work / "gate", fault):
        return "LINE GONE"
    log = work / "eqy.log"
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", "eqy", str(ROOT / proof)], cwd=work,
                                env=env, text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=7200)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    except OSError as error:
        log.write_text(f"eqy did not start: {error}\n")
        return "ERROR"
    log.write_text(result.stdout)
    found = EQY_DONE.findall(result.stdout)
    if not found:
        return "ERROR"
    if found[-1] == "PASS" and result.returncode != 0:
        return "ERROR"
    # An overall FAIL also covers undecided partitions, so demand a counterexample.
    if found[-1] == "FAIL":
        statuses = [path.read_text().split()[:1] for path in (work / "eqy/strategies").glob("*/*/status")]
        if ["FAIL"] not in statuses:
            return "UNDECIDED"
    return found[-1]


def prove_one(row: dict, work: Path, jobs: int) -> str:
    """Prove a row equivalent, once the same proof has refuted its control."""
    controls = [control for control in read_table(CONTROLS) if control["proof"] == row["test"]]
    if len(controls) != 1:
        return f"no single control for {row['test']} (no proof)"

    # Run the control and the proof side by side. The proof counts only when the control is refuted.
    print(f"mutants: {row['id']} running {row['test']} on its control and on the mutant", flush=True)
    with ThreadPoolExecutor(max_workers=2) as pool:
        control_run = pool.submit(run_eqy, work / "control", row["test"], controls[0], jobs)
        proof_run = pool.submit(run_eqy, work / "proof", row["test"], row, jobs)
        control, status = control_run.result(), proof_run.result()
    if control != "FAIL":
        return f"control gave {control}, expected FAIL (no proof)"
    if status == "PASS":
        return "equivalent"
    return f"proof gave {status} (no proof)"


def run_one(row: dict, build: Path, jobs: int = 1) -> tuple[str, str]:
    work = build / f"m{int(row['id']):03d}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if row["old"] == row["new"]:
        return row["id"], "row changes nothing (no kill)"
    if row["test"].endswith(".eqy"):
        return row["id"], prove_one(row, work, jobs)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, work / part, ignore=shutil.ignore_patterns("__pycache__", "build"))
    if not apply_fault(work, row):
        return row["id"], "line gone"
    log = work / "mutant.log"
    try:
        result = subprocess.run([sys.executable, row["test"]], cwd=work, text=True,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=1800)
    except subprocess.TimeoutExpired:
        return row["id"], "wall-clock time-out (no kill)"
    log.write_text(result.stdout)
    if known_issues.last_summary(result.stdout) is None:
        return row["id"], "no test result, build error or crash (no kill)"
    # a runner exits non-zero only on a failure that is not a listed known issue
    return row["id"], "killed" if result.returncode != 0 else "survived"


def run(select_ci: bool, jobs: int, ids: list[str], build: Path) -> int:
    rows = [row for row in read_table() if row["ci"] == "yes" or not select_ci]
    if ids:
        unknown = sorted(set(ids) - {row["id"] for row in rows})
        if unknown:
            print(f"mutants: no rows {', '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        print("mutants: no rows selected")
        return 1
    issues = known_issues.load()
    survivors = 0
    known = 0

    # Start the eqy rows first, because each runs two proofs and they take longest.
    rows.sort(key=lambda row: not row["test"].endswith(".eqy"))
    eqy_jobs = max(1, known_issues.cpu_count() // 4)
    print(f"mutants: {len(rows)} rows, {jobs} at a time, eqy with {eqy_jobs} jobs per proof", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for mutant_id, verdict in pool.map(lambda row: run_one(row, build, eqy_jobs), rows):
            if verdict in ("killed", "equivalent"):
                print(f"mutants: {mutant_id} {verdict}", flush=True)
            elif issues.test_reason(KNOWN_RUNNER, mutant_id):
                print(f"mutants: {mutant_id} {verdict}, known issue", flush=True)
                known += 1
            else:
                print(f"mutants: {mutant_id} {verdict}", flush=True)
                survivors += 1
    print("mutants: " + known_issues.summary_line(len(rows) - survivors - known, survivors, known))
    return 1 if survivors else 0


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="dmc", help="controller or NoC table")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--unit", required=True)
    draw_cmd.add_argument("--count", type=int, required=True)
    draw_cmd.add_argument("--kind", choices=["control", "data"], required=True)
    draw_cmd.add_argument("--seed", default="butterfly")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--ci", action="store_true")
    run_cmd.add_argument("--all", action="store_true")
    run_cmd.add_argument("--jobs", type=int, default=known_issues.cpu_count())
    run_cmd.add_argument("--id", action="append", default=[], help="run only this row, repeatable")
    run_cmd.add_argument("--build", type=Path, default=ROOT / "build/mutants",
                         help="folder for the copies, build/mutants by default")
    args = parser.parse_args()
    select_block(args.block)
    if args.command == "draw":
        draw(args.unit, args.count, args.kind, args.seed)
        return 0
    return run(args.ci and not args.all, args.jobs, args.id, args.build.resolve())


if __name__ == "__main__":
    sys.exit(main())
