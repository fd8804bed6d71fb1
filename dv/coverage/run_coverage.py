#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : coverage run over every listed test
# =============================================================================
"""Builds the listed benches with line and user coverage, runs every test into
its own data file (or takes the file that the test run left for the same
command and binary), merges the files and reads the coverage tool's own totals.

Fails on a bench that does not build, a test that fails or leaves no data
file, a merge or report that cannot be made, a total that is missing or cannot
be read, line or branch coverage below 90%, and a covergroup bin with no hit.
A test of dv/tests/known_issues.txt that fails is excused by the same rule as
in the test runner.
"""

import argparse
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))

import run_tests  # noqa: E402  same lists, flags and build as the test runner

TARGETS = {"line": 90.0, "branch": 90.0}

SUMMARY_ROW = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
NAME_ROW = re.compile(r"^  (\S.*?)\s*$")


# =============================================================================
# Build and run
# =============================================================================

# The benches are built and run as in the test runner, in its folder. A test
# that the test run left with a record of the same command and binary is not
# run again, because its data file would come out the same.
def build_and_run(tests, bench_dir, jobs, timeout):
    data_dir = bench_dir / "data"
    data_dir.mkdir(parents=True, exist_ok=True)
    outcomes, failed_builds, reused = run_tests.schedule(
        tests, bench_dir, bench_dir / "logs", jobs, timeout, run_tests.COVERAGE_FLAGS,
        data_dir, reuse=True)
    rows = []
    for name, passed, code, seconds, _ in sorted(outcomes):
        data = data_dir / f"{name}.dat"
        rows.append((name, passed, code, seconds, data if code != "build" and data.exists()
                     else None))
    return rows, failed_builds, reused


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
    parser.add_argument("--build-dir", default="build/coverage", help="merged data and reports")
    parser.add_argument("--bench-dir", default="build/sim", help="benches, logs and data files")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every selected test")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    start = time.time()
    known = run_tests.read_known()
    tests = run_tests.read_lists(args.filter, sorted(run_tests.LIST_DIR.glob("*.list")),
                                 args.plusarg)
    if not tests:
        sys.exit("no test selected")
    build_dir = ROOT / args.build_dir
    bench_dir = ROOT / args.bench_dir
    build_dir.mkdir(parents=True, exist_ok=True)
    (bench_dir / "logs").mkdir(parents=True, exist_ok=True)

    outcomes, failed_builds, reused = build_and_run(tests, bench_dir, args.jobs, args.timeout)
    problems = [f"{bench[1]} did not build" for bench in failed_builds]

    # test outcomes
    for name, passed, code, seconds, data in outcomes:
        why = None
        if not passed and name in known:
            why = run_tests.excuse(bench_dir / "logs" / f"{name}.log", code, known[name].result)
        if passed and data:
            state = "PASS, LISTED AS A KNOWN ISSUE" if name in known else "PASS"
        elif passed:
            state = "PASS, NO DATA FILE"
            problems.append(f"{name} wrote no coverage data")
        elif name in known and why is None:
            state = "KNOWN FAIL" if data else "KNOWN FAIL, NOT COUNTED"
        elif name in known:
            state = "FAIL, NOT EXCUSED"
            problems.append(f"{name} failed, not excused by its known issue: {why}")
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

    print(f"\ncoverage run: {len(outcomes)} tests, {len(files)} data files "
          f"({len(reused)} from the test run), {(time.time() - start) / 60:.1f} min")
    for problem in problems:
        print(f"coverage: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
