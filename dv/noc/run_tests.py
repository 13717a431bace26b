#!/usr/bin/env python3
"""Butterfly NoC test runner"""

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
import resource
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

NOC_DIR = os.path.dirname(os.path.abspath(__file__))
DV_DIR = os.path.dirname(NOC_DIR)
ROOT = os.path.dirname(DV_DIR)
sys.path.insert(0, DV_DIR)

import known_issues  # noqa: E402

TESTS_DIR = os.path.join(NOC_DIR, "tests")
RUNNER = "noc_top"
TOPLEVEL = "bfy_noc_tb"

# The model is built in a folder of its own, because make links a verilator.o that it finds in the folder above,
# and the mutant copies sit beside it
MODEL_DIR = "model"
SEED = 20260101
MODULE_TIMEOUT_S = 1500
LONG_TIMEOUT_S = 14400
CLK_PERIOD_PS = 2727
LOCK_NAME = "run.lock"
DURATIONS_NAME = "durations.json"

# Modules outside CI, run only with --long
LONG_MODULES = {}

# Modules with runners of their own
OWN_RUNNER_MODULES = {"test_noc_smoke": "dv/noc/run_noc_smoke.py", "test_system": "dv/noc/run_system_tests.py"}

# Modules run on a build at another mesh (NX_P, NY_P), each mesh built into a model folder of its own
MESH_MODULES = {"test_mesh2x2": (2, 2)}


def model_dir_of(module):
    return mesh_model_dir(MESH_MODULES.get(module))


def mesh_model_dir(mesh):
    return MODEL_DIR if mesh is None else f"{MODEL_DIR}_{mesh[0]}x{mesh[1]}"


def read_file_list(path, seen=None, base=ROOT):
    """Sources and include folders of a Verilator-style .f file list, relative to base (the repository root)."""
    seen = seen or set()
    sources, includes = [], []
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
                            more, more_inc = read_file_list(full, seen, base)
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


# VPI access for the wrappers' signals and the observation points of the specification only. cocotb's runner
# makes every design signal public, which keeps every intermediate net in the C++ model.
PUBLIC_RULES = (
    'public_flat_rw -module "bfy_noc_tb" -var "*"',
    'public_flat_rw -module "bfy_noc_router" -var "router_link_flit"',
    'public_flat_rw -module "bfy_noc_router" -var "link_router_flit"',
    'public_flat_rw -module "bfy_noc_top" -var "inj_slot"',
)
OUTPUT_SPLIT = 20000
OUTPUT_SPLIT_CFUNCS = 4000

# C++ optimization per class of generated code. The run-time code gets -O1 instead of Verilator's -Os, which
# compiled a sample file of the model in about half the time, and the construction code stays at -O0.
MAKE_OPT = {"OPT_FAST": "-O1", "OPT_GLOBAL": "-O1", "OPT_SLOW": "-O0"}
VERILATOR_WALLTIME = re.compile(r"Verilator: Walltime ([0-9.]+) s")
MAKEFLAGS = os.environ.get("MAKEFLAGS", "")


def write_public_rules(build_dir):
    path = os.path.join(build_dir, "bfy_noc_tb_public.vlt")
    text = "`verilator_config\n" + "\n".join(PUBLIC_RULES) + "\n"

    # Rewrite the file only when it changes, so that Verilator can skip an unchanged build
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            if handle.read() == text:
                return path
    os.makedirs(build_dir, exist_ok=True)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)
    return path


def build(build_dir, sources, includes, toplevel, mesh=None):
    """Verilator and C++ build, at the reset mesh or at mesh (NX_P, NY_P); returns (Verilator seconds, C++ seconds)"""
    import cocotb_tools.runner as cocotb_runner

    # Keep the C++ build to two jobs, as the other builds on this machine share it.
    jobs = min(2, known_issues.cpu_count())
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner = cocotb_runner.get_runner("verilator")
    visibility = ["--no-public-flat-rw", write_public_rules(build_dir)]
    log_path = os.path.join(build_dir, "build.log")

    # Pass the levels through MAKEFLAGS, because the runner starts make without variables of its own
    make_vars = " ".join(f"{name}={value}" for name, value in MAKE_OPT.items())
    os.environ["MAKEFLAGS"] = " ".join(filter(None, [MAKEFLAGS, make_vars]))
    parameters = {} if mesh is None else {"NX_P": mesh[0], "NY_P": mesh[1]}
    size = "" if mesh is None else f" at NX_P={mesh[0]} NY_P={mesh[1]}"
    print(f"building {toplevel}{size} from {len(sources)} files in {os.path.relpath(build_dir, ROOT)}, "
          f"{jobs} jobs, {make_vars}", flush=True)
    start = time.time()
    cpu_start = resource.getrusage(resource.RUSAGE_CHILDREN)
    runner.build(
        sources=sources,
        includes=includes,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        parameters=parameters,
        build_args=visibility + [
            "--assert",
            "-Wno-fatal",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-O2",
            "-Wno-SYNCASYNCNET",
            "-Wno-UNUSEDPARAM",
            "--output-split", str(OUTPUT_SPLIT),
            "--output-split-cfuncs", str(OUTPUT_SPLIT_CFUNCS),
            "--build-jobs", str(jobs),
        ],
        timescale=("1ps", "1ps"),
        always=False,
        log_file=log_path,
    )
    total = time.time() - start
    cpu_end = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (cpu_end.ru_utime - cpu_start.ru_utime) + (cpu_end.ru_stime - cpu_start.ru_stime)

    # Split the time at Verilator's own report
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        found = VERILATOR_WALLTIME.findall(handle.read())
    if not found:
        raise RuntimeError(f"no Verilator report in {os.path.relpath(log_path, ROOT)}")
    verilate = float(found[-1])
    cpp_files = len(glob.glob(os.path.join(build_dir, "*.cpp")))
    print(f"build took {total:.0f} s: Verilator {verilate:.0f} s, C++ {total - verilate:.0f} s "
          f"({cpp_files} C++ files), {cpu:.0f} CPU seconds", flush=True)
    return verilate, total - verilate


# Deliberate test bugs, applied to a copy of rtl/ only
MUTANTS = os.path.join(TESTS_DIR, "cases", "mutants.tsv")
MUTANT_CYCLE_LIMIT = 15_000
OPERATORS = (
    (" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "), (" >= ", " > "), (" > ", " >= "),
    (" < ", " <= "), (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("(!", "("),
)


def load_mutant(ident):
    with open(MUTANTS, encoding="utf-8") as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row["id"] == str(ident):
            return row
    raise SystemExit(f"mutant {ident} is not in {os.path.relpath(MUTANTS, ROOT)}")


def apply_mutant(row, copy_root):
    """Copies rtl/ under copy_root and plants the fault there; returns a description without RTL text"""
    import random
    import shutil

    target = os.path.join(copy_root, "rtl")
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), target)
    path = os.path.join(copy_root, row["file"])
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    if row["kind"] == "text":
        old, new = (row[name].replace("\\n", "\n") for name in ("old", "new"))
        if text.count(old) != 1:
            raise SystemExit(f"mutant {row['id']}: the old text occurs {text.count(old)} times in {row['file']}")
        text = text.replace(old, new)
        where = f"{row['file']}, text replaced"
    else:
        lines = text.split("\n")
        candidates = [number for number, line in enumerate(lines)
                      if not line.strip().startswith("//") and any(old in line.split("//")[0]
                                                                   for old, _ in OPERATORS)]
        number = random.Random(int(row["old"])).choice(candidates)
        old, new = next((old, new) for old, new in OPERATORS if old in lines[number].split("//")[0])
        lines[number] = lines[number].replace(old, new, 1)
        text = "\n".join(lines)
        where = f"{row['file']} line {number + 1}, '{old.strip()}' to '{new.strip()}'"
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)
    return where


def parameter_names(function):
    """Test-name suffixes of a single-option cocotb.parametrize, or None when they cannot be read here"""
    for decorator in function.decorator_list:
        if not (isinstance(decorator, ast.Call) and ast.unparse(decorator.func) == "cocotb.parametrize"):
            continue
        if decorator.args or len(decorator.keywords) != 1:
            return None
        option = decorator.keywords[0]
        try:
            values = list(eval(compile(ast.Expression(option.value), "<parametrize>", "eval"), {}))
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

    # Keep X and Z values an error wherever the environment reads a signal
    os.environ.pop("COCOTB_RESOLVE_X", None)
    build_dir = os.path.join(build_dir, model_dir_of(module))
    runner = get_runner("verilator")
    runner.test(
        test_module=module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=os.path.join(test_dir, "results.xml"),
        seed=SEED,
        plusargs=["+verilator+rand+reset+1"],
        test_filter=testcase,
    )


# pytest suites of the environment and the reference model, with their test-name prefixes
UNIT_SUITES = (
    ("noc_env", "NoC environment", os.path.join("dv", "noc", "env", "tests")),
    ("noc_model", "NoC model", os.path.join("dv", "noc", "model", "tests")),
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
    parser.add_argument("-j", "--jobs", type=int, default=min(2, known_issues.cpu_count()))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "noc_tests"),
                        help="folder for the build and the logs, held by one run at a time")
    parser.add_argument("--file-list", default=os.path.join(ROOT, "rtl", "bfy_noc.f"))
    parser.add_argument("--sva-list", default=os.path.join(ROOT, "rtl", "bfy_noc_sva.f"),
                        help="checker modules bound into the design, compiled when the list exists")
    parser.add_argument("--toplevel", default=TOPLEVEL)
    parser.add_argument("--no-unit", action="store_true", help="skip the environment and model unit tests")
    parser.add_argument("--reuse-build", action="store_true",
                        help="run on the executable already in the build folder, without building")
    parser.add_argument("--mutant", default=None,
                        help="run against a copy of rtl/ with this deliberate test bug of tests/cases/mutants.tsv")
    parser.add_argument("--simulate", default=None, help=argparse.SUPPRESS)
    parser.add_argument("--test-dir", default=None, help=argparse.SUPPRESS)
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)
    mutant = None
    if args.mutant and not args.simulate:
        mutant = load_mutant(args.mutant)
        if args.build_dir == parser.get_default("build_dir"):
            build_dir = os.path.join(build_dir, f"mutant_{mutant['id']}")
        args.no_unit = True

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

    # Plant the deliberate test bug in a copy of rtl/
    if mutant is not None:
        where = apply_mutant(mutant, build_dir)
        print(f"mutant {mutant['id']} ({mutant['unit']}): {mutant['fault']}; {where}", flush=True)

        # Stop a test that a mutant stalls well before its own watchdog
        os.environ["NOC_CYCLE_LIMIT"] = str(MUTANT_CYCLE_LIMIT)
        product_rtl = os.path.join(ROOT, "rtl") + os.sep
        copy_rtl = os.path.join(build_dir, "rtl") + os.sep
        args.file_list = args.file_list.replace(product_rtl, copy_rtl)
        args.sva_list = args.sva_list.replace(product_rtl, copy_rtl)

    # Select the modules, leaving the long ones out unless asked for
    modules = sorted(
        os.path.splitext(os.path.basename(path))[0]
        for path in glob.glob(os.path.join(TESTS_DIR, "test_*.py"))
        if fnmatch.fnmatchcase(os.path.splitext(os.path.basename(path))[0], args.pattern)
    )
    for module in [name for name in modules if name in OWN_RUNNER_MODULES]:
        print(f"not run here: {module}, run by {OWN_RUNNER_MODULES[module]}", flush=True)
        modules.remove(module)
    if not args.long:
        for module in [name for name in modules if name in LONG_MODULES]:
            print(f"not run: {module}, outside CI ({LONG_MODULES[module]}), run it with --long", flush=True)
            modules.remove(module)
    base = build_dir if mutant is not None else ROOT
    if not modules:
        outcomes.append(("select", "fail", f"no test module matches {args.pattern}"))
    elif not os.path.exists(args.file_list):
        outcomes.append(("build", "fail", f"file list {os.path.relpath(args.file_list, ROOT)} not found"))
    else:
        sources, includes = read_file_list(args.file_list, base=base)
        if os.path.exists(args.sva_list):
            more, more_includes = read_file_list(args.sva_list, base=base)
            sources += [path for path in more if path not in sources]
            includes += more_includes
            print(f"checker list {os.path.relpath(args.sva_list, ROOT)} included", flush=True)
        else:
            print(f"checker list {os.path.relpath(args.sva_list, ROOT)} not present, design assertions only", flush=True)
        testbench = os.path.join(NOC_DIR, "tb", "bfy_noc_tb.sv")

        # Build each mesh that a selected module needs
        for mesh in sorted({MESH_MODULES.get(module) for module in modules}, key=str):
            folder = mesh_model_dir(mesh)
            model_dir = os.path.join(build_dir, folder)
            try:
                if args.reuse_build and os.path.exists(os.path.join(model_dir, args.toplevel)):
                    print(f"not built: reusing {os.path.relpath(os.path.join(model_dir, args.toplevel), ROOT)}",
                          flush=True)
                else:
                    build(model_dir, sources + [testbench], includes, args.toplevel, mesh)
            except Exception as error:  # noqa: BLE001
                name = "build" if mesh is None else f"build_{mesh[0]}x{mesh[1]}"
                outcomes.append((name, "fail", f"Verilator build failed: {error}"))
                modules = [module for module in modules if model_dir_of(module) != folder]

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
    cycles = 0
    caught = []
    print(f"running {len(jobs)} jobs from {len(modules)} test modules on {args.jobs} workers", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, module, label, test_filter, build_dir, args.toplevel)
                   for module, label, test_filter in jobs]
        for future in concurrent.futures.as_completed(futures):
            label, results, elapsed, log_path = future.result()
            durations[label] = round(elapsed, 1)
            for name, status, note in results:
                tally.record(name, status == "pass", note)
                found = re.match(r"(\d+) cycles", note)
                cycles += int(found.group(1)) if found else 0
                if status != "pass" and "time-out" not in note:
                    caught.append(name)
            print(f"{RUNNER}: {label} finished in {elapsed:.0f} s, log {os.path.relpath(log_path, ROOT)}", flush=True)
    print(f"{RUNNER}: jobs took {time.time() - start:.0f} s of wall time, {cycles} simulated cycles", flush=True)
    with open(durations_path, "w", encoding="utf-8") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    lock.close()

    # A mutant is caught by a failing test; a build error or a wall-clock time-out catches nothing
    if mutant is not None:
        verdict = f"caught by {len(caught)} tests: {', '.join(sorted(caught))}" if caught else "not caught"
        if not jobs:
            verdict = "no verdict, nothing was run"
        print(f"mutant {mutant['id']} ({mutant['unit']}): {verdict}", flush=True)
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
