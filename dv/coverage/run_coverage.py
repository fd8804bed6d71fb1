#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : line and branch coverage of the listed tests
# =============================================================================
"""Builds every bench of dv/tests/*.list with line and user coverage, runs
every listed test with its own coverage file, merges the files and writes the
RTL report with dv/coverage/report.py and the scenario cover points with
dv/coverage/scenarios.py.

The run fails when a bench does not build, when a test outside
dv/tests/known_issues.txt fails or leaves no coverage file, when the merge,
the report or the scenario table cannot be made, or when the report is below
target. A failing known-issue test writes no coverage file and is named in
the report.
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "coverage"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
sys.path.insert(0, str(HERE))

import run_tests  # noqa: E402  same lists, flags and build as the test runner
import report  # noqa: E402
import scenarios  # noqa: E402

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


# =============================================================================
# Build and run
# =============================================================================

# Tests of a bench start as soon as its build ends, the bench with most tests
# is built first with all jobs, and each bench's tests run longest first by
# the durations of the last run.
def build_and_run(tests, build_dir, data_dir, log_dir, jobs, timeout, durations):
    by_bench = collections.defaultdict(list)
    for test in tests:
        by_bench[(test[1], test[2])].append(test)
    order = sorted(by_bench, key=lambda bench: -len(by_bench[bench]))
    outcomes, failed_builds = [], []
    start = time.time()
    build_seconds = 0.0

    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs // 2))
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)
    builds = {build_pool.submit(run_tests.build, flist, top, build_dir,
                                jobs if number == 0 else 2, COVERAGE_FLAGS): (flist, top)
              for number, (flist, top) in enumerate(order)}
    runs = {}
    for future in concurrent.futures.as_completed(builds):
        ok, binary, log = future.result()
        bench = builds[future]
        build_seconds = time.time() - start
        if not ok:
            failed_builds.append(bench)
            print(f"BUILD FAILED {bench[1]} ({bench[0]}), see {log.relative_to(ROOT)}")
            outcomes += [(test[0], False, "build", 0.0, None) for test in by_bench[bench]]
            continue
        for name, _, _, plusargs in sorted(by_bench[bench],
                                           key=lambda test: -durations.get(test[0], 0.0)):
            data = data_dir / f"{name}.dat"
            data.unlink(missing_ok=True)
            command = [str(binary), "+verilator+rand+reset+2", *plusargs,
                       f"+verilator+coverage+file+{data}"]
            runs[run_pool.submit(run_tests.run, name, command, log_dir, timeout)] = data
    build_pool.shutdown()

    for future in concurrent.futures.as_completed(runs):
        name, passed, code, seconds, _ = future.result()
        data = runs[future]
        outcomes.append((name, passed, code, seconds, data if data.exists() else None))
    run_pool.shutdown()
    return sorted(outcomes), failed_builds, build_seconds


def read_durations(path):
    durations = {}
    if path.exists():
        for row in path.read_text().splitlines():
            name, _, seconds = row.partition(" ")
            durations[name] = float(seconds)
    return durations


# Verilator records the size and time of every source it read. A bench built
# from an rtl file other than the snapshot would be reported against the wrong
# lines, so the run fails.
def check_snapshot(build_dir, source_dir, tests):
    problems = []
    keys = sorted({run_tests.build_key(test[1], test[2]) for test in tests})
    for record in (path for key in keys for path in (build_dir / key).glob("V*__verFiles.dat")):
        for row in record.read_text(errors="replace").splitlines():
            fields = row.split()
            if len(fields) < 8 or fields[0] != "S":
                continue
            name = fields[-1].strip('"')
            if not name.startswith("rtl/") or not name.endswith(".sv"):
                continue
            copy = source_dir / name
            if (not copy.exists() or copy.stat().st_size != int(fields[1])
                    or int(copy.stat().st_mtime) != int(fields[3])):
                problems.append(f"{record.parent.name} was built from another {name}")
    return problems


def merge(files, merged):
    merged.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(merged), *map(str, files)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        sys.stderr.write(result.stdout + result.stderr)
        return False
    return True


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--filter", default="", help="regular expression on test names")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    start = time.time()
    tests = run_tests.read_lists(args.filter, sorted(run_tests.LIST_DIR.glob("*.list")))
    if not tests:
        sys.exit("no test selected")
    known = run_tests.read_known()
    build_dir = ROOT / args.build_dir
    log_dir = build_dir / "logs"
    data_dir = build_dir / "data"
    log_dir.mkdir(parents=True, exist_ok=True)
    data_dir.mkdir(parents=True, exist_ok=True)

    # sources as built, so that the report reads the lines that were measured
    source_dir = build_dir / "source"
    shutil.rmtree(source_dir, ignore_errors=True)
    (source_dir / "rtl").mkdir(parents=True)
    for path in (ROOT / "rtl").glob("*.sv"):
        shutil.copy2(path, source_dir / "rtl" / path.name)
    (source_dir / "tree.txt").write_text(report.describe_tree())

    durations_path = build_dir / "durations.txt"
    outcomes, failed_builds, build_seconds = build_and_run(
        tests, build_dir, data_dir, log_dir, args.jobs, args.timeout,
        read_durations(durations_path))
    durations_path.write_text("".join(f"{name} {seconds:.1f}\n"
                                      for name, _, _, seconds, _ in outcomes))

    # test outcomes
    snapshot_problems = check_snapshot(build_dir, source_dir, tests)
    for problem in snapshot_problems:
        print(f"SOURCE CHANGED {problem}")
    errors = len(failed_builds) + len(snapshot_problems)
    runs = []
    for name, passed, code, seconds, data in outcomes:
        if passed and data:
            state = "PASS"
        elif passed:
            state = "PASS, NO COVERAGE FILE"
            errors += 1
        elif name in known:
            state = "KNOWN FAIL, NOT COUNTED" if data is None else "KNOWN FAIL"
        else:
            state = f"FAIL (exit {code})"
            errors += 1
        runs.append((name, state, seconds))
        print(f"{state:24} {name} {seconds:6.1f}s")

    # merge and report
    files = [data for *_, data in outcomes if data]
    merged = build_dir / "merged.dat"
    if not files or not merge(files, merged):
        print("coverage: no merged coverage file")
        sys.exit(1)
    elapsed = time.time() - start
    summary = report.write_report(merged, HERE / "exclusions.txt", build_dir / "report.txt",
                                  source_dir, runs=runs, build_seconds=build_seconds,
                                  seconds=elapsed)
    print(summary.text)
    scenario_text, scenarios_ok = scenarios.scenario_report(log_dir, tests)
    (build_dir / "scenarios.txt").write_text(scenario_text)
    print(scenario_text)
    if not scenarios_ok:
        errors += 1
    print(f"coverage run: {len(outcomes)} tests, {len(files)} coverage files, "
          f"{elapsed / 60:.1f} min")
    if errors:
        print(f"coverage: {errors} failure(s), see the lines above")
    sys.exit(1 if errors or not summary.met else 0)


if __name__ == "__main__":
    main()
