#!/usr/bin/env python3
"""Build and run the data path and latency monitor unit tests on Verilator."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "datapath"

COMMON = [
    ROOT / "rtl/common/bfy_pkg.sv",
    ROOT / "rtl/common/bfy_fifo.sv",
    ROOT / "rtl/sva/bfy_fifo_sva.sv",
]

# toplevel, its sources, test module, Verilator seed
BENCHES = [
    ("bfy_wdata_path", ["rtl/datapath/bfy_wdata_path.sv", "rtl/sva/bfy_wdata_path_sva.sv"], "test_wdata_path", 11),
    ("bfy_rdata_path", ["rtl/datapath/bfy_rdata_path.sv", "rtl/sva/bfy_rdata_path_sva.sv"], "test_rdata_path", 12),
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
    except Exception as error:  # failing tests or a simulator stop land here
        print(f"[datapath] {top}: simulator reported {error}", flush=True)
    return results


def count_results(results):
    """Passed and failed test names from a results file; a missing file is a failure."""
    if not results.exists():
        return [], [f"{results.name}: no results written"]
    passed = []
    failed = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(name)
        else:
            passed.append(name)
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bench", choices=[bench[0] for bench in BENCHES], action="append")
    parser.add_argument("--testcase", action="append")
    args = parser.parse_args()

    all_passed = []
    all_failed = []
    expected = {"test_wdata_path": 6, "test_rdata_path": 6, "test_lat_mon": 5}
    for top, sources, module, seed in BENCHES:
        if args.bench and top not in args.bench:
            continue
        try:
            results = run_bench(top, sources, module, seed, args.testcase)
        except Exception as error:  # a crashed build or simulator is a failure
            print(f"[datapath] {top}: {error}", flush=True)
            all_failed.append(f"{module}: build or simulation crashed")
            continue
        passed, failed = count_results(results)
        if not args.testcase and len(passed) + len(failed) < expected[module]:
            failed.append(f"{module}: only {len(passed) + len(failed)} of {expected[module]} tests reported")
        for name in passed:
            print(f"[datapath] PASS {name}", flush=True)
        for name in failed:
            print(f"[datapath] FAIL {name}", flush=True)
        all_passed += passed
        all_failed += failed

    print(f"{len(all_passed)} passed, {len(all_failed)} failed", flush=True)
    return 1 if all_failed or not all_passed else 0


if __name__ == "__main__":
    sys.exit(main())
