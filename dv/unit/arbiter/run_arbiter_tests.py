#!/usr/bin/env python3
"""Build the arbiter harness in Verilator and run its cocotb tests.

The product size (8 requestors, 4 bank groups) runs every test. The proof
size (2 requestors, 2 bank groups) runs the random tests only, because the
directed cases name requestors and banks that exist only at product size.
"""

import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "arb"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

SOURCES = [
    ROOT / "rtl/common/bfy_pkg.sv",
    ROOT / "rtl/sched/bfy_arb_gap_timer.sv",
    ROOT / "rtl/sched/bfy_rank_timer.sv",
    ROOT / "rtl/sched/bfy_arbiter.sv",
    ROOT / "rtl/sva/bfy_arbiter_sva.sv",
    ROOT / "rtl/sva/bfy_rank_timer_sva.sv",
    HERE / "bfy_arbiter_harness.sv",
]

RANDOM_TESTS = [
    "random_reset_timing",
    "random_short_timing",
    "random_long_timing",
    "random_skewed_timing",
]

BUILDS = [
    ("product", 8, 4, None),
    ("proof", 2, 2, RANDOM_TESTS),
]


def run_build(name, num_req, num_bg, testcases):
    build_dir = BUILD / name
    runner = get_runner("verilator")
    print(f"arbiter: building {name} size, {num_req} requestors, {num_bg} bank groups",
          flush=True)
    runner.build(
        sources=SOURCES,
        hdl_toplevel="bfy_arbiter_harness",
        build_dir=build_dir,
        parameters={"NUM_REQ_P": num_req, "NUM_BG_P": num_bg},
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"],
        always=True,
    )
    print(f"arbiter: running {name} size tests", flush=True)
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            test_module="test_arbiter",
            hdl_toplevel="bfy_arbiter_harness",
            build_dir=build_dir,
            test_dir=HERE,
            testcase=testcases,
            results_xml=str(results),
            extra_env={"PYTHONPATH": str(HERE), "ARB_NUM_REQ": str(num_req),
                       "ARB_NUM_BG": str(num_bg)},
        )
    except (RuntimeError, SystemExit) as error:
        # A simulator that stops with an error exits through here; the results file says what ran.
        print(f"arbiter: {name} size simulator ended with {error!r}", flush=True)
    return known_issues.read_results(results)


def main() -> int:
    tally = known_issues.open_tally("arbiter")
    if tally is None:
        return 1
    missing = [str(path) for path in SOURCES if not path.exists()]
    if missing:
        tally.broken("missing sources " + ", ".join(missing))
        return tally.finish()
    for name, num_req, num_bg, testcases in BUILDS:
        try:
            cases = run_build(name, num_req, num_bg, testcases)
        except Exception as error:  # a build or simulator crash counts as a failure
            tally.broken(f"{name} size did not run: {error}")
            continue
        if not cases:
            tally.broken(f"{name} size reported no test")
        for test, passed in cases:
            tally.record(f"{name}.{test}", passed)
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
