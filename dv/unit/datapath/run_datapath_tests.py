#!/usr/bin/env python3
"""Build and run the data path and latency monitor unit tests on Verilator."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "datapath"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

COMMON = [
    ROOT / "rtl/common/bfy_pkg.sv",
    ROOT / "rtl/common/bfy_fifo.sv",
    ROOT / "rtl/sva/bfy_fifo_sva.sv",
]

# toplevel, its sources, test module, Verilator seed
BENCHES = [
    ("bfy_wdata_path", ["rtl/datapath/bfy_wdata_path.sv", "rtl/sva/bfy_wdata_path_sva.sv",
                        "rtl/sva/bfy_column_spacing_sva.sv"], "test_wdata_path", 11),
    ("bfy_rdata_path", ["rtl/datapath/bfy_rdata_path.sv", "rtl/sva/bfy_rdata_path_sva.sv",
                        "rtl/sva/bfy_column_spacing_sva.sv"], "test_rdata_path", 12),
    ("bfy_lat_mon", ["rtl/mon/bfy_lat_mon.sv", "rtl/sva/bfy_lat_mon_sva.sv"], "test_lat_mon", 13),
]

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
]


def run_bench(top, sources, module, seed, testcase):
    print(f"[datapath] building {top}", flush=True)
    runner = get_runner("verilator")
    build_dir = BUILD / top
    runner.build(
        sources=COMMON + [ROOT / path for path in sources],
        hdl_toplevel=top,
        build_dir=build_dir,
        build_args=BUILD_ARGS,
        timescale=("1ns", "1ps"),
        always=True,
    )
    print(f"[datapath] running {module} on {top}", flush=True)
    results = build_dir / f"results_{module}.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=top,
            build_dir=build_dir,
            test_dir=HERE,
            results_xml=str(results),
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            testcase=testcase,
        )
    except (Exception, SystemExit) as error:  # failing tests or a simulator stop land here
        print(f"[datapath] {top}: simulator reported {error!r}", flush=True)
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bench", choices=[bench[0] for bench in BENCHES], action="append")
    parser.add_argument("--testcase", action="append")
    args = parser.parse_args()
    tally = known_issues.open_tally("datapath")
    if tally is None:
        return 1

    expected = {"test_wdata_path": 9, "test_rdata_path": 6, "test_lat_mon": 9}
    for top, sources, module, seed in BENCHES:
        if args.bench and top not in args.bench:
            continue
        try:
            results = run_bench(top, sources, module, seed, args.testcase)
        except Exception as error:  # a crashed build or simulator is a failure
            print(f"[datapath] {top}: {error}", flush=True)
            tally.broken(f"{module}: build or simulation crashed")
            continue
        cases = known_issues.read_results(results)
        if not results.exists():
            tally.broken(f"{module}: no results written")
        elif not args.testcase and len(cases) < expected[module]:
            tally.broken(f"{module}: only {len(cases)} of {expected[module]} tests reported")
        for name, passed in cases:
            tally.record(f"{module}.{name}", passed)

    if tally.passed == 0:
        tally.broken("no test passed")
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
