#!/usr/bin/env python3
"""Build bfy_noc_inject in Verilator for a requestor and a memory node and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
BUILD = ROOT / "build" / "noc_inject"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

RUNNER = "noc_inject"
SEED = 20265
SOURCES = [
    "rtl/noc/bfy_noc_pkg.sv",
    "rtl/noc/bfy_noc_inject.sv",
    "rtl/noc/sva/bfy_noc_inject_sva.sv",
]
TESTS = [
    "test_spread_schedule",
    "test_uneven_restarts",
    "test_restart_in_traffic",
    "test_credit_wait",
    "test_violation_low_bound",
    "test_reset_mid_traffic",
    "test_short_periods",
    "test_credit_only",
]

# requestor q1 at node 1 and the memory NI of channel 2 at node 6
BUILDS = [
    ("req", {"NODE_P": 1, "CONN_P": 4, "SUBS_P": 3, "RSUBS_P": 2}),
    ("mem", {"NODE_P": 6, "CONN_P": 8, "SUBS_P": 2, "RSUBS_P": 3}),
]


def run_build(build_root, tally, name, parameters, tests):
    build = build_root / name
    runner = get_runner("verilator")
    print(f"{RUNNER}: building the {name} node (node {parameters['NODE_P']}) with assertions", flush=True)
    try:
        runner.build(
            sources=[ROOT / path for path in SOURCES],
            hdl_toplevel="bfy_noc_inject",
            build_dir=build,
            parameters=parameters,
            build_args=["--assert", "-Wno-fatal", "-O2"],
            always=True,
            log_file=build / "build.log",
        )
    except Exception as error:  # noqa: BLE001 - any build failure fails every test
        print(f"{RUNNER}: {name} build failed: {error}", flush=True)
        for test in tests:
            tally.record(f"{name}.{test}", False, "not built")
        return

    for test in tests:
        print(f"{RUNNER}: running {name}.{test}", flush=True)
        results = build / f"{test}.xml"
        if results.exists():
            results.unlink()
        try:
            runner.test(
                test_module="test_inject",
                hdl_toplevel="bfy_noc_inject",
                build_dir=build,
                test_dir=HERE,
                testcase=test,
                seed=SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                results_xml=str(results),
                extra_env={"PYTHONPATH": str(HERE), "INJECT_KIND": name,
                           "INJECT_NODE": str(parameters["NODE_P"])},
            )
        except RuntimeError as error:
            # An assertion stops the simulator, which the runner reports this way.
            print(f"{RUNNER}: {name}.{test} ended the simulator: {error}", flush=True)
        total, fails = get_results(results) if results.exists() else (0, 1)
        if total != 1:
            print(f"{RUNNER}: {name}.{test} reported {total} results", flush=True)
            fails = 1
        tally.record(f"{name}.{test}", not fails)


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD, help="folder for the compiled models")
    parser.add_argument("tests", nargs="*", help="tests to run, all when none is named")
    arguments = parser.parse_args()
    build_root = arguments.build_dir.resolve()
    tests = arguments.tests or TESTS
    tally = known_issues.open_tally(RUNNER)
    if tally is None:
        return 1

    missing = [path for path in SOURCES if not (ROOT / path).exists()]
    if missing:
        print(f"{RUNNER}: missing " + ", ".join(missing), flush=True)
        for name, _ in BUILDS:
            for test in tests:
                tally.record(f"{name}.{test}", False, "not built")
        return tally.finish()

    for name, parameters in BUILDS:
        run_build(build_root, tally, name, parameters, tests)
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
