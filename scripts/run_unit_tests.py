#!/usr/bin/env python3
"""Run every unit testbench runner and the register header check."""

import argparse
import importlib.util
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

RUNNERS = [
    "dv/unit/sched/run_sched_tests.py",
    "dv/unit/arbiter/run_arbiter_tests.py",
    "dv/unit/refresh/run_refresh_tests.py",
    "dv/unit/port/run_port_tests.py",
    "dv/unit/datapath/run_datapath_tests.py",
    "dv/unit/apb/run_apb_tests.py",
    "dv/unit/regs_header/run_header_check.py",
    "dv/noc/unit/router/run_router_tests.py",
    "dv/noc/unit/inject/run_inject_tests.py",
    "dv/noc/unit/ni_req/run_ni_req_tests.py",
    "dv/noc/unit/ni_mem/run_ni_mem_tests.py",
    "dv/noc/unit/regs_header/run_header_check.py",
]


def coverage_names() -> dict[str, str]:
    """Runner names of the coverage script by runner path, for the runners that build RTL"""
    spec = importlib.util.spec_from_file_location("rtl_coverage", ROOT / "scripts" / "coverage.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return {path: name for name, path in module.RUNNERS.items()}


def run_runner(runner: str, coverage_dir: Path | None, names: dict[str, str]) -> tuple[str, int, str]:
    path = ROOT / runner
    if not path.exists():
        return runner, -1, f"== unit: {runner} is missing\n"
    command = [sys.executable, str(path)]

    # Build with coverage through the coverage script, so that make coverage can use the data.
    if coverage_dir and runner in names:
        command = [sys.executable, str(ROOT / "scripts" / "coverage.py"), "--runner", names[runner],
                   "--build-dir", str(coverage_dir)]
    result = subprocess.run(command, cwd=ROOT, text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    return runner, result.returncode, result.stdout


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--coverage-dir", type=Path, default=None,
                        help="build the RTL runners with coverage and keep their data here for make coverage")
    args = parser.parse_args()
    coverage_dir = args.coverage_dir.resolve() if args.coverage_dir else None

    names = coverage_names()
    passed = 0
    failed = 0
    broken = []
    jobs = max(1, min(len(RUNNERS), known_issues.cpu_count() // 2))
    mode = f", with coverage into {os.path.relpath(coverage_dir, ROOT)}" if coverage_dir else ""
    print(f"== unit: {len(RUNNERS)} runners, {jobs} at a time{mode}", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for runner, returncode, output in pool.map(lambda name: run_runner(name, coverage_dir, names), RUNNERS):
            print(f"== unit: {runner}", flush=True)
            print(output, end="", flush=True)
            counts = known_issues.last_summary(output)
            if counts is None:
                print(f"== unit: {runner} printed no summary line", flush=True)
                broken.append(runner)
                continue
            passed += counts[0]
            failed += counts[1]
            if returncode != 0:
                broken.append(runner)
    if broken:
        print("== unit: runners that failed or did not report: " + ", ".join(broken))
    print("unit: " + known_issues.summary_line(passed, failed))
    return 1 if broken else 0


if __name__ == "__main__":
    sys.exit(main())
