#!/usr/bin/env python3
"""Netlist check of bfy_dmc_top"""

import argparse
import glob
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DV_DIR = os.path.join(ROOT, "dv")
TESTS_DIR = os.path.join(DV_DIR, "tests")
TOP = "bfy_dmc_top"
SHELL = "bfy_dmc_netlist"
RESULTS = os.path.join(TOP, "results", "asap7", TOP, "base")
NETLIST_NAMES = ("1_synth.v", "1_2_yosys.v")
SOURCE_LIST = "rtl/bfy_dmc.f"
HASH_NAME = "rtl_sources.sha256"
SMOKE_MODULE = "test_smoke"
SMOKE_TEST = "test_bringup_two_ports"
CLK_HALF_PS = 1364
PCLK_HALF_PS = 5000
RESET_CYCLES = 8
STEP_TIMEOUT_S = 4 * 3600
PROGRESS_CYCLES = 500
PROGRESS_S = 600

# Control outputs and their value from reset until software starts the initialization
AXI_CONTROLS = ("awready", "wready", "bvalid", "arready", "rvalid")
IDLE_VALUES = {"dfi_cs_n": "4'hf", "dfi_cke": "4'h0", "dfi_reset_n": "4'h0", "dfi_wrdata_en": "4'h0",
               "dfi_rddata_en": "4'h0", "dfi_odt": "4'h0", "dfi_init_start": "1'b0", "dfi_train_start": "1'b0",
               "dfi_wrdata": "512'h0", "dfi_wrdata_mask": "64'h0", "irq": "1'b0"}
KNOWN_ONLY = ("apb_pready", "apb_pslverr")
PORT_PATTERN = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([A-Za-z_][\w$]*)\s*;")


def say(text):
    print(f"== netlist: {text}", flush=True)


def find_netlist(path, syn_dir):
    if path:
        return path if os.path.isfile(path) else None
    for name in NETLIST_NAMES:
        candidate = os.path.join(syn_dir, RESULTS, name)
        if os.path.isfile(candidate):
            return candidate
    return None


def source_hashes():
    """sha256sum lines of the file list and every source in it, as syn/run_flow.sh records them"""
    with open(os.path.join(ROOT, SOURCE_LIST), encoding="utf-8") as handle:
        sources = handle.read().split()
    lines = []
    for path in [SOURCE_LIST] + sources:
        with open(os.path.join(ROOT, path), "rb") as handle:
            lines.append(f"{hashlib.sha256(handle.read()).hexdigest()}  {path}")
    return lines


def check_sources(netlist):
    """None when the hashes recorded beside the netlist match the tree's sources, else the problem"""
    path = os.path.join(os.path.dirname(netlist), HASH_NAME)
    if not os.path.isfile(path):
        return f"no {HASH_NAME} beside the netlist, so its sources are unknown; run make synth again"
    with open(path, encoding="utf-8") as handle:
        recorded = [line.rstrip("\n") for line in handle if line.strip()]
    try:
        current = source_hashes()
    except OSError as error:
        return f"cannot hash the tree's sources: {error}"
    pattern = re.compile(r"^[0-9a-f]{64}  \S+$")
    malformed = [line for line in recorded if not pattern.match(line)]
    if malformed or not recorded:
        return f"{HASH_NAME} has {len(malformed)} unreadable lines of {len(recorded)}"

    # Name the files that differ, so that a stale netlist is easy to place
    old = {line[66:]: line[:64] for line in recorded}
    new = {line[66:]: line[:64] for line in current}
    changed = sorted(name for name in old.keys() & new.keys() if old[name] != new[name])
    added = sorted(new.keys() - old.keys())
    removed = sorted(old.keys() - new.keys())
    if changed or added or removed or recorded != current:
        parts = [f"{label} {', '.join(names)}" for label, names in
                 (("changed", changed), ("not synthesized", added), ("gone from the tree", removed)) if names]
        return "the netlist was synthesized from other sources: " + ("; ".join(parts) or "the file order differs")
    return None


def cell_models():
    home = os.environ.get("FLOW_HOME", "")
    folder = os.path.join(home, "platforms", "asap7", "verilog", "stdcell")
    models = sorted(glob.glob(os.path.join(folder, "*RVT*.v")))
    empty = os.path.join(folder, "empty.v")
    if not home or not models or not os.path.isfile(empty):
        return None
    return models + [empty]


def top_ports(netlist):
    """Direction, width and name of every port of the top module, in header order"""
    with open(netlist, encoding="utf-8") as handle:
        text = handle.read()
    header = re.search(rf"^\s*module\s+{TOP}\s*\(([^;]*)\)\s*;", text, re.MULTILINE)
    if header is None:
        return []
    order = [name.strip() for name in header.group(1).split(",") if name.strip()]
    body = text[header.end():text.find("endmodule", header.end())]

    # Functions inside the module declare inputs too, so only header names count.
    declared = {}
    for line in body.splitlines():
        match = PORT_PATTERN.match(line)
        if match and match.group(4) in order and match.group(4) not in declared:
            direction, high, low, name = match.groups()
            declared[name] = (direction, abs(int(high) - int(low)) + 1 if high is not None else 1, name)
    if len(declared) != len(order):
        return []
    return [declared[name] for name in order]


def control_outputs():
    names = [f"axi{port}_{name}" for port in range(8) for name in AXI_CONTROLS]
    return names + list(IDLE_VALUES) + list(KNOWN_ONLY)


def xcheck_bench(ports, after_cycles):
    """Icarus testbench text: reset from unknown flop values, then every control output checked each cycle"""
    names = {name for _, _, name in ports}
    missing = [name for name in control_outputs() + ["clk", "pclk", "rst_n", "presetn", "dfi_address", "dfi_bank", "dfi_bg", "dfi_act_n"]
               if name not in names]
    if missing:
        raise ValueError("netlist top lacks ports " + ", ".join(missing))

    lines = ["// Generated by scripts/netlist_check.py", "`timescale 1ps/1ps", "module netlist_xcheck_tb;"]
    for direction, width, name in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if name in ("clk", "pclk"):
            lines.append(f"  reg {name} = 1'b0;")
        elif name in ("rst_n", "presetn"):
            lines.append(f"  reg {name} = 1'b1;")
        elif direction == "input":
            lines.append(f"  reg {vector}{name} = '0;")
        else:
            lines.append(f"  wire {vector}{name};")
    lines.append(f"  {TOP} dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in ports))
    lines.append("  );")
    lines += [
        f"  always #{CLK_HALF_PS} clk = ~clk;",
        f"  always #{PCLK_HALF_PS} pclk = ~pclk;",
        "  integer cycle = 0;",
        "  integer errors = 0;",
        "  integer checks = 0;",
        "  reg in_reset = 1'b0;",
        "",
        "  task report(input [8*40-1:0] signal, input [8*8-1:0] value);",
        "    begin",
        "      errors = errors + 1;",
        "      if (errors <= 40)",
        "        $display(\"xcheck: cycle %0d (%0s): %0s is %0s\", cycle, in_reset ? \"in reset\" : \"after reset\", signal, value);",
        "    end",
        "  endtask",
        "",
        "  task check_outputs;",
        "    begin",
        "      checks = checks + 1;",
    ]
    for name in control_outputs():
        if name.startswith("axi"):
            expected = "1'b0"
        else:
            expected = IDLE_VALUES.get(name)
        if expected is None:
            lines.append(f"      if ($isunknown({name})) report(\"{name}\", \"unknown\");")
        else:
            lines.append(f"      if ({name} !== {expected}) report(\"{name}\", $isunknown({name}) ? \"unknown\" : \"wrong\");")
    for phase in range(4):
        fields = (f"dfi_act_n[{phase}], dfi_address[{18 * phase + 17}:{18 * phase}], "
                  f"dfi_bank[{2 * phase + 1}:{2 * phase}], dfi_bg[{2 * phase + 1}:{2 * phase}]")
        lines.append(f"      if (dfi_cs_n[{phase}] !== 1'b1 && $isunknown({{{fields}}})) report(\"DFI command phase {phase}\", \"unknown\");")
    lines += [
        "    end",
        "  endtask",
        "",
        "  initial begin",
        "    #100;",
        "    rst_n = 1'b0;",
        "    presetn = 1'b0;",
        "    in_reset = 1'b1;",
        f"    repeat ({RESET_CYCLES}) begin",
        "      @(negedge clk);",
        "      cycle = cycle + 1;",
        "      check_outputs;",
        "    end",
        "    rst_n = 1'b1;",
        "    presetn = 1'b1;",
        "    in_reset = 1'b0;",
        f"    repeat ({after_cycles}) begin",
        "      @(negedge clk);",
        "      cycle = cycle + 1;",
        "      check_outputs;",
        "      if (cycle % 50 == 0) $display(\"xcheck: cycle %0d, %0d errors so far\", cycle, errors);",
        "    end",
        f"    if (errors == 0) $display(\"xcheck: PASS, %0d control outputs known and at their reset values in %0d cycles ({RESET_CYCLES} in reset)\", {len(control_outputs())}, checks);",
        "    else $display(\"xcheck: FAIL, %0d errors in %0d cycles\", errors, checks);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def last_line(log_path, prefix):
    with open(log_path, "rb") as handle:
        handle.seek(0, os.SEEK_END)
        handle.seek(max(0, handle.tell() - 65536))
        lines = handle.read().decode("utf-8", errors="replace").splitlines()
    found = [line.strip() for line in lines if line.startswith(prefix)]
    return found[-1] if found else None


def run_logged(command, log_path, timeout, cwd=ROOT, progress=None):
    """Run a command with its output in a log; returns (exit code or None on time-out, seconds)"""
    start = time.time()
    next_report = start + PROGRESS_S
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        while True:
            try:
                code = process.wait(timeout=5)
                break
            except subprocess.TimeoutExpired:
                pass
            now = time.time()

            # End the whole process group, because vvp runs as a grandchild of a cocotb runner.
            if now - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
                break

            # Repeat the simulator's latest progress line
            if progress and now >= next_report:
                next_report += PROGRESS_S
                say(f"running for {(now - start) / 60:.0f} min, {last_line(log_path, progress) or 'no progress line yet'}")
    return code, time.time() - start


def failure(code):
    if code is None:
        return "timed out"
    if code in (-signal.SIGKILL, 128 + signal.SIGKILL):
        return f"was killed (exit code {code}), for example by the out-of-memory killer"
    return f"failed with exit code {code}"


def compile_icarus(command, log_path):
    """Icarus compile; returns the problem, or None when the image can run"""
    code, seconds = run_logged(command, log_path, STEP_TIMEOUT_S)
    say(f"Icarus compile took {seconds:.0f} s, log {os.path.relpath(log_path, ROOT)}")
    if code != 0:
        return "Icarus compile " + failure(code)

    # Icarus 12 leaves the delayed clock and data of the cell models' timing checks undriven, so no flop ever loads.
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        undriven = sum("will not be driven" in line for line in handle)
    if undriven:
        return f"this Icarus leaves the delayed timing-check signals of the cell models undriven ({undriven} warnings)"
    return None


def xcheck(netlist, models, ports, build_dir, after_cycles):
    say("Icarus: reset from unknown values, control outputs checked every cycle")
    try:
        bench = xcheck_bench(ports, after_cycles)
    except ValueError as error:
        return False, str(error)
    bench_path = os.path.join(build_dir, "netlist_xcheck_tb.sv")
    with open(bench_path, "w", encoding="utf-8") as handle:
        handle.write(bench)

    image = os.path.join(build_dir, "netlist_xcheck.vvp")
    compile_log = os.path.join(build_dir, "xcheck_compile.log")
    problem = compile_icarus(["iverilog", "-g2012", "-o", image, "-s", "netlist_xcheck_tb", bench_path, netlist] + models,
                             compile_log)
    if problem:
        return False, problem

    run_log = os.path.join(build_dir, "xcheck_run.log")
    code, run_s = run_logged(["vvp", "-n", image], run_log, STEP_TIMEOUT_S)
    say(f"Icarus run took {run_s:.0f} s, log {os.path.relpath(run_log, ROOT)}")
    with open(run_log, encoding="utf-8", errors="replace") as handle:
        results = [line.strip() for line in handle if line.startswith("xcheck:")]
    for line in results[-10:]:
        print(line, flush=True)
    if code != 0:
        return False, "Icarus run " + failure(code)
    final = [line for line in results if line.startswith(("xcheck: PASS", "xcheck: FAIL"))]
    if len(final) != 1:
        return False, "Icarus run printed no result line"
    return final[0].startswith("xcheck: PASS"), final[0]


def shell_module(ports):
    """Icarus top around the netlist, with the netlist's ports and a progress line every few hundred cycles"""

    # The bus helpers of the testbench list every object of the top module by name, and on the flat netlist
    # that list holds every net, so the test is given this shell with nothing but the ports.
    lines = ["// Generated by scripts/netlist_check.py", "`timescale 1ps/1ps",
             f"module {SHELL} (" + ", ".join(name for _, _, name in ports) + ");"]
    for direction, width, name in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {direction} wire {vector}{name};")
    lines.append(f"  {TOP} netlist (")
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in ports))
    lines += [
        "  );",
        "",
        "  integer cycle = 0;",
        "  always @(posedge clk) begin",
        "    cycle = cycle + 1;",
        f"    if (cycle % {PROGRESS_CYCLES} == 0) $display(\"netlist: clk cycle %0d at %0t ps\", cycle, $time);",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def simulate(sim_dir, test_dir):
    """Child process: the cocotb test on the compiled netlist"""
    from cocotb_tools.runner import get_runner

    # The runner passes its own sys.path to the simulator as PYTHONPATH.
    sys.path[:0] = [DV_DIR, TESTS_DIR]
    from run_tests import SEED

    runner = get_runner("icarus")
    runner.test(
        test_module=SMOKE_MODULE,
        hdl_toplevel=SHELL,
        hdl_toplevel_lang="verilog",
        build_dir=sim_dir,
        test_dir=test_dir,
        results_xml=os.path.join(test_dir, "results.xml"),
        seed=SEED,
        test_filter=rf"\.{SMOKE_TEST}$",
    )


def smoke(netlist, models, ports, build_dir):
    say(f"Icarus: {SMOKE_MODULE}.{SMOKE_TEST} on the netlist with the cell models")
    sim_dir = os.path.join(build_dir, "smoke")
    os.makedirs(sim_dir, exist_ok=True)
    shell_path = os.path.join(sim_dir, SHELL + ".sv")
    with open(shell_path, "w", encoding="utf-8") as handle:
        handle.write(shell_module(ports))

    # Compile to the image name that cocotb's Icarus runner starts
    image = os.path.join(sim_dir, "sim.vvp")
    if os.path.exists(image):
        os.remove(image)
    compile_log = os.path.join(build_dir, "smoke_compile.log")
    problem = compile_icarus(["iverilog", "-g2012", "-o", image, "-s", SHELL, shell_path, netlist] + models, compile_log)
    if problem:
        return False, problem

    test_dir = os.path.join(build_dir, "run_" + SMOKE_MODULE)
    os.makedirs(test_dir, exist_ok=True)
    results = os.path.join(test_dir, "results.xml")
    if os.path.exists(results):
        os.remove(results)
    run_log = os.path.join(build_dir, "smoke_run.log")
    command = [sys.executable, os.path.abspath(__file__), "--simulate", sim_dir, "--test-dir", test_dir]
    code, seconds = run_logged(command, run_log, STEP_TIMEOUT_S, progress="netlist: clk cycle")
    say(f"Icarus run took {seconds:.0f} s, log {os.path.relpath(run_log, ROOT)}")
    if code is None:
        return False, "Icarus run timed out"
    if not os.path.exists(results):
        return False, f"no results from {SMOKE_MODULE} (exit code {code})"
    if code != 0:
        return False, f"the Icarus run of {SMOKE_MODULE} {failure(code)}"
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases
              if any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))]
    if [case.get("name") for case in cases] != [SMOKE_TEST] or failed:
        names = ", ".join(case.get("name") for case in cases) or "none"
        return False, f"{SMOKE_MODULE}: tests run {names}, failed or skipped {', '.join(failed) or 'none'}"
    properties = {item.get("name"): item.get("value") for item in cases[0].iter("property")}
    sim_ns = float(properties.get("sim_time_duration") or cases[0].get("sim_time_ns") or 0)
    return True, f"{SMOKE_MODULE}.{SMOKE_TEST} passed in {sim_ns * 1000 / (2 * CLK_HALF_PS):.0f} cycles"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", default=None, help="netlist file, by default the flow's synthesis result")
    parser.add_argument("--syn-dir", default=os.path.join(ROOT, "build", "syn"), help="BUILD_DIR of syn/run_flow.sh")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "netlist"))
    parser.add_argument("--cycles", type=int, default=200, help="cycles checked after the reset release in Icarus")
    parser.add_argument("--skip-smoke", action="store_true", help="run only the known-output check (the target then fails)")
    parser.add_argument("--simulate", default=None, help=argparse.SUPPRESS)
    parser.add_argument("--test-dir", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()
    args.build_dir = os.path.abspath(args.build_dir)
    args.syn_dir = os.path.abspath(args.syn_dir)
    if args.netlist:
        args.netlist = os.path.abspath(args.netlist)

    if args.simulate:
        simulate(args.simulate, args.test_dir)
        return 0
    os.makedirs(args.build_dir, exist_ok=True)

    # Inputs and tools
    netlist = find_netlist(args.netlist, args.syn_dir)
    if netlist is None:
        where = args.netlist or os.path.join(os.path.relpath(args.syn_dir, ROOT), RESULTS)
        say(f"FAIL: no synthesized netlist ({' or '.join(NETLIST_NAMES)} in {where}); run make synth first")
        return 1
    problem = check_sources(netlist)
    if problem:
        say(f"FAIL: {problem}")
        return 1
    say(f"sources: the {len(source_hashes())} hashes beside the netlist match {SOURCE_LIST} and its files")
    models = cell_models()
    if models is None:
        say("FAIL: ASAP7 cell models not found under FLOW_HOME")
        return 1
    missing = [tool for tool in ("iverilog", "vvp") if shutil.which(tool) is None]
    if missing:
        say(f"FAIL: {' and '.join(missing)} not found")
        return 1
    ports = top_ports(netlist)
    if not ports:
        say(f"FAIL: no port list of {TOP} found in the netlist")
        return 1
    say(f"netlist {os.path.relpath(netlist, ROOT)}, {os.path.getsize(netlist) // 1024} KB, {len(ports)} ports, "
        f"{len(models)} cell model files")

    results = []
    ok, text = xcheck(netlist, models, ports, args.build_dir, args.cycles)
    results.append(("known-output check", ok, text))
    if args.skip_smoke:
        results.append(("top-level test", False, "not run (--skip-smoke)"))
    else:
        ok, text = smoke(netlist, models, ports, args.build_dir)
        results.append(("top-level test", ok, text))

    for name, ok, text in results:
        say(f"{'PASS' if ok else 'FAIL'} {name}: {text}")
    passed = sum(ok for _, ok, _ in results)
    print(f"{passed} passed, {len(results) - passed} failed", flush=True)
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
