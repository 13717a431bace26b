#!/usr/bin/env python3
"""Build the memory NI harness in Verilator and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
BUILD = ROOT / "build" / "noc_ni_mem"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

RUNNER = "noc_ni_mem"
SEED = 20263
SOURCES = [
    "rtl/noc/bfy_noc_pkg.sv",
    "rtl/common/bfy_fifo.sv",
    "rtl/noc/bfy_noc_inject.sv",
    "rtl/noc/bfy_noc_eject.sv",
    "rtl/noc/bfy_noc_mem_rpack.sv",
    "rtl/noc/bfy_noc_mem_conn.sv",
    "rtl/noc/bfy_noc_ni_mem.sv",
    "rtl/sva/bfy_fifo_sva.sv",
    "rtl/noc/sva/bfy_noc_mem_rpack_sva.sv",
    "rtl/noc/sva/bfy_noc_mem_conn_sva.sv",
    "rtl/noc/sva/bfy_noc_ni_mem_sva.sv",
    "dv/noc/unit/ni_mem/bfy_noc_ni_mem_harness.sv",
]
TESTS = [
    "test_every_connection",
    "test_burst_lengths",
    "test_w_before_aw",
    "test_held_master_isolation",
    "test_slow_requestor_ports",
    "test_error_responses",
    "test_reset_in_traffic",
    "test_random_traffic",
    "test_rid_change_closes_flit",
]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD, help="folder for the compiled model")
    parser.add_argument("tests", nargs="*", help="tests to run, all when none is named")
    arguments = parser.parse_args()
    build = arguments.build_dir.resolve()
    tests = arguments.tests or TESTS
    tally = known_issues.open_tally(RUNNER)
    if tally is None:
        return 1

    missing = [path for path in SOURCES if not (ROOT / path).exists()]
    if missing:
        print(f"{RUNNER}: missing " + ", ".join(missing), flush=True)
        for test in tests:
            tally.record(test, False, "not built")
        return tally.finish()

    runner = get_runner("verilator")
    print(f"{RUNNER}: building bfy_noc_ni_mem with its inject and eject units and assertions",
          flush=True)
    try:
        runner.build(
            sources=[ROOT / path for path in SOURCES],
            hdl_toplevel="bfy_noc_ni_mem_harness",
            build_dir=build,
            build_args=["--assert", "-Wno-fatal", "-O2"],
            always=True,
            log_file=build / "build.log",
        )
    except Exception as error:  # noqa: BLE001 - any build failure fails every test
        print(f"{RUNNER}: build failed: {error}", flush=True)
        for test in tests:
            tally.record(test, False, "not built")
        return tally.finish()

    for test in tests:
        print(f"{RUNNER}: running {test}", flush=True)
        results = build / f"{test}.xml"
        if results.exists():
            results.unlink()
        try:
            runner.test(
                test_module="test_ni_mem",
                hdl_toplevel="bfy_noc_ni_mem_harness",
                build_dir=build,
                test_dir=HERE,
                testcase=test,
                seed=SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                results_xml=str(results),
                extra_env={"PYTHONPATH": str(HERE)},
            )
        except RuntimeError as error:
            # An assertion stops the simulator, which the runner reports this way.
            print(f"{RUNNER}: {test} ended the simulator: {error}", flush=True)
        total, fails = get_results(results) if results.exists() else (0, 1)
        if total != 1:
            print(f"{RUNNER}: {test} reported {total} results", flush=True)
            fails = 1
        tally.record(test, not fails)

    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
