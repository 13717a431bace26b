#!/usr/bin/env python3
"""Run every unit testbench runner and the register header check."""

import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RUNNERS = [
    "dv/unit/sched/run_sched_tests.py",
    "dv/unit/arbiter/run_arbiter_tests.py",
    "dv/unit/refresh/run_refresh_tests.py",
    "dv/unit/port/run_port_tests.py",
    "dv/unit/datapath/run_datapath_tests.py",
    "dv/unit/apb/run_apb_tests.py",
    "dv/unit/regs_header/run_header_check.py",
]
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")


def run_runner(runner: str) -> tuple[str, int, str]:
    path = ROOT / runner
    if not path.exists():
        return runner, -1, f"== unit: {runner} is missing\n"
    result = subprocess.run([sys.executable, str(path)], cwd=ROOT, text=True,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    return runner, result.returncode, result.stdout


def main() -> int:
    passed = 0
    failed = 0
    broken = []
    jobs = max(1, min(len(RUNNERS), (os.cpu_count() or 2) // 2))
    print(f"== unit: {len(RUNNERS)} runners, {jobs} at a time", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for runner, returncode, output in pool.map(run_runner, RUNNERS):
            print(f"== unit: {runner}", flush=True)
            print(output, end="", flush=True)
            counts = [SUMMARY.match(line) for line in output.splitlines()]
            counts = [match for match in counts if match]
            if not counts:
                print(f"== unit: {runner} printed no summary line", flush=True)
                broken.append(runner)
                continue
            passed += int(counts[-1].group(1))
            failed += int(counts[-1].group(2))
            if returncode != 0:
                broken.append(runner)
    if broken:
        print("== unit: runners that failed or did not report: " + ", ".join(broken))
    print(f"unit: {passed} passed, {failed} failed")
    return 1 if broken else 0


if __name__ == "__main__":
    sys.exit(main())
