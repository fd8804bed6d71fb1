#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : coverage run over every listed test
# =============================================================================
"""Builds the listed benches with line and user coverage, runs every test into
its own data file, merges the files and reads the coverage tool's own totals.

Fails on a bench that does not build, a test outside dv/tests/known_issues.txt
that fails or leaves no data file, a merge or report that cannot be made, a
total that is missing or cannot be read, line or branch coverage below 90%,
and a covergroup bin with no hit.
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))

import run_tests  # noqa: E402  same lists, flags and build as the test runner

CONFIG = "dv/coverage/coverage.vlt"
# Ungrouped output spreads the largest bench over every job.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-groups", "0", CONFIG]
TARGETS = {"line": 90.0, "branch": 90.0}

SUMMARY_ROW = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
NAME_ROW = re.compile(r"^  (\S.*?)\s*$")


# =============================================================================
# Build and run
# =============================================================================

# Benches are built side by side, the one with the most tests with every job
# and the others with one, as in the test runner. Tests start after the last
# build, so that no test runs beside a build.
def build_and_run(tests, build_dir, data_dir, log_dir, jobs, timeout):
    by_bench = collections.defaultdict(list)
    for test in tests:
        by_bench[(test[1], test[2])].append(test)
    largest = max(by_bench, key=lambda bench: len(by_bench[bench]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        builds = {bench: pool.submit(run_tests.build, *bench, build_dir,
                                     jobs if bench == largest else 1, COVERAGE_FLAGS)
                  for bench in sorted(by_bench, key=lambda bench: -len(by_bench[bench]))}
    outcomes = []
    failed_builds = []
    commands = []

    for bench, build in builds.items():
        ok, binary, log = build.result()
        if not ok:
            failed_builds.append(bench)
            print(f"BUILD FAILED {bench[1]} ({bench[0]}), see {log.relative_to(ROOT)}")
            outcomes += [(test[0], False, "build", 0.0, None) for test in by_bench[bench]]
            continue
        for name, _, _, plusargs in by_bench[bench]:
            data = data_dir / f"{name}.dat"
            data.unlink(missing_ok=True)
            commands.append((name, data, [str(binary), "+verilator+rand+reset+2", *plusargs,
                                          f"+verilator+coverage+file+{data}"]))

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = {pool.submit(run_tests.run, name, command, log_dir, timeout): data
                for name, data, command in commands}
        for future in concurrent.futures.as_completed(runs):
            name, passed, code, seconds, _ = future.result()
            data = runs[future]
            outcomes.append((name, passed, code, seconds, data if data.exists() else None))
    return sorted(outcomes), failed_builds


# =============================================================================
# Coverage tool
# =============================================================================

def tool(arguments, output=None):
    result = subprocess.run(["verilator_coverage", *arguments], cwd=ROOT,
                            capture_output=True, text=True)
    if output is not None:
        output.write_text(result.stdout)
    if result.returncode != 0:
        sys.stderr.write(result.stdout + result.stderr)
        return None
    return result.stdout


# Splits a report into its sections ("Coverage Summary", "Hierarchy Coverage
# Summary", "Design Unit Coverage Summary") and the tool's notes and
# warnings. Any other row fails the run, so a changed format is never read as
# a figure.
def parse_report(text):
    sections = {}
    section = None
    name = None
    for row in text.splitlines():
        if not row.strip():
            continue
        if row.startswith(("Note:", "%Warning")):
            sections.setdefault("Notes", {})[row] = {}
            continue
        if row.endswith(":") and not row.startswith(" "):
            section = sections.setdefault(row[:-1], {})
            name = None
            continue
        figure = SUMMARY_ROW.match(row)
        if section is not None and figure:
            kind, _, hit, total = figure.groups()
            section.setdefault(name, {})[kind] = (int(hit), int(total))
            continue
        label = NAME_ROW.match(row)
        if section is not None and label:
            name = label.group(1)
            continue
        raise ValueError(f"unparsed report line: {row!r}")
    return sections


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def type_report(kind, merged, build_dir):
    text = tool(["--filter-type", kind, "--report", "summary,hier", str(merged)],
                build_dir / f"report_{kind}.txt")
    if text is None:
        return None, [f"{kind}: the coverage tool gave no report"]
    try:
        sections = parse_report(text)
    except ValueError as error:
        return None, [f"{kind}: {error}"]
    for note in sections.get("Notes", {}):
        print(f"{kind} report: {note}")
    total = sections.get("Coverage Summary", {}).get(None, {}).get(kind)
    if total is None or total[1] == 0:
        return None, [f"{kind}: no total in the tool's summary"]
    return sections, []


# =============================================================================
# Main
# =============================================================================

UNHIT = ROOT / "dv" / "coverage" / "unhit_bins.txt"


def read_unhit_bins():
    """Bins listed as known issues, each with its reason: reported, not failed."""
    listed = {}
    if UNHIT.exists():
        for line in UNHIT.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                listed[key] = reason.strip()
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every selected test")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    start = time.time()
    tests = run_tests.read_lists(args.filter, sorted(run_tests.LIST_DIR.glob("*.list")),
                                 args.plusarg)
    if not tests:
        sys.exit("no test selected")
    known = run_tests.read_known()
    build_dir = ROOT / args.build_dir
    log_dir = build_dir / "logs"
    data_dir = build_dir / "data"
    log_dir.mkdir(parents=True, exist_ok=True)
    data_dir.mkdir(parents=True, exist_ok=True)

    outcomes, failed_builds = build_and_run(tests, build_dir, data_dir, log_dir, args.jobs,
                                            args.timeout)
    problems = [f"{bench[1]} did not build" for bench in failed_builds]

    # test outcomes
    for name, passed, code, seconds, data in outcomes:
        if passed and data:
            state = "PASS"
        elif passed:
            state = "PASS, NO DATA FILE"
            problems.append(f"{name} wrote no coverage data")
        elif name in known:
            state = "KNOWN FAIL" if data else "KNOWN FAIL, NOT COUNTED"
        elif code != "build":
            state = f"FAIL (exit {code})"
            problems.append(f"{name} failed")
        else:
            state = "NOT BUILT"
        print(f"{state:24} {name} {seconds:6.1f}s")

    # merge
    files = [str(data) for *_, data in outcomes if data]
    merged = build_dir / "merged.dat"
    merged.unlink(missing_ok=True)
    if not files or tool(["--write", str(merged), *files]) is None or not merged.exists():
        print("coverage: no merged data file")
        sys.exit(1)
    tool(["--annotate", str(build_dir / "annotated"), "--annotate-min", "1", str(merged)])

    # line and branch totals, per unit where the tool gives them
    for kind, target in TARGETS.items():
        sections, errors = type_report(kind, merged, build_dir)
        problems += errors
        if sections is None:
            continue
        hit, total = sections["Coverage Summary"][None][kind]
        print(f"\n{kind} coverage, design units")
        for unit, figures in sorted(sections.get("Design Unit Coverage Summary", {}).items()):
            if kind in figures and figures[kind][1]:
                unit_hit, unit_total = figures[kind]
                print(f"  {unit:28} {unit_hit:6} / {unit_total:<6} "
                      f"{percent(unit_hit, unit_total):6.1f}%")
        print(f"{kind} total: {hit} / {total} = {percent(hit, total):.1f}% "
              f"(target {target:.0f}%)")
        if percent(hit, total) < target:
            problems.append(f"{kind} coverage {percent(hit, total):.1f}% is below {target:.0f}%")

    # covergroup bins, the leaves of the hierarchy
    sections, errors = type_report("covergroup", merged, build_dir)
    problems += errors
    if sections is not None:
        rows = {name: figures["covergroup"]
                for name, figures in sections.get("Hierarchy Coverage Summary", {}).items()
                if name and "covergroup" in figures}
        bins = {name: figure for name, figure in rows.items()
                if not any(other.startswith(name + ".") for other in rows)}
        missed = sorted(name for name, (hit, _) in bins.items() if hit == 0)
        if not bins:
            problems.append("covergroup: no bin in the tool's hierarchy report")
        print(f"\ncovergroup bins: {len(bins) - len(missed)} of {len(bins)} hit")
        listed = read_unhit_bins()
        for name in missed:
            reason = next((why for key, why in listed.items() if name.endswith(key)), None)
            if reason is None:
                print(f"  NOT HIT {name}")
                problems.append(f"covergroup bin {name} has no hit")
            else:
                print(f"  NOT HIT {name} (listed: {reason})")
        for key in listed:
            matches = [name for name in bins if name.endswith(key)]
            if not matches:
                problems.append(f"{UNHIT.name}: {key} names no bin")
            elif all(bins[name][0] > 0 for name in matches):
                print(f"  listed bin {key} is hit, its entry can be removed")

    print(f"\ncoverage run: {len(outcomes)} tests, {len(files)} data files, "
          f"{(time.time() - start) / 60:.1f} min")
    for problem in problems:
        print(f"coverage: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
