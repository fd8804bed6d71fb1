#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the listed simulation tests
# =============================================================================
"""Builds every test bench named in dv/tests/*.list once with Verilator,
runs each listed test, and prints one line per test and a closing count.

A list line reads: <name> <file list> <top module> [plusargs...]
Tests named in dv/tests/known_issues.txt run and are reported, but their
failure does not fail the run. A known-issue test that passes is reported
so that its entry can be removed.

With --four-state CMD the tests of dv/tests/four_state.lst run in a
four-state simulator instead: CMD is the simulator's command, and a
+random_start word in a line is replaced by the words of --random-start.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIST_DIR = ROOT / "dv" / "tests"
KNOWN = LIST_DIR / "known_issues.txt"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2",
]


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


def read_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def build_key(flist, top):
    return re.sub(r"[^A-Za-z0-9_]", "_", f"{flist}_{top}")


def build(flist, top, build_dir, jobs, extra):
    obj = build_dir / build_key(flist, top)
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    cmd = ["verilator", *VERILATOR_FLAGS, *extra, "-j", str(jobs),
           "--top-module", top, "-f", flist, "-Mdir", str(obj)]
    with log.open("w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0, obj / f"V{top}", log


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--build-dir", default="build/sim")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every selected test")
    parser.add_argument("--four-state", default="", help="four-state simulator command")
    parser.add_argument("--random-start", default="", help="options for a random start state")
    args = parser.parse_args()

    if args.four_state:
        tests = read_lists(args.filter, [LIST_DIR / "four_state.lst"], args.plusarg)
    else:
        tests = read_lists(args.filter, sorted(LIST_DIR.glob("*.list")), args.plusarg)
    if not tests:
        sys.exit("no test selected")
    known = read_known()
    build_dir = ROOT / args.build_dir
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    extra = [f"+define+{d}" for d in args.define]

    if args.four_state:
        outcomes = run_four_state(tests, args, log_dir)
    else:
        outcomes = run_two_state(tests, args, build_dir, log_dir, extra)
    report(outcomes, known, log_dir)


def run_four_state(tests, args, log_dir):
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for name, flist, top, plusargs in tests:
            words = []
            for word in plusargs:
                words += args.random_start.split() if word == "+random_start" else [word]
            command = [*args.four_state.split(), "-f", flist, "--top", top, *words]
            futures.append(pool.submit(run, name, command, log_dir, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            outcomes.append(future.result())
    return outcomes


def run_two_state(tests, args, build_dir, log_dir, extra):
    # one build per bench
    benches = sorted({(t[1], t[2]) for t in tests})
    binaries = {}
    failed_builds = set()
    # The bench with the most tests is the largest build and gates the most
    # runs, so it gets every job and the others build beside it with one.
    uses = {b: sum(1 for t in tests if (t[1], t[2]) == b) for b in benches}
    largest = max(benches, key=lambda b: uses[b])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(build, f, t, build_dir, args.jobs if (f, t) == largest else 1,
                               extra): (f, t)
                   for f, t in benches}
        for future in concurrent.futures.as_completed(futures):
            ok, binary, log = future.result()
            key = futures[future]
            binaries[key] = binary
            if not ok:
                failed_builds.add(key)
                print(f"BUILD FAILED {key[1]} ({key[0]}), see {os.path.relpath(log, ROOT)}")

    # runs
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for name, flist, top, plusargs in tests:
            if (flist, top) in failed_builds:
                outcomes.append((name, False, "build", 0.0, []))
                continue
            command = [str(binaries[(flist, top)]), "+verilator+rand+reset+2", *plusargs]
            futures.append(pool.submit(run, name, command, log_dir, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            outcomes.append(future.result())
    return outcomes


def report(outcomes, known, log_dir):
    passed = failed = expected = 0
    for name, ok, code, seconds, results in sorted(outcomes):
        if ok:
            state = "PASS"
            passed += 1
            if name in known:
                state = "PASS (listed as a known issue, remove the entry)"
        elif name in known:
            state = f"KNOWN FAIL ({known[name]})"
            expected += 1
        else:
            state = f"FAIL (exit {code}, see {os.path.relpath(log_dir / (name + '.log'), ROOT)})"
            failed += 1
        print(f"{state:6} {name} {seconds:6.1f}s")
        for line in results:
            print(f"       {line}")

    print(f"known issues: {expected} failing test(s) listed in dv/tests/known_issues.txt")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
