#!/usr/bin/env python3
"""Butterfly-DMC test runner"""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

DV_DIR = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(DV_DIR)
TESTS_DIR = os.path.join(DV_DIR, "tests")
KNOWN_ISSUES = os.path.join(TESTS_DIR, "known_issues.txt")
TOPLEVEL = "bfy_dmc_top"
SEED = 20260101
MODULE_TIMEOUT_S = 1500
CLK_PERIOD_PS = 2728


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


def read_known_issues():
    issues = {}
    if not os.path.exists(KNOWN_ISSUES):
        return issues
    with open(KNOWN_ISSUES, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                raise SystemExit(f"known_issues.txt: {name} has no reason")
            issues[name] = reason.strip()
    return issues


def is_known(name, issues):
    return any(fnmatch.fnmatchcase(name, pattern) for pattern in issues)


def build(build_dir, sources, includes, toplevel):
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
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


def run_module(module, build_dir, toplevel, testcase=None):
    """Runs one cocotb test module in its own simulator process and returns its test results."""
    test_dir = os.path.join(build_dir, "run_" + module)
    os.makedirs(test_dir, exist_ok=True)
    results = os.path.join(test_dir, "results.xml")
    if os.path.exists(results):
        os.remove(results)
    log_path = os.path.join(test_dir, "sim.log")
    command = [sys.executable, __file__, "--simulate", module, "--build-dir", build_dir, "--toplevel", toplevel]
    if testcase:
        command += ["--testcase", testcase]
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=MODULE_TIMEOUT_S, check=False)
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
        outcomes.append((f"{module}", "fail", f"wall-clock time-out after {MODULE_TIMEOUT_S} s"))
    elif not outcomes:
        outcomes.append((f"{module}", "fail", "no results, simulator crashed or did not start"))
    return module, outcomes, elapsed, log_path


def simulate(module, build_dir, toplevel, testcase):
    """Child process: one module on the shared build."""
    from cocotb_tools.runner import get_runner

    # The runner passes its own sys.path to the simulator as PYTHONPATH.
    sys.path[:0] = [DV_DIR, TESTS_DIR]
    runner = get_runner("verilator")
    test_dir = os.path.join(build_dir, "run_" + module)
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


def run_unit_tests(build_dir):
    xml_path = os.path.join(build_dir, "env_unit.xml")
    print("running environment unit tests (pytest dv/env/tests)", flush=True)
    subprocess.run(
        [sys.executable, "-m", "pytest", "-q", os.path.join(DV_DIR, "env", "tests"), f"--junitxml={xml_path}"],
        cwd=ROOT, check=False, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
    )
    outcomes = []
    if os.path.exists(xml_path):
        for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None or case.find("skipped") is not None
            outcomes.append((f"env.{case.get('name')}", "fail" if failed else "pass", ""))
    if not outcomes:
        outcomes.append(("env", "fail", "pytest produced no results"))
    passed = sum(1 for _, status, _ in outcomes if status == "pass")
    print(f"environment unit tests: {passed} of {len(outcomes)} passed", flush=True)
    return outcomes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", "--pattern", default="test_*", help="test module pattern")
    parser.add_argument("--testcase", default=None, help="regular expression selecting tests inside the modules")
    parser.add_argument("-j", "--jobs", type=int, default=min(os.cpu_count() or 2, 8))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "top"))
    parser.add_argument("--file-list", default=os.path.join(ROOT, "rtl", "bfy_dmc.f"))
    parser.add_argument("--sva-list", default=os.path.join(ROOT, "rtl", "bfy_dmc_sva.f"),
                        help="checker modules bound into the design, compiled when the list exists")
    parser.add_argument("--toplevel", default=TOPLEVEL)
    parser.add_argument("--no-unit", action="store_true", help="skip the environment unit tests")
    parser.add_argument("--simulate", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)

    if args.simulate:
        simulate(args.simulate, build_dir, args.toplevel, args.testcase)
        return 0

    issues = read_known_issues()
    os.makedirs(build_dir, exist_ok=True)
    outcomes = []
    if not args.no_unit:
        outcomes += run_unit_tests(build_dir)

    modules = sorted(
        os.path.splitext(os.path.basename(path))[0]
        for path in glob.glob(os.path.join(TESTS_DIR, "test_*.py"))
        if fnmatch.fnmatchcase(os.path.splitext(os.path.basename(path))[0], args.pattern)
    )
    if not os.path.exists(args.file_list):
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

    print(f"running {len(modules)} test modules on {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_module, module, build_dir, args.toplevel, args.testcase) for module in modules]
        for future in concurrent.futures.as_completed(futures):
            module, results, elapsed, log_path = future.result()
            for name, status, note in results:
                flag = " (known issue)" if status == "fail" and is_known(name, issues) else ""
                extra = f", {note}" if note else ""
                print(f"{status.upper():4} {name}{flag}{extra}", flush=True)
            print(f"     {module} finished in {elapsed:.0f} s, log {os.path.relpath(log_path, ROOT)}", flush=True)
            outcomes += results

    failed = [name for name, status, _ in outcomes if status == "fail"]
    passed = [name for name, status, _ in outcomes if status == "pass"]
    unexpected = [name for name in failed if not is_known(name, issues)]
    known = [name for name in failed if is_known(name, issues)]
    for name in known:
        print(f"known issue: {name}: {issues[next(p for p in issues if fnmatch.fnmatchcase(name, p))]}")
    for name in unexpected:
        print(f"failure not in the known-issues list: {name}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
