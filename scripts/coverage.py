#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL"""

import argparse
import concurrent.futures
import hashlib
import importlib.util
import io
import itertools
import json
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import known_issues  # noqa: E402

TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
DESIGN_LIST = ROOT / "rtl" / "bfy_dmc.f"
COVER_SOURCE = ROOT / "rtl" / "sva" / "bfy_dmc_cover.sv"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# Verilator testbench runners; the C header check builds no RTL
RUNNERS = {
    "top": "dv/run_tests.py",
    "sched": "dv/unit/sched/run_sched_tests.py",
    "arbiter": "dv/unit/arbiter/run_arbiter_tests.py",
    "refresh": "dv/unit/refresh/run_refresh_tests.py",
    "port": "dv/unit/port/run_port_tests.py",
    "datapath": "dv/unit/datapath/run_datapath_tests.py",
    "apb": "dv/unit/apb/run_apb_tests.py",
}

# Verilator 5 writes these point types under --coverage-line.
KINDS = {"line": "lines", "branch": "branches"}

# Sources whose content the coverage data depends on
TREE_PARTS = ("rtl", "dv", "scripts")
TREE_SKIP = ("__pycache__", "sim_build", "build")
TREE_SKIP_SUFFIXES = (".pyc", ".vcd", ".fst", "results.xml")


def instrument(build_root, name):
    """Make every cocotb Verilator runner build with coverage and write its data into the build folder."""
    import cocotb_tools.runner as cocotb_runner

    # Cap the C++ build jobs by nproc, because cocotb's own cap ignores taskset.
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = known_issues.cpu_count() if name == "top" else min(4, known_issues.cpu_count())
    plain_get_runner = cocotb_runner.get_runner
    data_dir = build_root / "data" / name
    data_dir.mkdir(parents=True, exist_ok=True)
    numbers = itertools.count()

    def get_runner(simulator):
        runner = plain_get_runner(simulator)
        build, test = runner.build, runner.test

        def build_with_coverage(*args, build_args=(), **kwargs):
            return build(*args, build_args=[*build_args, *COVERAGE_ARGS], **kwargs)

        def test_with_coverage(*args, plusargs=(), **kwargs):
            data = data_dir / f"{name}_{next(numbers)}.dat"
            return test(*args, plusargs=[*plusargs, f"+verilator+coverage+file+{data}"], **kwargs)

        runner.build = build_with_coverage
        runner.test = test_with_coverage
        return runner

    cocotb_runner.get_runner = get_runner


def tree_fingerprint():
    """Hash of every source file the runners read, to tell data of this checkout from stale data."""
    digest = hashlib.sha256()
    for part in TREE_PARTS:
        for folder, subfolders, names in os.walk(ROOT / part):
            subfolders[:] = sorted(item for item in subfolders if item not in TREE_SKIP)
            for name in sorted(names):
                if name.endswith(TREE_SKIP_SUFFIXES):
                    continue
                path = Path(folder) / name
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0")
                digest.update(path.read_bytes() + b"\0")
    return digest.hexdigest()


class Watch(io.TextIOBase):
    """Pass output through and keep a copy, for the summary and the job count."""

    def __init__(self, stream):
        self.stream = stream
        self.text = []

    def write(self, text):
        self.text.append(text)
        return self.stream.write(text)

    def flush(self):
        self.stream.flush()


def stamp_path(build_root, name):
    return build_root / "data" / f"{name}.json"


def clear_runner_data(build_root, name):
    stale = list((build_root / "data" / name).glob("*.dat"))
    if name == "top":
        stale += list((build_root / "top").glob("run_*/coverage.dat"))
    stale.append(stamp_path(build_root, name))
    for path in stale:
        path.unlink(missing_ok=True)


def run_runner(name, build_root, jobs, unit_suites=False):
    """Child process: one runner, unchanged except for coverage and its build folder.

    The stamp written at the end records the checkout the data was built
    from, the runner's summary and, for the top level, its job count.
    """
    tree = tree_fingerprint()
    clear_runner_data(build_root, name)
    watch = Watch(sys.stdout)
    sys.stdout = watch
    try:
        code = run_runner_module(name, build_root, jobs, unit_suites)
    finally:
        sys.stdout = watch.stream
    text = "".join(watch.text)
    jobs_run = re.findall(r"running (\d+) jobs", text)
    stamp = {
        "runner": name,
        "tree": tree,
        "tree_after": tree_fingerprint(),
        "exit": code,
        "summary": known_issues.last_summary(text),
        "jobs": int(jobs_run[-1]) if jobs_run else None,
    }
    stamp_path(build_root, name).parent.mkdir(parents=True, exist_ok=True)
    stamp_path(build_root, name).write_text(json.dumps(stamp, indent=1) + "\n", encoding="utf-8")
    return code


def run_runner_module(name, build_root, jobs, unit_suites):
    script = RUNNERS[name]
    build_dir = build_root / name
    instrument(build_root, name)
    spec = importlib.util.spec_from_file_location(f"coverage_{name}", ROOT / script)
    module = importlib.util.module_from_spec(spec)
    sys.path.insert(0, str((ROOT / script).parent))
    spec.loader.exec_module(module)
    # Pass the build folder as an option where the runner has one, else through its BUILD constant.
    sys.argv = [str(ROOT / script)]
    if "--build-dir" in (ROOT / script).read_text(encoding="utf-8"):
        sys.argv += ["--build-dir", str(build_dir)]
    module.BUILD = build_dir
    if name == "top":
        # Top-level modules simulate in child processes that keep the
        # default data file, coverage.dat in each module's run folder.
        sys.argv += ["--jobs", str(jobs)]
        if not unit_suites:
            sys.argv.append("--no-unit")
    return module.main()


def launch(name, build_root, jobs):
    log = build_root / f"{name}.log"
    start = time.time()
    command = [sys.executable, __file__, "--runner", name, "--build-dir", str(build_root), "--jobs", str(jobs)]
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, check=False)
    counts = known_issues.last_summary(log.read_text(encoding="utf-8", errors="replace"))
    summary = known_issues.summary_line(*counts) if counts else "no summary line"
    return name, result.returncode, summary, time.time() - start, log


def data_files(build_root):
    """Coverage data per runner; a runner without data has a missing entry."""
    found = {}
    for name in RUNNERS:
        files = sorted((build_root / "data" / name).glob("*.dat"))
        if name == "top":
            files += sorted((build_root / "top").glob("run_*/coverage.dat"))
        found[name] = files
    return found


def check_data(build_root, found):
    """Judge each runner's data by its stamp: present, complete and built from this checkout."""
    tree = tree_fingerprint()
    outcomes = []
    for name, files in found.items():
        path = stamp_path(build_root, name)
        if not path.exists():
            outcomes.append((f"data from {name}", False, f"no stamp, the runner did not finish ({len(files)} data files)"))
            continue
        try:
            stamp = json.loads(path.read_text(encoding="utf-8"))
            problems = []
            if stamp["tree"] != tree:
                problems.append("built from other sources than this checkout")
            if stamp["tree_after"] != stamp["tree"]:
                problems.append("sources changed while the runner ran")
            if not stamp["summary"]:
                problems.append("the runner printed no summary line")
            if not files:
                problems.append("no data files")
            if name == "top" and (stamp["jobs"] is None or len(files) < stamp["jobs"]):
                problems.append(f"{len(files)} data files for {stamp['jobs'] or 'an unknown number of'} jobs")
        except (ValueError, KeyError, TypeError) as error:
            problems = [f"stamp not readable: {error}"]
        note = "; ".join(problems) if problems else f"{len(files)} data files"
        outcomes.append((f"data from {name}", not problems, note))
    return outcomes


def parse_points(path):
    """Coverage points of a merged data file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, _, count = raw.rstrip("\n")[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            points.append((fields, int(count)))
    if not points:
        raise SystemExit(f"{path} holds no coverage points")
    return points


def design_files():
    files = []
    for raw in DESIGN_LIST.read_text(encoding="utf-8").splitlines():
        line = raw.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files.append(line)
    return files


def read_exclusions():
    """File ranges and cover points excluded, each with its reason."""
    ranges, covers, problems = [], {}, []
    if not EXCLUSIONS.exists():
        return ranges, covers, [f"{EXCLUSIONS.relative_to(ROOT)} is missing"]
    for number, raw in enumerate(EXCLUSIONS.read_text(encoding="utf-8").splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        cover = re.fullmatch(r"cover:(\w+)\s+(.+)", line)
        span = re.fullmatch(r"([\w/.]+\.sv):(\d+)(?:-(\d+))?\s+\"([^\"]+)\"\s+(.+)", line)
        if cover:
            covers[cover.group(1)] = cover.group(2)
        elif span:
            path, first, last, text, reason = span.groups()
            source = (ROOT / path).read_text(encoding="utf-8").splitlines() if (ROOT / path).exists() else []
            if int(first) > len(source) or text not in source[int(first) - 1]:
                problems.append(f"exclusion line {number}: {path}:{first} no longer reads \"{text}\"")
                continue
            ranges.append((path, int(first), int(last or first), reason))
        else:
            problems.append(f"exclusion line {number} is not understood: {line}")
    return ranges, covers, problems


def compress(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{first}" if first == last else f"{first}-{last}" for first, last in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>18}"


def report(merged, outcomes):
    points = parse_points(merged)
    files = design_files()
    ranges, cover_exclusions, problems = read_exclusions()
    used_ranges = set()

    # Merge each line point over every build and instance.
    lines = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        path = os.path.relpath(fields.get("f", ""), ROOT) if os.path.isabs(fields.get("f", "")) else fields.get("f", "")
        if fields.get("t") == "user":
            if "u_bfy_dmc_cover" in fields.get("h", ""):
                covers[fields["o"]] += count
            continue
        if fields.get("t") not in KINDS or path not in files:
            continue
        key = (path, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""), fields.get("S", fields["l"]))
        lines[key] += count

    per_file = {path: {"lines": [0, 0], "branches": [0, 0], "missed": set()} for path in files}
    reached_exclusions = []
    for (path, line, _, kind, label, _), count in lines.items():
        excluded = [index for index, (xpath, first, last, _) in enumerate(ranges) if xpath == path and first <= line <= last]
        if excluded:
            used_ranges.update(excluded)
            if count:
                reached_exclusions.append(f"{path}:{line} is excluded but was reached {count} times")
            continue
        entry = per_file[path]
        entry[KINDS[kind]][1] += 1
        entry[KINDS[kind]][0] += bool(count)
        if not count:
            entry["missed"].add((kind, label, line))

    print("\n== line and branch points per design file, hit in any build")
    print(f"{'file':44} {'lines':>18} {'branches':>18}")
    totals = [0, 0, 0, 0]
    for path in files:
        entry = per_file[path]
        hit, total = entry["lines"]
        branch_hit, branch_total = entry["branches"]
        totals = [totals[0] + hit, totals[1] + total, totals[2] + branch_hit, totals[3] + branch_total]
        print(f"{path:44} {figure(hit, total)} {figure(branch_hit, branch_total)}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':44} {figure(totals[0], totals[1])} {figure(totals[2], totals[3])}")

    print("\n== missed points per design file, by first line and Verilator's kind")
    for path in files:
        kinds = defaultdict(set)
        for kind, label, line in per_file[path]["missed"]:
            kinds[f"{kind} {label}"].add(line)
        if kinds:
            print(f"{path}: " + "; ".join(f"{name} at {compress(numbers)}" for name, numbers in sorted(kinds.items())))

    print("\n== exclusions")
    for index, (path, first, last, reason) in enumerate(ranges):
        state = "" if index in used_ranges else " (matches no coverage point)"
        print(f"{path}:{first}-{last}{state}: {reason}")
    for name, reason in cover_exclusions.items():
        print(f"cover {name}: {reason}")

    print("\n== cover points")
    labels = set(re.findall(r"^\s*(c_\w+)\s*:", COVER_SOURCE.read_text(encoding="utf-8"), re.MULTILINE))
    results = []
    for label in sorted(labels - set(covers)):
        results.append((f"cover {label}", False, "declared but absent from the coverage data"))
    for name in sorted(covers):
        count = covers[name]
        if name in cover_exclusions:
            print(f"excluded {name}: {count} hits, {cover_exclusions[name]}")
            if count:
                results.append((f"cover {name}", False, f"excluded as unreachable but hit {count} times"))
            continue
        print(f"{'hit   ' if count else 'MISSED'} {name}: {count}")
        results.append((f"cover {name}", count > 0, f"{count} hits"))
    for name in cover_exclusions:
        if name not in covers:
            results.append((f"cover exclusion {name}", False, "names no cover point"))

    results.append(("line coverage", line_total >= TARGET and totals[1] > 0, f"{line_total:.1f}% against {TARGET:.0f}%"))
    results.append(("branch coverage", branch_total >= TARGET and totals[3] > 0, f"{branch_total:.1f}% against {TARGET:.0f}%"))
    for index, (path, first, last, _) in enumerate(ranges):
        if index not in used_ranges:
            results.append((f"exclusion {path}:{first}-{last}", False, "matches no coverage point"))
    for text in reached_exclusions + problems:
        results.append(("exclusions", False, text))
    results += outcomes
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "cov")
    parser.add_argument("--jobs", type=int, default=known_issues.cpu_count())
    parser.add_argument("--from-tests", action="store_true",
                        help="report the data that make test left in the build folder, run nothing")
    parser.add_argument("--runner", choices=list(RUNNERS),
                        help="run one runner with coverage and stamp its data, as make test does")
    parser.add_argument("--unit-suites", action="store_true",
                        help="with --runner top, also run the environment and model pytest suites")
    args = parser.parse_args()
    build_root = args.build_dir.resolve()

    if args.runner:
        return run_runner(args.runner, build_root, args.jobs, args.unit_suites)

    # Run every runner at once, the top level first because it takes longest.
    started = time.time()
    build_root.mkdir(parents=True, exist_ok=True)
    if args.from_tests:
        print(f"coverage: reading the data of the test run in {os.path.relpath(build_root, ROOT)}", flush=True)
    else:
        for name in RUNNERS:
            clear_runner_data(build_root, name)
        print(f"coverage: running {len(RUNNERS)} runners with coverage into {os.path.relpath(build_root, ROOT)}", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(RUNNERS)) as pool:
            futures = [pool.submit(launch, name, build_root, args.jobs) for name in RUNNERS]
            for future in concurrent.futures.as_completed(futures):
                name, code, summary, elapsed, log = future.result()
                print(f"coverage: {name} finished in {elapsed:.0f} s, tests {summary}, exit {code}, "
                      f"log {os.path.relpath(log, ROOT)}", flush=True)

    found = data_files(build_root)
    outcomes = check_data(build_root, found)
    inputs = [str(path) for files in found.values() for path in files]
    merged = build_root / "merged.dat"
    if not inputs:
        print("coverage: no coverage data was found")
        for name, _, note in outcomes:
            print(f"FAIL {name}: {note}")
        print(known_issues.summary_line(0, len(RUNNERS)))
        return 1
    print(f"coverage: merging {len(inputs)} data files", flush=True)
    try:
        subprocess.run(["verilator_coverage", "--write", str(merged), *inputs], check=True)
        subprocess.run(["verilator_coverage", "--write-info", str(build_root / "merged.info"), str(merged)], check=True)
        subprocess.run(["verilator_coverage", "--annotate", str(build_root / "annotated"), "--annotate-min", "1",
                        str(merged)], check=True, stdout=subprocess.DEVNULL)
        results = report(merged, outcomes)
    except (OSError, subprocess.CalledProcessError, SystemExit) as error:
        print(f"coverage: merging or reading the data failed: {error}")
        print(known_issues.summary_line(0, 1))
        return 1
    print("\n== targets")
    for name, passed, note in results:
        print(f"{'PASS' if passed else 'FAIL'} {name}: {note}")
    passed = sum(1 for _, ok, _ in results if ok)
    failed = len(results) - passed
    print(f"coverage: finished in {time.time() - started:.0f} s")
    print(known_issues.summary_line(passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
