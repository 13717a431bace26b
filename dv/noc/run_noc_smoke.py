#!/usr/bin/env python3
# NoC top-level smoke test runner

import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = ROOT / "build" / "noc_top"
SEED = 1

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

# The runner hands its own module path to the simulator, so the test
# folder goes there.
TESTS = HERE / "tests"
sys.path.insert(0, str(TESTS))
EXPECTED_TESTS = (TESTS / "test_noc_smoke.py").read_text().count("@cocotb.test()")


def file_list(name):
    """Sources of a file list, one path per line relative to the repository root."""
    lines = (ROOT / "rtl" / name).read_text().splitlines()
    return [ROOT / line.strip() for line in lines if line.strip() and not line.startswith("#")]


def main():
    # Keep the C++ build to two jobs beside other work on the machine, and
    # compile without optimization. The test runs a few thousand cycles, and
    # the model of the full mesh takes far longer to compile at -Os.
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_GLOBAL=-O0"
    tally = known_issues.open_tally("noc_smoke")
    if tally is None:
        return 1
    sources = file_list("bfy_noc.f") + file_list("bfy_noc_sva.f") + [HERE / "tb" / "bfy_noc_tb.sv"]
    missing = [str(path) for path in sources if not path.exists()]
    if missing:
        tally.broken(f"missing sources: {', '.join(missing)}")
        return tally.finish()

    runner = get_runner("verilator")
    print(f"building {len(sources)} sources into {BUILD}", flush=True)
    try:
        runner.build(
            sources=sources,
            hdl_toplevel="bfy_noc_tb",
            build_dir=BUILD,
            build_args=[str(ROOT / "rtl" / "lint" / "bfy_lint.vlt"),
                        str(ROOT / "rtl" / "lint" / "bfy_noc_lint.vlt"),
                        "--assert", "--x-assign", "unique", "--x-initial", "unique",
                        "-Wno-SYNCASYNCNET", "-Wno-UNUSEDPARAM", "--build-jobs", "2"],
            timescale=("1ns", "1ps"),
            always=True,
        )
    except (RuntimeError, SystemExit) as error:
        tally.broken(f"build failed: {error}")
        return tally.finish()

    results = BUILD / "results.xml"
    if results.exists():
        results.unlink()
    print(f"running test_noc_smoke, seed {SEED}", flush=True)
    try:
        runner.test(
            test_module="test_noc_smoke",
            hdl_toplevel="bfy_noc_tb",
            build_dir=BUILD,
            test_dir=BUILD,
            seed=SEED,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
            results_xml=results,
        )
    except (RuntimeError, SystemExit) as error:
        print(f"simulator ended with an error: {error}", flush=True)
    cases = known_issues.read_results(results)
    for test, passed in cases:
        tally.record(test, passed)
    if EXPECTED_TESTS - len(cases) > 0:
        tally.broken(f"{EXPECTED_TESTS - len(cases)} tests have no result")
    if tally.passed == 0:
        tally.broken("no test ran")
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
