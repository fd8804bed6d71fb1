#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the listed simulation tests
# =============================================================================
"""Builds every test bench named in dv/tests/*.list once with Verilator,
runs each listed test, and prints one line per test and a closing count.

A list line reads: <name> <file list> <top module> [plusargs...]
Tests named in dv/tests/known_issues.txt run and are reported. The failure of
such a test does not fail the run when its log shows the one failed result
that its entry names and nothing else (excuse() below). A known-issue test
that passes is reported so that its entry can be removed.

The runs of dv/tests/planted.lst repeat a known-issue test with a deliberate
testbench error. Each must fail and must be refused by the entry of that test.

With --four-state CMD the tests of dv/tests/four_state.lst run as well, in a
four-state simulator: CMD is the simulator's command, and a +random_start
word in a line is replaced by the words of --random-start. An empty --lists
leaves out the other lists.

With --coverage the benches are built with line and user coverage and every
test writes its own data file, which the coverage run can take instead of
running the test again. Tests named by --plain are left out of coverage: they
run on a second build of their bench without it, which runs faster.
"""

import argparse
import collections
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import statistics
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIST_DIR = ROOT / "dv" / "tests"
KNOWN = LIST_DIR / "known_issues.txt"
PLANTED = LIST_DIR / "planted.lst"
SECONDS = ROOT / "dv" / "scripts" / "test_seconds.tsv"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2",
]
# Ungrouped output spreads the largest bench over every job.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-groups", "0",
                  "dv/coverage/coverage.vlt"]


def read_lists(pattern, paths, extra_plusargs=()):
    tests = []
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path.name}:{number}: expected <name> <file list> <top>")
            name, flist, top = fields[0], fields[1], fields[2]
            if pattern and not re.search(pattern, name):
                continue
            tests.append((name, flist, top, fields[3:] + list(extra_plusargs)))
    return tests


# =============================================================================
# Known issues
# =============================================================================

KNOWN_LINE = re.compile(r"^(\w+)\s+([a-z][a-z0-9_]*)\s+(\S.*)$")
CLOSING = re.compile(r"^TEST FAILED (\d+) errors, (\d+) missed targets\s*$", re.M)
VERDICT = re.compile(r"^TEST (PASSED|FAILED)", re.M)
RESULT_FAILED = re.compile(r"^RESULT (\S+) .*\bFAIL\b", re.M)
MISSED_LINE = re.compile(r"^ERROR \S+ test=\S* seed=\d+: target missed: ")
SUPPRESSED_LINE = "ERROR further messages suppressed"
SIMULATOR_ERROR = re.compile(r"^(\[[^\]]*\]\s*)?%?(Error|Fatal|ERROR|FATAL)\b")

Known = collections.namedtuple("Known", "result reason")
Summary = collections.namedtuple("Summary", "ended errors missed failed stray")


def every_test_name():
    paths = [*LIST_DIR.glob("*.list"), LIST_DIR / "four_state.lst"]
    return {test[0] for test in read_lists("", paths)}


def read_known():
    """Entries of known_issues.txt by test: the RESULT key excused and the reason."""
    if not KNOWN.exists():
        sys.exit(f"{KNOWN.name} is missing")
    names = every_test_name()
    known = {}
    for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_LINE.match(line)
        if not match:
            sys.exit(f"{KNOWN.name}:{number}: expected <test> <result key> <reason>")
        name, result, reason = match.groups()
        if name not in names:
            sys.exit(f"{KNOWN.name}:{number}: {name} is in no test list")
        if name in known:
            sys.exit(f"{KNOWN.name}:{number}: {name} is listed twice")
        known[name] = Known(result, reason)
    return known


# The closing line is printed only at the normal end of a top-level run, so a
# hang, a stop at the error limit or an assertion leaves it out.
def read_summary(text):
    closing = CLOSING.search(text)
    failed = RESULT_FAILED.findall(text)
    if not closing or len(VERDICT.findall(text)) != 1:
        return Summary(False, 0, 0, failed, [])
    stray = [number for number, line in enumerate(text[:closing.start()].splitlines(), 1)
             if SIMULATOR_ERROR.match(line) and not MISSED_LINE.match(line)
             and line != SUPPRESSED_LINE]
    return Summary(True, int(closing.group(1)), int(closing.group(2)), failed, stray)


def excuse(log, code, result):
    """None when the log of a failed run shows that RESULT result failed and
    nothing else did, otherwise the reason the failure is not excused."""
    if code == "timeout":
        return "timed out"
    if not isinstance(code, int) or code <= 0:
        return f"exit {code}"
    if not log.exists():
        return "no log"
    summary = read_summary(log.read_text(errors="replace"))
    if not summary.ended:
        return "no closing summary, the run stopped early"
    if summary.stray:
        return f"an error other than a missed target on line {summary.stray[0]} of the log"
    others = sorted({key for key in summary.failed if key != result})
    if others:
        return f"RESULT {' '.join(others)} failed"
    if result not in summary.failed:
        return f"no failed RESULT {result} line"
    if summary.errors != summary.missed:
        return f"{summary.errors - summary.missed} errors besides missed targets"
    if summary.missed != len(summary.failed):
        return f"{summary.missed} missed targets for {len(summary.failed)} failed RESULT lines"
    return None


def read_planted(pattern, tests, known):
    """Runs of dv/tests/planted.lst as tests, and the listed test of each."""
    if not PLANTED.exists():
        sys.exit(f"{PLANTED.name} is missing")
    by_name = {test[0]: test for test in tests}
    runs, listed = [], {}
    for number, line in enumerate(PLANTED.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3 or not all(field.startswith("+") for field in fields[2:]):
            sys.exit(f"{PLANTED.name}:{number}: expected <name> <listed test> <plusargs>")
        name, base = fields[0], fields[1]
        if base not in by_name or base not in known:
            sys.exit(f"{PLANTED.name}:{number}: {base} is not a listed known-issue test")
        if name in by_name or name in listed:
            sys.exit(f"{PLANTED.name}:{number}: {name} is already a test name")
        listed[name] = base
        if not pattern or re.search(pattern, name):
            _, flist, top, plusargs = by_name[base]
            runs.append((name, flist, top, plusargs + fields[2:]))
    return runs, listed


def build_key(flist, top):
    return re.sub(r"[^A-Za-z0-9_]", "_", f"{flist}_{top}")


# The C++ of the largest bench is compiled for speed (OPT_FAST), which takes
# longer to build and about a third less time to run.
def build(flist, top, plain, build_dir, jobs, extra, fast=False):
    obj = build_dir / (build_key(flist, top) + ("_plain" if plain else ""))
    if plain:
        extra = [flag for flag in extra if flag not in COVERAGE_FLAGS]
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    if fast:
        extra = [*extra, "--MAKEFLAGS", "OPT_FAST=-O2"]
    cmd = ["verilator", *VERILATOR_FLAGS, *extra, "-j", str(jobs),
           "--top-module", top, "-f", flist, "-Mdir", str(obj)]
    with log.open("w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0, obj / f"V{top}", log


def build_failed(bench, log):
    """Prints the end of the build log, so that the cause shows in the CI output."""
    print(f"BUILD FAILED {bench[1]} ({bench[0]}), last lines of {os.path.relpath(log, ROOT)}:")
    lines = log.read_text(errors="replace").splitlines()[-30:] if log.exists() else []
    for line in lines or ["(no build log)"]:
        print(f"  | {line}")


def run(name, command, log_dir, timeout):
    log = log_dir / f"{name}.log"
    start = time.time()
    try:
        with log.open("w") as out:
            result = subprocess.run(command,
                                    cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    text = log.read_text(errors="replace")
    passed = (code == 0 and re.search(r"^TEST PASSED\s*$", text, re.M) is not None
              and re.search(r"^(ERROR|%Error)", text, re.M) is None)
    results = re.findall(r"^RESULT .*$", text, re.M)
    return name, passed, code, time.time() - start, results


# =============================================================================
# Scheduling
# =============================================================================

# Seconds of every test and build from dv/scripts/test_seconds.tsv where it
# is present, and from the last run in this folder. They only set the order of
# the work.
def read_seconds(build_dir):
    seconds = {}
    for path in (SECONDS, build_dir / "seconds.tsv"):
        if path.exists():
            for line in path.read_text().splitlines():
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    seconds[fields[0]] = float(fields[1])
    return seconds


def write_seconds(build_dir, measured):
    seconds = read_seconds(build_dir) | measured
    rows = ["# seconds of each test and build, written by dv/scripts/run_tests.py"]
    rows += [f"{name:48} {value:8.1f}" for name, value in sorted(seconds.items())]
    (build_dir / "seconds.tsv").write_text("\n".join(rows) + "\n")


def run_stamp(data):
    return data.with_suffix(".json")


def binary_stamp(binary):
    return hashlib.sha256(binary.read_bytes()).hexdigest()


# The benches and runs share the jobs. The ready task that heads the longest
# chain of work goes first, a build with its longest test, so the top-level
# bench builds first and its long runs start as soon as it is done. The bench
# with the most tests gets every job for its builds, the others build with one.
# With data_dir each run writes its coverage data there, and with reuse a run
# whose record matches the command and the binary is taken as it stands.
def schedule(tests, build_dir, log_dir, jobs, timeout, flags, data_dir=None, reuse=False,
             plain_runs=(), plain=""):
    seconds = read_seconds(build_dir)
    benches = {}
    for test in tests:
        uncovered = bool(plain) and re.search(plain, test[0]) is not None
        benches.setdefault((test[1], test[2], uncovered), []).append(test)
    largest = max(benches, key=lambda bench: len(benches[bench]), default=None)

    def bench_key(bench):
        return build_key(bench[0], bench[1]) + ("_plain" if bench[2] else "")

    def estimate(name, bench):
        known = [seconds[test[0]] for test in benches[bench] if test[0] in seconds]
        return seconds.get(name, statistics.median(known) if known else 60.0)

    ready = [((seconds.get(bench_key(bench), 120.0)
               + max(estimate(test[0], bench) for test in benches[bench]), len(benches[bench])),
              "build", bench)
             for bench in benches]
    ready += [((seconds.get(name, 60.0), 0), "run", (name, command, None, None))
              for name, command in plain_runs]
    outcomes, failed_builds, reused, measured, running = [], [], [], {}, {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while ready or running:
            ready.sort(key=lambda task: task[0])
            while ready and len(running) < jobs:
                _, kind, item = ready.pop()
                if kind == "build":
                    main_bench = item[:2] == largest[:2]
                    future = pool.submit(build, *item, build_dir, jobs if main_bench else 1,
                                         flags, main_bench)
                else:
                    future = pool.submit(run, item[0], item[1], log_dir, timeout)
                running[future] = (kind, item, time.time())
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, start = running.pop(future)
                if kind == "run":
                    outcome = future.result()
                    outcomes.append(outcome)
                    measured[outcome[0]] = outcome[3]
                    if item[2]:
                        run_stamp(item[2]).write_text(json.dumps(
                            {"command": item[1], "binary": item[3], "outcome": outcome}))
                    continue
                ok, binary, log = future.result()
                if ok:
                    # A build with nothing to do keeps the time of the last full one.
                    key = bench_key(item)
                    measured[key] = max(time.time() - start, seconds.get(key, 0.0))
                    print(f"built {item[1]}{' without coverage' if item[2] else ''}"
                          f" in {time.time() - start:.0f} s")
                else:
                    build_failed(item, log)
                    failed_builds.append(item)
                    outcomes += [(test[0], False, "build", 0.0, []) for test in benches[item]]
                    continue
                stamp = binary_stamp(binary)
                for name, _, _, plusargs in benches[item]:
                    command = [str(binary), "+verilator+rand+reset+2", *plusargs]
                    data = None
                    if data_dir and not item[2]:
                        data = data_dir / f"{name}.dat"
                        command.append(f"+verilator+coverage+file+{data}")
                        record = read_stamp(data, command, stamp, timeout) if reuse else None
                        if record:
                            outcomes.append(tuple(record))
                            reused.append(name)
                            continue
                        data.unlink(missing_ok=True)
                        run_stamp(data).unlink(missing_ok=True)
                    ready.append(((estimate(name, item), 0), "run", (name, command, data, stamp)))
    write_seconds(build_dir, measured)
    return outcomes, failed_builds, reused


def read_stamp(data, command, stamp, timeout):
    try:
        record = json.loads(run_stamp(data).read_text())
    except (OSError, ValueError):
        return None
    if (record.get("command") != command or record.get("binary") != stamp
            or not data.exists() or record["outcome"][3] >= timeout):
        return None
    return record["outcome"]


# =============================================================================
# Main
# =============================================================================

def four_state_tests(args):
    tests = []
    for name, flist, top, plusargs in read_lists(args.filter, [LIST_DIR / "four_state.lst"],
                                                 args.plusarg):
        words = []
        for word in plusargs:
            words += args.random_start.split() if word == "+random_start" else [word]
        tests.append((name, [*args.four_state.split(), "-f", flist, "--top", top, *words]))
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--build-dir", default="build/sim")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every selected test")
    parser.add_argument("--coverage", action="store_true",
                        help="coverage builds, one data file a test")
    parser.add_argument("--plain", default="",
                        help="regular expression on test names run without coverage")
    parser.add_argument("--lists", default="*.list", help="test lists in dv/tests")
    parser.add_argument("--four-state", default="", help="four-state simulator command")
    parser.add_argument("--random-start", default="", help="options for a random start state")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    lists = sorted(LIST_DIR.glob(args.lists)) if args.lists else []
    tests = read_lists(args.filter, lists, args.plusarg)
    known = read_known()
    planted_runs, planted = ([], {})
    if lists:
        planted_runs, planted = read_planted(args.filter, read_lists("", lists, args.plusarg),
                                             known)
    tests += planted_runs
    four_state = four_state_tests(args) if args.four_state else []
    if not tests and not four_state:
        sys.exit("no test selected")
    build_dir = ROOT / args.build_dir
    log_dir = build_dir / "logs"
    data_dir = build_dir / "data" if args.coverage else None
    log_dir.mkdir(parents=True, exist_ok=True)
    if data_dir:
        data_dir.mkdir(exist_ok=True)
    flags = [f"+define+{d}" for d in args.define] + (COVERAGE_FLAGS if args.coverage else [])

    outcomes, _, _ = schedule(tests, build_dir, log_dir, args.jobs, args.timeout, flags,
                              data_dir, plain_runs=four_state, plain=args.plain)
    report(outcomes, known, log_dir, planted)


def planted_state(log, ok, code, entry):
    """The verdict on a run with a deliberate error, which must be refused."""
    summary = read_summary(log.read_text(errors="replace")) if log.exists() else None
    if ok:
        return False, "the planted error was not detected"
    if summary is None or not summary.ended or entry.result not in summary.failed:
        return False, f"the run did not end with a failed RESULT {entry.result} line"
    if summary.errors == summary.missed:
        return False, "the planted error was not counted"
    why = excuse(log, code, entry.result)
    if why is None:
        return False, "excused as a known issue"
    return True, f"refused: {why}"


def report(outcomes, known, log_dir, planted=None):
    planted = planted or {}
    passed = failed = expected = 0
    for name, ok, code, seconds, results in sorted(outcomes):
        log = log_dir / f"{name}.log"
        see = f"see {os.path.relpath(log, ROOT)}"
        why = None if ok or name not in known else excuse(log, code, known[name].result)
        if name in planted:
            good, detail = planted_state(log, ok, code, known[planted[name]])
            state = f"{'PASS' if good else 'FAIL'} (planted in {planted[name]}, {detail})"
            passed += good
            failed += not good
        elif ok:
            state = "PASS"
            passed += 1
            if name in known:
                state = "PASS (listed as a known issue, remove the entry)"
        elif name in known and why is None:
            state = f"KNOWN FAIL (RESULT {known[name].result}: {known[name].reason})"
            expected += 1
        elif name in known:
            state = f"FAIL (listed for RESULT {known[name].result}, not excused: {why}, {see})"
            failed += 1
        else:
            state = f"FAIL (exit {code}, {see})"
            failed += 1
        print(f"{state:6} {name} {seconds:6.1f}s")
        for line in results:
            print(f"       {line}")

    print(f"known issues: {expected} failing test(s) listed in dv/tests/known_issues.txt")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
