#!/usr/bin/env python3
# APB bridge unit test runner

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "apb"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

SOURCES = [
    "rtl/common/bfy_pkg.sv",
    "rtl/common/bfy_sync.sv",
    "rtl/common/bfy_reset_sync.sv",
    "rtl/regs/bfy_apb_bridge.sv",
    "rtl/regs/bfy_regs.sv",
    "rtl/sva/bfy_sync_sva.sv",
    "rtl/sva/bfy_reset_sync_sva.sv",
    "rtl/sva/bfy_apb_bridge_sva.sv",
    "rtl/sva/bfy_regs_sva.sv",
    "dv/unit/apb/bfy_apb_tb.sv",
]

EXPECTED_TESTS = (HERE / "test_apb.py").read_text().count("@cocotb.test()")

# APB clock against the 2727 ps core clock: slower, then faster
RUNS = [
    ("pclk_slow", 10006, 1),
    ("pclk_fast", 1998, 2),
]


def main():
    tally = known_issues.open_tally("apb")
    if tally is None:
        return 1
    runner = get_runner("verilator")
    print(f"building {len(SOURCES)} sources into {BUILD}", flush=True)
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="bfy_apb_tb",
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-SYNCASYNCNET", "-Wno-UNUSEDPARAM"],
        timescale=("1ns", "1ps"),
        always=True,
    )

    for name, pclk_ps, seed in RUNS:
        print(f"running {name}: pclk {pclk_ps} ps, seed {seed}", flush=True)
        results = BUILD / f"results_{name}.xml"
        if results.exists():
            results.unlink()
        try:
            run_suite(runner, results, pclk_ps, seed)
        except (RuntimeError, SystemExit) as error:
            print(f"{name}: simulator ended with an error: {error}", flush=True)
        cases = known_issues.read_results(results)
        for test, passed in cases:
            tally.record(f"{name}.{test}", passed)
        missing = EXPECTED_TESTS - len(cases)
        if missing > 0:
            tally.broken(f"{name}: {missing} tests have no result")

    if tally.passed == 0:
        tally.broken("no test ran")
    return tally.finish()


def run_suite(runner, results, pclk_ps, seed):
    runner.test(
        test_module="test_apb",
        hdl_toplevel="bfy_apb_tb",
        build_dir=BUILD,
        test_dir=BUILD,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"APB_PCLK_PS": str(pclk_ps),
                   "PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])},
        results_xml=results,
    )


if __name__ == "__main__":
    sys.exit(main())
