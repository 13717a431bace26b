#!/usr/bin/env python3
"""Build bfy_axi_port on Verilator and run its cocotb unit tests."""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
BUILD = ROOT / "build" / "port"

sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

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
    "test_write_then_read_same_line": 23,
    "test_write_buffer_full_waiting": 24,
    "test_reset_lines_waiting": 25,
    "test_incr_page_revisit": 26,
    "test_error_bursts_out_of_range": 27,
    "test_window_reopens_on_tie": 31,
    "test_window_reopens_after_write_ready": 32,
    "test_window_reopens_before_write_ready": 33,
}

# tests kept outside test_port.py: test name -> module
TEST_MODULES = {
    "test_window_reopens_on_tie": "test_port_tie",
    "test_window_reopens_after_write_ready": "test_port_tie",
    "test_window_reopens_before_write_ready": "test_port_tie",
}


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
    """Run one test and return its results, empty when the simulator crashed before writing any."""
    results = BUILD / f"{name}.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            hdl_toplevel="tb_bfy_axi_port",
            test_module=TEST_MODULES.get(name, "test_port"),
            testcase=name,
            test_dir=HERE,
            build_dir=BUILD,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            results_xml=str(results),
            extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")])},
        )
    except (RuntimeError, OSError, RecursionError, SystemExit) as error:
        print(f"port: {name} crashed: {error!r}", flush=True)
    return known_issues.read_results(results)


def main() -> int:
    tally = known_issues.open_tally("port")
    if tally is None:
        return 1
    selected = sys.argv[1:] or list(TESTS)
    unknown = [name for name in selected if name not in TESTS]
    if unknown:
        tally.broken(f"unknown tests {unknown}")
        return tally.finish()
    runner = get_runner("verilator")
    print(f"port: building into {BUILD}", flush=True)
    try:
        build(runner)
    except (RuntimeError, OSError) as error:
        tally.broken(f"build failed: {error}")
        return tally.finish()

    for name in selected:
        seed = TESTS[name]
        print(f"port: running {name} with seed {seed}", flush=True)
        cases = run_one(runner, name, seed)
        if [test for test, _ in cases] != [name]:
            tally.broken(f"{name} did not report exactly one result")
            continue
        tally.record(name, cases[0][1])
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
