"""Known-issues list reader shared by the test runners.

API
    load(path=KNOWN_ISSUES) -> KnownIssues
        Reads dv/known_issues.txt. A malformed line, an unknown kind or an
        entry without a reason raises KnownIssuesError.
    KnownIssues.test_reason(runner, test) -> reason or None
        Reason of the first test entry whose pattern (fnmatch wildcards)
        matches "runner.test".
    KnownIssues.tests, .targets, .features
        Entries in file order as (name, reason) pairs.
    Tally(runner, issues)
        record(test, passed, note="") prints one result line and counts it.
        A listed test that fails is counted as a known issue, not a
        failure; a listed test that passes is reported as passing.
        broken(what) counts a failure that has no test name (build error,
        crash, missing results).
        finish() prints the entries of this runner that matched no test,
        then the summary line "N passed, M failed, K known issues", and
        returns the exit code (1 when anything failed that is not listed).
    open_tally(runner) -> Tally, or None when the list cannot be read
        In that case it prints the error and a summary line with one
        failure, so that the runner only has to exit with 1.
    summary_line(passed, failed, known=None) -> the summary line
    last_summary(text) -> (passed, failed) of the last summary line in a
        runner's output, None when it printed none. A "runner: " prefix is
        allowed.
    cpu_count() -> CPUs this process may run on, as nproc counts them
    read_results(path) -> [(test name, passed)]
        Test cases of a cocotb or pytest results file; a skipped test
        counts as failed. A missing file gives an empty list.
"""

import fnmatch
import os
import re
import xml.etree.ElementTree as ElementTree

KNOWN_ISSUES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_issues.txt")
KINDS = ("test", "target", "feature")
SUMMARY = re.compile(r"^(?:[\w-]+: )?(\d+) passed, (\d+) failed\b", re.MULTILINE)


class KnownIssuesError(Exception):
    pass


class KnownIssues:
    def __init__(self, entries):
        self.tests = [(name, reason) for kind, name, reason in entries if kind == "test"]
        self.targets = [(name, reason) for kind, name, reason in entries if kind == "target"]
        self.features = [(name, reason) for kind, name, reason in entries if kind == "feature"]

    def test_reason(self, runner, test):
        full = f"{runner}.{test}"
        for pattern, reason in self.tests:
            if fnmatch.fnmatchcase(full, pattern):
                return reason
        return None

    def runner_tests(self, runner):
        return [(pattern, reason) for pattern, reason in self.tests if pattern.startswith(runner + ".")]


def load(path=KNOWN_ISSUES):
    if not os.path.exists(path):
        raise KnownIssuesError(f"{os.path.basename(path)} not found")
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            where = f"{os.path.basename(path)} line {number}"
            if parts[0] not in KINDS:
                raise KnownIssuesError(f"{where}: kind {parts[0]!r} is not one of {', '.join(KINDS)}")
            if len(parts) < 3 or not parts[2].strip():
                raise KnownIssuesError(f"{where}: {' '.join(parts[:2])} has no reason")
            kind, name, reason = parts[0], parts[1], parts[2].strip()
            if kind == "test" and "." not in name:
                raise KnownIssuesError(f"{where}: test {name} does not name its runner as <runner>.<test>")
            entries.append((kind, name, reason))
    return KnownIssues(entries)


class Tally:
    def __init__(self, runner, issues):
        self.runner = runner
        self.issues = issues
        self.passed = 0
        self.failed = 0
        self.known = 0
        self.names = []

    def record(self, test, passed, note=""):
        self.names.append(test)
        reason = self.issues.test_reason(self.runner, test)
        extra = f", {note}" if note else ""
        if passed:
            self.passed += 1
            listed = " (listed as a known issue, now passing)" if reason else ""
            print(f"{self.runner}: PASS {test}{listed}{extra}", flush=True)
        elif reason:
            self.known += 1
            print(f"{self.runner}: FAIL {test} (known issue: {reason}){extra}", flush=True)
        else:
            self.failed += 1
            print(f"{self.runner}: FAIL {test}{extra}", flush=True)

    def broken(self, what):
        self.failed += 1
        print(f"{self.runner}: FAIL {what}", flush=True)

    def finish(self):
        for pattern, _ in self.issues.runner_tests(self.runner):
            if not any(fnmatch.fnmatchcase(f"{self.runner}.{name}", pattern) for name in self.names):
                print(f"{self.runner}: known issue {pattern} matched no test of this run", flush=True)
        print(summary_line(self.passed, self.failed, self.known), flush=True)
        return 1 if self.failed else 0


def open_tally(runner):
    try:
        return Tally(runner, load())
    except KnownIssuesError as error:
        print(f"{runner}: known-issues list: {error}", flush=True)
        print(summary_line(0, 1, 0), flush=True)
        return None


def summary_line(passed, failed, known=None):
    line = f"{passed} passed, {failed} failed"
    return line if known is None else f"{line}, {known} known issues"


def last_summary(text):
    found = SUMMARY.findall(text)
    if not found:
        return None
    passed, failed = found[-1]
    return int(passed), int(failed)


def cpu_count():
    # Count only the CPUs this process may run on, as nproc does, because
    # os.cpu_count() also counts those that taskset or a cgroup cpuset exclude.
    return len(os.sched_getaffinity(0))


def read_results(path):
    if not os.path.exists(path):
        return []
    results = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failed = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        results.append((case.get("name"), not failed))
    return results
