#!/usr/bin/env python3
"""Build the refresh engine harness on Verilator and run its tests on fixed seeds."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "refresh"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402
TOP = "bfy_refresh_harness"
SOURCES = [
    ROOT / "rtl" / "common" / "bfy_pkg.sv",
    ROOT / "rtl" / "sched" / "bfy_refresh.sv",
    ROOT / "rtl" / "sva" / "bfy_refresh_sva.sv",
    HERE / "bfy_refresh_harness.sv",
]
LINT_CONFIG = ROOT / "rtl" / "lint" / "bfy_lint.vlt"
TESTS = [
    "test_init_sequence",
    "test_init_short_set",
    "test_init_training_dllk",
    "test_refresh_schedule",
    "test_late_ref_keeps_schedule",
    "test_drain_waits_for_pre_flags",
    "test_refresh_queued_due",
    "test_reseq_mrs",
    "test_reseq_mrs_training",
    "test_reseq_partition_only",
    "test_reseq_during_refresh",
    "test_init_rerun",
    "test_init_cancels_refresh",
    "test_nothing_due_after_reset",
    "test_queued_refresh_delay",
    "test_ref_in_due_cycle_with_one_owed",
]
# Drains that leave a refresh unserved run in a simulator of their own, so
# that an assertion stop in one of them leaves the results of the others.
SOLO_TESTS = [
    "test_refresh_due_with_two_owed",
    "test_refresh_delay_saturates",
]
SEEDS = [11, 29]


def count_results(results_xml, names=TESTS):
    """Passed and failed test names; a test missing from the file counts as failed."""
    outcome = {}
    if results_xml.exists():
        for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            outcome[case.get("name")] = not failed
    passed = [name for name in names if outcome.get(name) is True]
    failed = [name for name in names if outcome.get(name) is not True]
    return passed, failed


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD, help="folder for the compiled model")
    build = parser.parse_args().build_dir.resolve()
    tally = known_issues.open_tally("refresh")
    if tally is None:
        return 1

    runner = get_runner("verilator")
    print(f"refresh: building {TOP} into {build.name}", flush=True)
    try:
        runner.build(
            sources=SOURCES,
            hdl_toplevel=TOP,
            build_dir=build,
            build_args=[
                "-Wall",
                str(LINT_CONFIG),
                "--assert",
                "--x-assign", "unique",
                "--x-initial", "unique",
            ],
            timescale=("1ns", "1ps"),
            always=True,
        )
    except Exception as error:  # a build that cannot run is a failure
        print(f"refresh: build failed: {error}", flush=True)
        print(f"0 passed, {(len(TESTS) + len(SOLO_TESTS)) * len(SEEDS)} failed")
        return 1

    batches = [("", TESTS)] + [(f"_{name}", [name]) for name in SOLO_TESTS]
    for seed in SEEDS:
        for suffix, names in batches:
            results_xml = build / f"results_seed{seed}{suffix}.xml"
            if results_xml.exists():
                results_xml.unlink()
            print(f"refresh: running {len(names)} tests with seed {seed}", flush=True)
            try:
                runner.test(
                    test_module="test_refresh",
                    hdl_toplevel=TOP,
                    testcase=names,
                    seed=seed,
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                    extra_env={"REFRESH_SEED": str(seed), "PYTHONPATH": str(HERE)},
                    build_dir=build,
                    test_dir=build,
                    results_xml=results_xml.name,
                )
            except Exception as error:  # a crashed simulation still reports what it finished
                print(f"refresh: simulation with seed {seed} stopped: {error}", flush=True)
            good, _ = count_results(results_xml, names)
            for name in names:
                tally.record(f"seed{seed}.{name}", name in good)

    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
