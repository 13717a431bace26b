#!/usr/bin/env python3
"""Butterfly NoC system test runner"""

import argparse
import importlib.util
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

NOC_DIR = os.path.dirname(os.path.abspath(__file__))
DV_DIR = os.path.dirname(NOC_DIR)
ROOT = os.path.dirname(DV_DIR)
sys.path.insert(0, DV_DIR)

import known_issues  # noqa: E402


def load_noc_runner():
    # Load the NoC runner by its path, because dv/run_tests.py has the same module name
    spec = importlib.util.spec_from_file_location("noc_run_tests", os.path.join(NOC_DIR, "run_tests.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


noc_runner = load_noc_runner()

TESTS_DIR = os.path.join(NOC_DIR, "tests")
RUNNER = "noc_system"
TOPLEVEL = "bfy_noc_system_tb"
MODULES = ("test_system",)
SEED = noc_runner.SEED
MODULE_TIMEOUT_S = 1500
CLK_PERIOD_PS = noc_runner.CLK_PERIOD_PS

# VPI access for the wrapper's own signals only, because the tests watch no signal inside the two blocks
PUBLIC_RULES = ('public_flat_rw -module "bfy_noc_system_tb" -var "*"',)


def sources():
    """NoC and controller sources with their checker modules, each file once, and the wrapper last"""
    files, includes = [], []
    for name in ("bfy_dmc.f", "bfy_noc.f", "bfy_dmc_sva.f", "bfy_noc_sva.f"):
        path = os.path.join(ROOT, "rtl", name)
        if not os.path.exists(path):
            if "sva" in name:
                print(f"checker list rtl/{name} not present, design assertions only", flush=True)
                continue
            raise FileNotFoundError(f"file list rtl/{name} not found")
        more, more_includes = noc_runner.read_file_list(path)
        files += more
        includes += more_includes
    files = list(dict.fromkeys(files))
    files.append(os.path.join(NOC_DIR, "tb", "bfy_noc_system_tb.sv"))
    return files, list(dict.fromkeys(includes))


def build(build_dir):
    """The NoC runner's build with the wrapper's visibility rules; returns the seconds it took"""
    files, includes = sources()

    # The NoC runner writes its module global PUBLIC_RULES into the rules file, so swap in this wrapper's
    noc_runner.PUBLIC_RULES = PUBLIC_RULES
    start = time.time()
    noc_runner.build(build_dir, files, includes, TOPLEVEL)
    return time.time() - start


def test_names(module):
    """Names of the module's tests; raises when a test is declared in a way this scan does not read"""
    with open(os.path.join(TESTS_DIR, module + ".py"), encoding="utf-8") as handle:
        source = handle.read()
    names = re.findall(r"@cocotb\.test\(\)\s*\nasync def (\w+)", source)
    if len(names) != len(re.findall(r"@cocotb\.test\b", source)):
        raise ValueError(f"{module}: a test is declared with arguments or parameters this runner does not read")
    return names


def run_job(module, test, build_dir):
    """One test in its own simulator process; returns (name, passed, note, seconds, cycles)"""
    label = f"{module}.{test}"
    test_dir = os.path.join(build_dir, "run_" + label)
    os.makedirs(test_dir, exist_ok=True)
    results = os.path.join(test_dir, "results.xml")
    if os.path.exists(results):
        os.remove(results)
    log_path = os.path.join(test_dir, "sim.log")
    command = [sys.executable, __file__, "--simulate", module, "--build-dir", build_dir, "--test-dir", test_dir,
               "--testcase", rf"\.{test}$"]
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=MODULE_TIMEOUT_S, check=False)
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
    elapsed = time.time() - start
    if timed_out:
        return label, False, f"wall-clock time-out after {MODULE_TIMEOUT_S} s", elapsed, 0, log_path
    cases = list(ElementTree.parse(results).getroot().iter("testcase")) if os.path.exists(results) else []
    if len(cases) != 1:
        return label, False, f"{len(cases)} results, simulator crashed or did not start", elapsed, 0, log_path
    case = cases[0]
    failed = case.find("failure") is not None or case.find("error") is not None or case.find("skipped") is not None
    properties = {item.get("name"): item.get("value") for item in case.iter("property")}
    sim_ns = float(properties.get("sim_time_duration") or case.get("sim_time_ns") or 0)
    cycles = int(sim_ns * 1000 / CLK_PERIOD_PS)
    return label, not failed, f"{cycles} cycles, {elapsed:.0f} s", elapsed, cycles, log_path


def simulate(module, build_dir, testcase, test_dir):
    """Child process: one test on the system build"""
    from cocotb_tools.runner import get_runner

    # The runner passes its own sys.path to the simulator as PYTHONPATH
    sys.path[:0] = [DV_DIR, TESTS_DIR]
    os.environ.pop("COCOTB_RESOLVE_X", None)
    runner = get_runner("verilator")
    runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=os.path.join(test_dir, "results.xml"),
        seed=SEED,
        plusargs=["+verilator+rand+reset+1"],
        test_filter=testcase,
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--testcase", default=None, help="regular expression selecting tests by name")
    parser.add_argument("-j", "--jobs", type=int, default=min(2, known_issues.cpu_count()))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "noc_system"),
                        help="folder for the build and the logs, held by one run at a time")
    parser.add_argument("--reuse-build", action="store_true",
                        help="run on the executable already in the build folder, without building")
    parser.add_argument("--simulate", default=None, help=argparse.SUPPRESS)
    parser.add_argument("--test-dir", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)
    if args.simulate:
        simulate(args.simulate, build_dir, args.testcase, args.test_dir)
        return 0

    tally = known_issues.open_tally(RUNNER)
    if tally is None:
        return 1
    lock = noc_runner.lock_build_dir(build_dir)
    if lock is None:
        return 2

    # Build, or reuse the executable when asked
    executable = os.path.join(build_dir, TOPLEVEL)
    if args.reuse_build and os.path.exists(executable):
        print(f"not built: reusing {os.path.relpath(executable, ROOT)}", flush=True)
    else:
        try:
            seconds = build(build_dir)
            print(f"{RUNNER}: build of {TOPLEVEL} took {seconds:.0f} s", flush=True)
        except Exception as error:  # noqa: BLE001
            tally.broken(f"build ({error})")
            return tally.finish()

    # Run every test in its own process
    import concurrent.futures

    try:
        jobs = [(module, test) for module in MODULES for test in test_names(module)
                if not args.testcase or re.search(args.testcase, test)]
    except (OSError, ValueError) as error:
        tally.broken(f"test selection ({error})")
        return tally.finish()
    if not jobs:
        tally.broken(f"no test matches {args.testcase}")
        return tally.finish()
    print(f"running {len(jobs)} tests on {args.jobs} workers", flush=True)
    start = time.time()
    cycles = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, module, test, build_dir) for module, test in jobs]
        for future in concurrent.futures.as_completed(futures):
            label, passed, note, elapsed, simulated, log_path = future.result()
            cycles += simulated
            tally.record(label, passed, note)
            print(f"{RUNNER}: {label} finished in {elapsed:.0f} s, log {os.path.relpath(log_path, ROOT)}", flush=True)
    print(f"{RUNNER}: tests took {time.time() - start:.0f} s of wall time, {cycles} simulated cycles", flush=True)
    lock.close()
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
