#!/usr/bin/env python3
"""Butterfly-DMC test runner"""

import argparse
import ast
import concurrent.futures
import enum
import fcntl
import fnmatch
import glob
import json
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

import known_issues
from env import params as param_sets

DV_DIR = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(DV_DIR)
TESTS_DIR = os.path.join(DV_DIR, "tests")
RUNNER = "top"
TOPLEVEL = "bfy_dmc_top"
SEED = 20260101
MODULE_TIMEOUT_S = 1500
LONG_TIMEOUT_S = 14400
CLK_PERIOD_PS = 2728
LOCK_NAME = "run.lock"
DURATIONS_NAME = "durations.json"

# Modules outside CI, run only with --long
LONG_MODULES = {
    "test_reset_values": "power-up waits at their reset values, about 257,000 cycles",
}


def read_file_list(path, seen=None):
    """Sources and include folders of a Verilator-style .f file list, relative to the repository root."""
    seen = seen or set()
    sources, includes = [], []
    base = ROOT
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//")[0].split("#")[0].strip()
            if not line:
                continue
            for token in line.split():
                if token.startswith("+incdir+"):
                    includes += [os.path.join(base, item) for item in token[len("+incdir+"):].split("+") if item]
                elif token == "-f" or token.startswith("-"):
                    continue
                else:
                    full = os.path.join(base, token)
                    if full.endswith(".f"):
                        if full not in seen:
                            seen.add(full)
                            more, more_inc = read_file_list(full, seen)
                            sources += more
                            includes += more_inc
                    else:
                        sources.append(full)
    return sources, includes


def lock_build_dir(build_dir):
    """Holds the build directory for this run; returns the open lock file, or None when another run holds it."""
    os.makedirs(build_dir, exist_ok=True)
    path = os.path.join(build_dir, LOCK_NAME)
    handle = open(path, "a+", encoding="utf-8")
    try:
        fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except BlockingIOError:
        handle.seek(0)
        holder = handle.read().strip() or "unknown process"
        handle.close()
        print(f"build directory {os.path.relpath(build_dir, ROOT)} is in use by another test run ({holder}).\n"
              f"Wait for it to finish or give this run its own folder with --build-dir.", flush=True)
        return None
    handle.seek(0)
    handle.truncate()
    handle.write(f"process {os.getpid()}, started {time.strftime('%H:%M:%S')}\n")
    handle.flush()
    return handle


def build(build_dir, sources, includes, toplevel):
    import cocotb_tools.runner as cocotb_runner

    # Give the C++ build every CPU of nproc, because cocotb's own cap ignores taskset.
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = known_issues.cpu_count()
    runner = cocotb_runner.get_runner("verilator")
    print(f"building {toplevel} from {len(sources)} files in {os.path.relpath(build_dir, ROOT)}", flush=True)
    runner.build(
        sources=sources,
        includes=includes,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=[
            "--assert",
            "-Wno-fatal",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-O2",
        ],
        timescale=("1ps", "1ps"),
        always=False,
        log_file=os.path.join(build_dir, "build.log"),
    )


def parameter_names(function):
    """Test-name suffixes of a single-option cocotb.parametrize, or None when they cannot be read here"""
    for decorator in function.decorator_list:
        if not (isinstance(decorator, ast.Call) and ast.unparse(decorator.func) == "cocotb.parametrize"):
            continue
        if decorator.args or len(decorator.keywords) != 1:
            return None
        option = decorator.keywords[0]
        try:
            values = list(eval(compile(ast.Expression(option.value), "<parametrize>", "eval"), {"param_sets": param_sets}))
        except Exception:  # noqa: BLE001
            return None

        # Name the values as cocotb does: enum members by name, short identifiers as they are, otherwise by index
        names = []
        for value in values:
            if isinstance(value, enum.Enum):
                names.append(value.name)
            elif isinstance(value, str) and len(value) <= 10 and value.isidentifier():
                names.append(value)
            else:
                names = [str(index) for index in range(len(values))]
                break
        return [f"{option.arg}={name}" for name in names]
    return []


def module_jobs(module, testcase=None):
    """(job label, test filter) for every test and parameter value of a module, so that they run in parallel"""
    if testcase:
        return [(module, testcase)]
    with open(os.path.join(TESTS_DIR, module + ".py"), encoding="utf-8") as handle:
        source = handle.read()
    jobs = []
    found = 0
    for node in ast.parse(source).body:
        if not isinstance(node, ast.AsyncFunctionDef):
            continue
        if not any(ast.unparse(item).startswith("cocotb.test") for item in node.decorator_list):
            continue
        found += 1
        suffixes = parameter_names(node)
        if suffixes:
            jobs += [(f"{module}.{node.name}/{suffix}", rf"\.{node.name}/{re.escape(suffix)}$") for suffix in suffixes]
        else:
            jobs.append((f"{module}.{node.name}", rf"\.{node.name}(/.*)?$"))

    # Run the module whole when a test is declared in a way the scan above does not see
    if not jobs or found != len(re.findall(r"@cocotb\.test\b", source)):
        return [(module, None)]
    return jobs


def run_job(module, label, test_filter, build_dir, toplevel):
    """Runs the tests of one module that match the filter in their own simulator process and returns their results."""
    timeout = LONG_TIMEOUT_S if module in LONG_MODULES else MODULE_TIMEOUT_S
    test_dir = os.path.join(build_dir, "run_" + re.sub(r"[^\w.=-]+", "_", label))
    os.makedirs(test_dir, exist_ok=True)
    results = os.path.join(test_dir, "results.xml")
    if os.path.exists(results):
        os.remove(results)
    log_path = os.path.join(test_dir, "sim.log")
    command = [sys.executable, __file__, "--simulate", module, "--build-dir", build_dir, "--toplevel", toplevel,
               "--test-dir", test_dir]
    if test_filter:
        command += ["--testcase", test_filter]
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, check=False)
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
    elapsed = time.time() - start

    outcomes = []
    if os.path.exists(results):
        for case in ElementTree.parse(results).getroot().iter("testcase"):
            name = f"{module}.{case.get('name')}"
            failed = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            properties = {item.get("name"): item.get("value") for item in case.iter("property")}
            sim_ns = float(properties.get("sim_time_duration") or case.get("sim_time_ns") or 0)
            note = f"{int(sim_ns * 1000 / CLK_PERIOD_PS)} cycles"
            if skipped:
                note += ", skipped"
            outcomes.append((name, "fail" if failed or skipped else "pass", note))
    if timed_out:
        outcomes.append((label, "fail", f"wall-clock time-out after {timeout} s"))
    elif not outcomes:
        outcomes.append((label, "fail", "no results, simulator crashed or did not start"))
    return label, outcomes, elapsed, log_path


def simulate(module, build_dir, toplevel, testcase, test_dir):
    """Child process: one module on the shared build."""
    from cocotb_tools.runner import get_runner

    # The runner passes its own sys.path to the simulator as PYTHONPATH.
    sys.path[:0] = [DV_DIR, TESTS_DIR]
    runner = get_runner("verilator")
    runner.test(
        test_module=module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=os.path.join(test_dir, "results.xml"),
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED % 65536 + 1}"],
        test_filter=testcase,
    )


# pytest suites of the environment and the reference model, with their test-name prefixes
UNIT_SUITES = (
    ("env", "environment", os.path.join("dv", "env", "tests")),
    ("model", "model", os.path.join("dv", "model", "tests")),
)


def run_unit_tests(build_dir):
    outcomes = []
    for prefix, title, folder in UNIT_SUITES:
        outcomes += run_unit_suite(build_dir, prefix, title, folder)
    return outcomes


def run_unit_suite(build_dir, prefix, title, folder):
    xml_path = os.path.join(build_dir, f"{prefix}_unit.xml")
    if os.path.exists(xml_path):
        os.remove(xml_path)
    print(f"running {title} unit tests (pytest {folder})", flush=True)
    subprocess.run(
        [sys.executable, "-m", "pytest", "-q", os.path.join(ROOT, folder), f"--junitxml={xml_path}"],
        cwd=ROOT, check=False, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
    )
    outcomes = []
    if os.path.exists(xml_path):
        for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None or case.find("skipped") is not None
            outcomes.append((f"{prefix}.{case.get('name')}", "fail" if failed else "pass", ""))
    if not outcomes:
        outcomes.append((prefix, "fail", "pytest produced no results"))
    passed = sum(1 for _, status, _ in outcomes if status == "pass")
    print(f"{title} unit tests: {passed} of {len(outcomes)} passed", flush=True)
    return outcomes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--long", action="store_true",
                        help="also run the modules outside CI: " + ", ".join(LONG_MODULES))
    parser.add_argument("-k", "--pattern", default="test_*", help="test module pattern")
    parser.add_argument("--testcase", default=None, help="regular expression selecting tests inside the modules")
    parser.add_argument("-j", "--jobs", type=int, default=known_issues.cpu_count())
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "top"),
                        help="folder for the build and the logs, held by one run at a time")
    parser.add_argument("--file-list", default=os.path.join(ROOT, "rtl", "bfy_dmc.f"))
    parser.add_argument("--sva-list", default=os.path.join(ROOT, "rtl", "bfy_dmc_sva.f"),
                        help="checker modules bound into the design, compiled when the list exists")
    parser.add_argument("--toplevel", default=TOPLEVEL)
    parser.add_argument("--no-unit", action="store_true", help="skip the environment and model unit tests")
    parser.add_argument("--simulate", default=None, help=argparse.SUPPRESS)
    parser.add_argument("--test-dir", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)

    if args.simulate:
        simulate(args.simulate, build_dir, args.toplevel, args.testcase, args.test_dir)
        return 0

    try:
        issues = known_issues.load()
    except known_issues.KnownIssuesError as error:
        print(f"known-issues list: {error}", flush=True)
        print("0 passed, 1 failed, 0 known issues")
        return 1
    lock = lock_build_dir(build_dir)
    if lock is None:
        return 2

    outcomes = []
    if not args.no_unit:
        outcomes += run_unit_tests(build_dir)

    # Select the modules, leaving the long ones out unless asked for
    modules = sorted(
        os.path.splitext(os.path.basename(path))[0]
        for path in glob.glob(os.path.join(TESTS_DIR, "test_*.py"))
        if fnmatch.fnmatchcase(os.path.splitext(os.path.basename(path))[0], args.pattern)
    )
    if not args.long:
        for module in [name for name in modules if name in LONG_MODULES]:
            print(f"not run: {module}, outside CI ({LONG_MODULES[module]}), run it with --long", flush=True)
            modules.remove(module)
    if not modules:
        outcomes.append(("select", "fail", f"no test module matches {args.pattern}"))
    elif not os.path.exists(args.file_list):
        outcomes.append(("build", "fail", f"file list {os.path.relpath(args.file_list, ROOT)} not found"))
    else:
        sources, includes = read_file_list(args.file_list)
        if os.path.exists(args.sva_list):
            more, more_includes = read_file_list(args.sva_list)
            sources += [path for path in more if path not in sources]
            includes += more_includes
            print(f"checker list {os.path.relpath(args.sva_list, ROOT)} included", flush=True)
        else:
            print(f"checker list {os.path.relpath(args.sva_list, ROOT)} not present, design assertions only", flush=True)
        try:
            build(build_dir, sources, includes, args.toplevel)
        except Exception as error:  # noqa: BLE001
            outcomes.append(("build", "fail", f"Verilator build failed: {error}"))
            modules = []

    # Split the modules into jobs, the longest of the last run first
    jobs = [(module, label, test_filter) for module in modules for label, test_filter in module_jobs(module, args.testcase)]
    durations_path = os.path.join(build_dir, DURATIONS_NAME)
    durations = {}
    if os.path.exists(durations_path):
        with open(durations_path, encoding="utf-8") as handle:
            durations = json.load(handle)
    jobs.sort(key=lambda job: -durations.get(job[1], float("inf")))

    # Run the jobs and report each result against the known-issues list
    tally = known_issues.Tally(RUNNER, issues)
    for name, status, note in outcomes:
        tally.record(name, status == "pass", note)
    start = time.time()
    print(f"running {len(jobs)} jobs from {len(modules)} test modules on {args.jobs} workers", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, module, label, test_filter, build_dir, args.toplevel)
                   for module, label, test_filter in jobs]
        for future in concurrent.futures.as_completed(futures):
            label, results, elapsed, log_path = future.result()
            durations[label] = round(elapsed, 1)
            for name, status, note in results:
                tally.record(name, status == "pass", note)
            print(f"{RUNNER}: {label} finished in {elapsed:.0f} s, log {os.path.relpath(log_path, ROOT)}", flush=True)
    print(f"{RUNNER}: jobs took {time.time() - start:.0f} s of wall time", flush=True)
    with open(durations_path, "w", encoding="utf-8") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    lock.close()
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
