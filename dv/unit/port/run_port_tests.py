#!/usr/bin/env python3
"""Build bfy_axi_port on Verilator and run its cocotb unit tests."""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
BUILD = ROOT / "build" / "port"

SOURCES = [
    "rtl/common/bfy_pkg.sv",
    "rtl/common/bfy_fifo.sv",
    "rtl/common/bfy_ram_1r1w.sv",
    "rtl/port/bfy_port_burst_info.sv",
    "rtl/port/bfy_port_beat_walk.sv",
    "rtl/port/bfy_port_rd_front.sv",
    "rtl/port/bfy_port_rd_back.sv",
    "rtl/port/bfy_port_wr_front.sv",
    "rtl/port/bfy_port_wr_resp.sv",
    "rtl/port/bfy_port_stream.sv",
    "rtl/port/bfy_addr_map.sv",
    "rtl/port/bfy_axi_port.sv",
    "rtl/sva/bfy_fifo_sva.sv",
    "rtl/sva/bfy_ram_1r1w_sva.sv",
    "rtl/sva/bfy_axi_port_sva.sv",
    "rtl/sva/bfy_port_rd_back_sva.sv",
    "rtl/sva/bfy_port_wr_front_sva.sv",
    "rtl/sva/bfy_port_stream_sva.sv",
    "rtl/sva/bfy_addr_map_sva.sv",
    "dv/unit/port/tb_bfy_axi_port.sv",
]

# test name: seed
TESTS = {
    "test_incr_traffic": 11,
    "test_stream_timing": 12,
    "test_long_bursts": 13,
    "test_wrap_bursts": 14,
    "test_error_responses": 15,
    "test_forbidden_bursts": 16,
    "test_write_first_tie": 17,
    "test_rready_held_low": 18,
    "test_outstanding_limits": 19,
    "test_read_error_lines": 20,
    "test_copy_engine_drain": 21,
    "test_reset_mid_traffic": 22,
}

# Tests that fail today and stay in the suite, with the reason. They are
# reported but do not fail the run.
KNOWN_ISSUES = {}


def build(runner):
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="tb_bfy_axi_port",
        build_dir=BUILD,
        parameters={"REQ_INDEX": 3},
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            str(ROOT / "rtl" / "lint" / "bfy_lint.vlt"),
        ],
        always=True,
    )


def run_one(runner, name, seed):
    """Run one test and return (total, failures), a crash counting as one failure."""
    try:
        results = runner.test(
            hdl_toplevel="tb_bfy_axi_port",
            test_module="test_port",
            testcase=name,
            test_dir=HERE,
            build_dir=BUILD,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            results_xml=str(BUILD / f"{name}.xml"),
            extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
        )
        return get_results(results)
    except (RuntimeError, OSError, RecursionError) as error:
        print(f"port: {name} crashed: {error}", flush=True)
        return 1, 1


def main() -> int:
    selected = sys.argv[1:] or list(TESTS)
    unknown = [name for name in selected if name not in TESTS]
    if unknown:
        print(f"port: unknown tests {unknown}", flush=True)
        print(f"0 passed, {len(selected)} failed, 0 known issues")
        return 1
    runner = get_runner("verilator")
    print(f"port: building into {BUILD}", flush=True)
    try:
        build(runner)
    except (RuntimeError, OSError) as error:
        print(f"port: build failed: {error}", flush=True)
        print(f"0 passed, {len(selected)} failed, 0 known issues")
        return 1

    passed = 0
    failed = 0
    known = 0
    for name in selected:
        seed = TESTS[name]
        print(f"port: running {name} with seed {seed}", flush=True)
        total, fails = run_one(runner, name, seed)
        if total != 1:
            print(f"port: {name} did not report exactly one result", flush=True)
            failed += 1
        elif fails == 0:
            print(f"port: {name} passed", flush=True)
            passed += 1
        elif name in KNOWN_ISSUES:
            print(f"port: {name} failed, known issue: {KNOWN_ISSUES[name]}", flush=True)
            known += 1
        else:
            print(f"port: {name} FAILED", flush=True)
            failed += 1
    print(f"{passed} passed, {failed} failed, {known} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
