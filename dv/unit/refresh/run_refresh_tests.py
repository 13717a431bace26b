#!/usr/bin/env python3
"""Build the refresh engine harness on Verilator and run its tests on fixed seeds."""

import argparse
import json
import re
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
CHECKER = ROOT / "rtl" / "sva" / "bfy_refresh_sva.sv"
SOURCES = [
    ROOT / "rtl" / "common" / "bfy_pkg.sv",
    ROOT / "rtl" / "sched" / "bfy_refresh.sv",
    CHECKER,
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
# A refresh that falls due while two earlier ones wait for their REF is a
# configuration error, which a_queue_bound reports by stopping the simulation.
# These tests drive that error to check how the engine drops the refresh, so
# they run in a second build without the checker.
UNCHECKED_TESTS = [
    "test_refresh_due_with_two_owed",
    "test_refresh_delay_saturates",
]
# This one must be stopped by a_queue_bound, in its own simulator.
STOP_TEST = "test_queue_bound_at_third_due"
STOP_ASSERTION = "u_bfy_refresh_sva.a_queue_bound"
ASSERTION_FAILED = re.compile(r"^\[(\d+)\] %Error: \S+ Assertion failed in ([\w.]+):", re.MULTILINE)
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


def build_model(runner, sources, build):
    """Compile the harness; a build that cannot run is a failure."""
    print(f"refresh: building {TOP} into {build.name}", flush=True)
    try:
        runner.build(
            sources=sources,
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
    except Exception as error:
        print(f"refresh: build into {build.name} failed: {error}", flush=True)
        return False
    return True


def run_tests(runner, build, seed, names, results_xml, log_file=None, extra_env=None):
    """Run tests in one simulator; return the error that stopped it, or None."""
    if results_xml.exists():
        results_xml.unlink()
    print(f"refresh: running {len(names)} tests with seed {seed} in {build.name}", flush=True)
    try:
        runner.test(
            test_module="test_refresh",
            hdl_toplevel=TOP,
            testcase=names,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"REFRESH_SEED": str(seed), "PYTHONPATH": str(HERE), **(extra_env or {})},
            build_dir=build,
            test_dir=build,
            results_xml=results_xml.name,
            log_file=log_file,
        )
    except Exception as error:  # a crashed simulation still reports what it finished
        print(f"refresh: simulation with seed {seed} stopped: {error}", flush=True)
        return error
    return None


def run_and_record(runner, build, seed, names, tally):
    """Run tests in one simulator and record each result under its seed."""
    results_xml = build / f"results_seed{seed}.xml"
    run_tests(runner, build, seed, names, results_xml)
    good, _ = count_results(results_xml, names)
    for name in names:
        tally.record(f"seed{seed}.{name}", name in good)


def judge_stop(log_file, expect_file, stopped, results_xml):
    """Whether a_queue_bound alone stopped the simulation, in the step the test expects."""
    if not expect_file.exists():
        return False, "the test wrote no expected stop, so it did not reach the third due cycle"
    try:
        expected = json.loads(expect_file.read_text(encoding="utf-8"))
        expected = {"cycle": int(expected["cycle"]), "step": int(expected["step"])}
    except (ValueError, KeyError, TypeError) as error:
        return False, f"the expected stop is not readable: {error}"
    log = log_file.read_text(encoding="utf-8", errors="replace") if log_file.exists() else ""
    reports = ASSERTION_FAILED.findall(log)
    unparsed = log.count("Assertion failed") - len(reports)
    seen = ", ".join(f"{scope.rsplit('.', 1)[-1]} at step {step}" for step, scope in reports) or "no assertion"
    note = f"{seen}; expected a_queue_bound at step {expected['step']} (cycle {expected['cycle']})"
    if unparsed:
        return False, f"{unparsed} assertion lines not understood; {note}"
    if stopped is None:
        return False, f"the simulator ended normally; {note}"
    passed, _ = count_results(results_xml, [STOP_TEST])
    if passed:
        return False, f"the test passed; {note}"
    if len(reports) != 1:
        return False, note
    step, scope = reports[0]
    return scope.endswith(STOP_ASSERTION) and int(step) == expected["step"], note


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD,
                        help="folder for the compiled model; the model without the checker goes "
                             "beside it, with _unchecked appended")
    build = parser.parse_args().build_dir.resolve()
    unchecked_build = build.with_name(build.name + "_unchecked")
    tally = known_issues.open_tally("refresh")
    if tally is None:
        return 1
    runner = get_runner("verilator")

    # run the tests under the checker
    if build_model(runner, SOURCES, build):
        for seed in SEEDS:
            run_and_record(runner, build, seed, TESTS, tally)

            # expect the checker to stop the configuration error
            results_xml = build / f"results_seed{seed}_{STOP_TEST}.xml"
            log_file = build / f"sim_seed{seed}_{STOP_TEST}.log"
            expect_file = build / f"expected_stop_seed{seed}.json"
            expect_file.unlink(missing_ok=True)
            stopped = run_tests(runner, build, seed, [STOP_TEST], results_xml, log_file=log_file,
                                extra_env={"QUEUE_BOUND_EXPECT": str(expect_file)})
            passed, note = judge_stop(log_file, expect_file, stopped, results_xml)
            tally.record(f"seed{seed}.{STOP_TEST}", passed, note)
    else:
        for seed in SEEDS:
            for name in TESTS + [STOP_TEST]:
                tally.record(f"seed{seed}.{name}", False, "not run, the build failed")

    # run the configuration errors on the same harness without the checker
    unchecked_sources = [source for source in SOURCES if source != CHECKER]
    if build_model(runner, unchecked_sources, unchecked_build):
        for seed in SEEDS:
            run_and_record(runner, unchecked_build, seed, UNCHECKED_TESTS, tally)
    else:
        for seed in SEEDS:
            for name in UNCHECKED_TESTS:
                tally.record(f"seed{seed}.{name}", False, "not run, the build failed")

    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
