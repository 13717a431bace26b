#!/usr/bin/env python3
"""Build the arbiter harness in Verilator and run its cocotb tests."""

import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "arb"

SOURCES = [
    ROOT / "rtl/common/bfy_pkg.sv",
    ROOT / "rtl/sched/bfy_arb_gap_timer.sv",
    ROOT / "rtl/sched/bfy_rank_timer.sv",
    ROOT / "rtl/sched/bfy_arbiter.sv",
    ROOT / "rtl/sva/bfy_arbiter_sva.sv",
    ROOT / "rtl/sva/bfy_rank_timer_sva.sv",
    HERE / "bfy_arbiter_harness.sv",
]


def main() -> int:
    missing = [str(path) for path in SOURCES if not path.exists()]
    if missing:
        print("arbiter: missing sources " + ", ".join(missing), flush=True)
        print("0 passed, 1 failed")
        return 1
    runner = get_runner("verilator")
    print("arbiter: building harness with assertions", flush=True)
    runner.build(
        sources=SOURCES,
        hdl_toplevel="bfy_arbiter_harness",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"],
        always=True,
    )
    print("arbiter: running tests", flush=True)
    results = runner.test(
        test_module="test_arbiter",
        hdl_toplevel="bfy_arbiter_harness",
        build_dir=BUILD,
        test_dir=HERE,
        results_xml=str(BUILD / "results.xml"),
        extra_env={"PYTHONPATH": str(HERE)},
    )
    total, failed = get_results(results)
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
