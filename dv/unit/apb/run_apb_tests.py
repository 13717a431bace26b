#!/usr/bin/env python3
# APB bridge unit test runner

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "apb"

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


def count_results(xml_file):
    """Return (passed, failed) from a cocotb results file."""
    if not xml_file.exists():
        print(f"missing results file {xml_file}", flush=True)
        return 0, 1
    passed = failed = 0
    for case in ElementTree.parse(xml_file).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            print(f"  FAIL {case.get('name')}", flush=True)
        elif case.find("skipped") is not None:
            failed += 1
            print(f"  SKIPPED counts as failed: {case.get('name')}", flush=True)
        else:
            passed += 1
            print(f"  pass {case.get('name')}", flush=True)
    return passed, failed


def main():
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

    total_passed = total_failed = 0
    for name, pclk_ps, seed in RUNS:
        print(f"running {name}: pclk {pclk_ps} ps, seed {seed}", flush=True)
        results = BUILD / f"results_{name}.xml"
        if results.exists():
            results.unlink()
        try:
            run_suite(runner, results, pclk_ps, seed)
        except (RuntimeError, SystemExit) as error:
            print(f"{name}: simulator ended with an error: {error}", flush=True)
        passed, failed = count_results(results)
        missing = EXPECTED_TESTS - passed - failed
        if missing > 0:
            print(f"{name}: {missing} tests have no result, counted as failed", flush=True)
            failed += missing
        print(f"{name}: {passed} passed, {failed} failed", flush=True)
        total_passed += passed
        total_failed += failed

    if total_passed == 0:
        total_failed += 1
        print("no test ran", flush=True)
    print(f"{total_passed} passed, {total_failed} failed", flush=True)
    return 1 if total_failed else 0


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
