#!/usr/bin/env python3
"""Build bfy_noc_router in Verilator and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
BUILD = ROOT / "build" / "noc_router"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

SOURCES = [
    ROOT / "rtl/common/bfy_pkg.sv",
    ROOT / "rtl/noc/bfy_noc_pkg.sv",
    ROOT / "rtl/noc/bfy_noc_router.sv",
    ROOT / "rtl/noc/sva/bfy_noc_router_sva.sv",
]
SEED = 20264
TESTS = [
    "test_every_input_to_every_output",
    "test_full_permutations",
    "test_collision_lowest_input_wins",
    "test_collision_lowest_output_reported",
    "test_random_traffic",
    "test_reset_mid_traffic",
    "test_flit_width",
]

# a centre router of the memory row and a corner router
POSITIONS = [("centre", 1, 1), ("corner", 3, 2)]


def run_position(build_root, tally, name, x, y):
    build = build_root / name
    runner = get_runner("verilator")
    print(f"noc_router: building the {name} router ({x}, {y}) with assertions", flush=True)
    runner.build(
        sources=SOURCES,
        hdl_toplevel="bfy_noc_router",
        build_dir=build,
        parameters={"X_P": x, "Y_P": y},
        build_args=["--assert", "-Wno-fatal", "-O2"],
        always=True,
        log_file=build / "build.log",
    )
    for test in TESTS:
        print(f"noc_router: running {name}.{test}", flush=True)
        results = build / f"{test}.xml"
        if results.exists():
            results.unlink()
        try:
            runner.test(
                test_module="test_router",
                hdl_toplevel="bfy_noc_router",
                build_dir=build,
                test_dir=HERE,
                testcase=test,
                seed=SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                results_xml=str(results),
                extra_env={"PYTHONPATH": str(HERE), "ROUTER_X": str(x), "ROUTER_Y": str(y)},
            )
        except (RuntimeError, SystemExit) as error:
            # An assertion stops the simulator, which the runner reports this way.
            print(f"noc_router: {name}.{test} ended the simulator: {error!r}", flush=True)
        cases = known_issues.read_results(results)
        if len(cases) != 1:
            print(f"noc_router: {name}.{test} reported {len(cases)} results", flush=True)
            tally.record(f"{name}.{test}", False)
            continue
        tally.record(f"{name}.{test}", cases[0][1])


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD, help="folder for the compiled models")
    build_root = parser.parse_args().build_dir.resolve()
    tally = known_issues.open_tally("noc_router")
    if tally is None:
        return 1

    missing = [str(path.relative_to(ROOT)) for path in SOURCES if not path.exists()]
    if missing:
        tally.broken("missing " + ", ".join(missing))
        return tally.finish()

    for name, x, y in POSITIONS:
        try:
            run_position(build_root, tally, name, x, y)
        except Exception as error:  # a build or simulator crash counts as a failure
            tally.broken(f"{name} router did not run: {error}")
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
