#!/usr/bin/env python3
"""Build the requestor NI harness in Verilator and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
BUILD = ROOT / "build" / "noc_ni_req"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

RUNNER = "noc_ni_req"
TOP = "bfy_noc_ni_req_harness"
SEED = 20263
SOURCES = [
    "rtl/common/bfy_pkg.sv",
    "rtl/noc/bfy_noc_pkg.sv",
    "rtl/common/bfy_fifo.sv",
    "rtl/noc/bfy_noc_inject.sv",
    "rtl/noc/bfy_noc_eject.sv",
    "rtl/noc/bfy_noc_req_addr.sv",
    "rtl/noc/bfy_noc_req_wpack.sv",
    "rtl/noc/bfy_noc_req_rret.sv",
    "rtl/noc/bfy_noc_req_bret.sv",
    "rtl/noc/bfy_noc_ni_req.sv",
    "rtl/sva/bfy_fifo_sva.sv",
    "rtl/noc/sva/bfy_noc_req_addr_sva.sv",
    "rtl/noc/sva/bfy_noc_req_wpack_sva.sv",
    "rtl/noc/sva/bfy_noc_req_rret_sva.sv",
    "rtl/noc/sva/bfy_noc_req_bret_sva.sv",
    "rtl/noc/sva/bfy_noc_ni_req_sva.sv",
    "dv/noc/unit/ni_req/bfy_noc_ni_req_harness.sv",
]
# checkers of the inject and eject units, bound when present
OPTIONAL_SOURCES = [
    "rtl/noc/sva/bfy_noc_inject_sva.sv",
    "rtl/noc/sva/bfy_noc_eject_sva.sv",
]
TESTS = [
    "test_read_write_each_channel",
    "test_burst_types_and_sizes",
    "test_w_before_aw",
    "test_same_id_two_channels",
    "test_sixteen_outstanding",
    "test_ready_held_low",
    "test_stop_with_incomplete_write",
    "test_reset_in_traffic",
    "test_random_traffic",
    "test_random_stalls",
    "test_channel_position",
    "test_error_responses",
    "test_interleave_at_flit_boundaries",
    "test_stale_router_fields",
]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD, help="folder for the compiled model")
    parser.add_argument("tests", nargs="*", help="tests to run, all when none is named")
    args = parser.parse_args()
    build = args.build_dir.resolve()
    tally = known_issues.open_tally(RUNNER)
    if tally is None:
        return 1

    tests = args.tests or TESTS
    files = [ROOT / name for name in SOURCES]
    files += [ROOT / name for name in OPTIONAL_SOURCES if (ROOT / name).exists()]
    missing = [str(path.relative_to(ROOT)) for path in files if not path.exists()]
    if not (ROOT / "dv" / "env" / "address.py").exists():
        missing.append("dv/env/address.py")
    if missing:
        print(f"{RUNNER}: missing " + ", ".join(missing), flush=True)
        print(f"0 passed, {len(tests)} failed")
        return 1

    runner = get_runner("verilator")
    print(f"{RUNNER}: building {TOP} with assertions", flush=True)
    try:
        runner.build(
            sources=files,
            hdl_toplevel=TOP,
            build_dir=build,
            build_args=["--assert", "-Wno-fatal", "-O2", "-j", "2"],
            always=True,
            log_file=build / "build.log",
        )
    except Exception as error:  # a build error fails every test
        print(f"{RUNNER}: build failed: {error}", flush=True)
        print(f"0 passed, {len(tests)} failed")
        return 1

    for test in tests:
        print(f"{RUNNER}: running {test}", flush=True)
        results = build / f"{test}.xml"
        if results.exists():
            results.unlink()
        try:
            runner.test(
                test_module="test_ni_req",
                hdl_toplevel=TOP,
                build_dir=build,
                test_dir=HERE,
                testcase=test,
                seed=SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                results_xml=str(results),
                extra_env={"PYTHONPATH": f"{HERE}:{ROOT / 'dv'}"},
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
