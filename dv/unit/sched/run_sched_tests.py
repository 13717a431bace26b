#!/usr/bin/env python3
"""Build bfy_sched in Verilator and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "sched"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402
FILE_LIST = ROOT / "rtl" / "bfy_sched.f"
SEED = 20261
TESTS = [
    "test_r1_row_hit_not_blocked",
    "test_faw_four_requestors",
    "test_turnaround_same_group",
    "test_blocked_oldest_younger_act_pre",
    "test_ties_same_entry_clock",
    "test_init_and_reseq",
    "test_refresh_closed_write_waits",
    "test_random_jedec",
    "test_random_cl22",
    "test_random_short",
    "test_random_short_model_refresh",
    "test_row_command_in_due_cycle",
    "test_no_row_command_from_due_cycle",
    "test_due_meets_entry",
    "test_back_to_back_writes",
    "test_acts_entering_for_due_cycle",
    "test_queued_refresh_waits_rfc",
    "test_row_hit_stream_across_refresh",
    "test_wtr_l_across_other_group_write",
    "test_pre_at_entry_phase",
]

def sources():
    lines = FILE_LIST.read_text(encoding="utf-8").splitlines()
    return [ROOT / line.strip() for line in lines if line.strip() and not line.startswith("#")]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=BUILD, help="folder for the compiled model")
    build = parser.parse_args().build_dir.resolve()
    tally = known_issues.open_tally("sched")
    if tally is None:
        return 1

    files = sources()
    missing = [str(path.relative_to(ROOT)) for path in files if not path.exists()]
    for module in ("env/dfi_checker.py", "model/bfy_model.py"):
        if not (ROOT / "dv" / module).exists():
            missing.append("dv/" + module)
    if missing:
        print("sched: missing " + ", ".join(missing), flush=True)
        print(f"0 passed, {len(TESTS)} failed")
        return 1

    runner = get_runner("verilator")
    print("sched: building bfy_sched with assertions", flush=True)
    runner.build(
        sources=files,
        hdl_toplevel="bfy_sched",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-O2"],
        always=True,
        log_file=build / "build.log",
    )

    for test in TESTS:
        print(f"sched: running {test}", flush=True)
        results = build / f"{test}.xml"
        if results.exists():
            results.unlink()
        try:
            runner.test(
                test_module="test_sched",
                hdl_toplevel="bfy_sched",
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
            print(f"sched: {test} ended the simulator: {error}", flush=True)
        total, fails = get_results(results) if results.exists() else (0, 1)
        if total != 1:
            print(f"sched: {test} reported {total} results", flush=True)
            fails = 1
        tally.record(test, not fails)

    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
