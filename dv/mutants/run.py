#!/usr/bin/env python3
# =============================================================================
# run.py : run the mutants of the enabled units
# =============================================================================
"""Applies each enabled row of dv/mutants/mutants.tsv to its own copy of rtl/,
builds the row's test bench against the copy and runs the test.

A mutant is killed when the test fails by a check, an assertion or its cycle
watchdog. A build error, a wall-clock timeout or a crash is not a kill. The
run fails unless every mutant is killed or is a survivor waived in
dv/mutants/waived.txt.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))

from run_tests import VERILATOR_FLAGS  # noqa: E402  same flags as the test runner

TABLE = HERE / "mutants.tsv"
ENABLED = HERE / "enabled.txt"
WAIVED = HERE / "waived.txt"


def shown(path):
    return os.path.relpath(path, ROOT)


def set_table(path):
    global TABLE
    TABLE = path.resolve()


COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
MAX_WAIVED = 2

# =============================================================================
# Verdicts
# =============================================================================

KILLED = "killed"
SURVIVED = "survived"
NOT_BUILT = "not built"
GONE = "gone"
TIMEOUT = "timeout"
CRASHED = "crashed"
NO_TEST = "no test"
BASE_FAILED = "baseline failed"

# A kill needs one of these in the run log. Anything else that ends the run
# without TEST PASSED is a crash.
KILL_PATTERNS = [
    ("test", re.compile(r"^TEST FAILED.*$", re.M)),
    ("assertion", re.compile(r"Assertion failed in (\S+)")),
    ("watchdog", re.compile(r"%Fatal:.*watchdog.*$", re.M | re.I)),
    ("fatal", re.compile(r"%Fatal:.*$", re.M)),
    ("error", re.compile(r"%Error: (?!.*(didn't converge|Verilated model)).*$", re.M)),
]


def kill_reason(text):
    for label, pattern in KILL_PATTERNS:
        match = pattern.search(text)
        if match:
            found = match.group(1) if label == "assertion" else match.group(0)
            return f"{label}: {found.strip().rstrip(':')[:100]}"
    return None


# =============================================================================
# Inputs
# =============================================================================


def read_rows():
    if not TABLE.exists():
        sys.exit(f"run.py: {shown(TABLE)} is missing, run make mutants-draw")
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS) or not fields[3].isdigit():
            sys.exit(f"run.py: {TABLE.name}:{number}: malformed row")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def read_words(path):
    if not path.exists():
        return []
    lines = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


def read_waived(ids):
    waived = {}
    for line in read_words(WAIVED):
        mutant, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"run.py: waiver of {mutant} gives no reason")
        if mutant not in ids:
            sys.exit(f"run.py: waiver of {mutant}, which is not in the table")
        waived[mutant] = reason.strip()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run.py: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    return waived


def find_test(name):
    """List line of a test in dv/tests/*.list, as (name, file list, top, plusargs)."""
    for path in sorted((ROOT / "dv" / "tests").glob("*.list")):
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 3 and fields[0] == name:
                return fields[0], fields[1], fields[2], fields[3:]
    return None


def line_is_current(row):
    lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).exists() else []
    return row["line"] <= len(lines) and lines[row["line"] - 1].strip() == row["old"]


# =============================================================================
# Copies and file lists
# =============================================================================


def rewrite_list(flist, copy, out_dir, written):
    """Copies a file list with every rtl/ path pointing into the copy."""
    source = ROOT / flist
    target = out_dir / re.sub(r"[^A-Za-z0-9_.]", "_", flist)
    if flist in written:
        return target
    written.add(flist)
    rel_work = copy.parent.relative_to(ROOT)
    lines = []
    for line in source.read_text().splitlines():
        entry = line.strip()
        if entry.startswith("-f ") or entry.startswith("-F "):
            nested = rewrite_list(entry[3:].strip(), copy, out_dir, written)
            lines.append(f"-f {nested.relative_to(ROOT)}")
        elif entry.startswith("rtl/"):
            lines.append(f"{rel_work}/{entry}")
        elif entry.startswith("+incdir+rtl"):
            lines.append(f"+incdir+{rel_work}/{entry[len('+incdir+'):]}")
        else:
            lines.append(line)
    target.write_text("\n".join(lines) + "\n")
    return target


def build(flist, top, obj, jobs):
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
               "--top-module", top, "-f", str(flist), "-Mdir", str(obj)]
    with log.open("w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0, obj / f"V{top}"


def simulate(binary, plusargs, log, timeout):
    start = time.time()
    try:
        with log.open("w") as out:
            result = subprocess.run([str(binary), "+verilator+rand+reset+2", *plusargs],
                                    cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
    text = log.read_text(errors="replace")
    passed = code == 0 and re.search(r"^TEST PASSED\s*$", text, re.M) is not None
    return code, passed, text, time.time() - start


# =============================================================================
# Baseline and mutants
# =============================================================================


def baseline(test, build_dir, jobs):
    """Builds and runs the unchanged design once per test."""
    name, flist, top, plusargs = test
    obj = build_dir / "baseline" / name
    ok, binary = build(ROOT / flist, top, obj, jobs)
    if not ok:
        return False, f"bench does not build, see {(obj / 'build.log').relative_to(ROOT)}", 0.0
    code, passed, _, seconds = simulate(binary, plusargs, obj / "run.log", 600)
    if not passed:
        return False, f"test fails unchanged (exit {code})", seconds
    return True, "", seconds


def run_mutant(row, test, build_dir, jobs, timeout):
    name, flist, top, plusargs = test
    work = build_dir / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", copy)

    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return GONE, f"line {row['line']} no longer reads as in the table"
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))

    lists = work / "lists"
    lists.mkdir()
    mutant_list = rewrite_list(flist, copy, lists, set())
    ok, binary = build(mutant_list, top, work / "obj", jobs)
    if not ok:
        return NOT_BUILT, f"see {(work / 'obj' / 'build.log').relative_to(ROOT)}"

    code, passed, text, seconds = simulate(binary, plusargs, work / "run.log", timeout)
    shutil.rmtree(work / "obj", ignore_errors=True)
    if code is None:
        return TIMEOUT, f"no verdict after {timeout} s"
    if passed:
        return SURVIVED, f"{name} passed in {seconds:.1f} s"
    reason = kill_reason(text)
    if reason is None:
        return CRASHED, f"exit {code} without a failure message, see run.log"
    return KILLED, reason


# =============================================================================
# Report
# =============================================================================


def write_results(results, path):
    lines = ["id\tunit\tclass\toperator\ttest\tverdict\tdetail"]
    for row, verdict, detail in results:
        lines.append("\t".join([row["id"], row["unit"], row["class"], row["operator"],
                                row["test"], verdict, detail]))
    path.write_text("\n".join(lines) + "\n")

    header = ["Id", "Unit", "Class", "Operator", "Test", "Verdict"]
    body = [[row["id"], row["unit"], row["class"], row["operator"], row["test"], verdict]
            for row, verdict, _ in results]
    widths = [max(len(x) for x in column) for column in zip(header, *body)]
    rule = " ".join("=" * w for w in widths)
    table = [rule, " ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    table += [" ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip() for line in body]
    table.append(rule)
    path.with_suffix(".rst").write_text("\n".join(table) + "\n")


def relocate(rows):
    """Moves a row to the line that now holds its text, when exactly one does."""
    moved = {}
    for row in rows:
        if line_is_current(row):
            continue
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        hits = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(hits) == 1:
            moved[row["id"]] = hits[0]
    kept = []
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if not line.startswith("#") and fields[0] in moved:
            fields[3] = str(moved[fields[0]])
            line = "\t".join(fields)
        kept.append(line)
    TABLE.write_text("\n".join(kept) + "\n")
    for key in sorted(moved):
        print(f"relocate: {key} now at line {moved[key]}")


def prune(results):
    """Removes rows that did not build or whose line is gone."""
    leaving = {row["id"] for row, verdict, _ in results if verdict in (NOT_BUILT, GONE)}
    if not leaving:
        print("prune: no row leaves the table")
        return
    kept = []
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if not line.startswith("#") and fields[0] in leaving:
            continue
        kept.append(line)
    TABLE.write_text("\n".join(kept) + "\n")
    print(f"prune: removed {', '.join(sorted(leaving))}, run make mutants-draw to append "
          "replacements")


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    parser.add_argument("--prune", action="store_true",
                        help="remove rows that do not build or whose line is gone")
    parser.add_argument("--check", action="store_true",
                        help="only check that the line of every row is still current")
    parser.add_argument("--relocate", action="store_true",
                        help="move rows whose unchanged text now stands on another line")
    parser.add_argument("--table", default=str(TABLE), help="table to use instead")
    args = parser.parse_args()
    set_table(pathlib.Path(args.table))

    rows = read_rows()
    if args.relocate:
        relocate(rows)
        rows = read_rows()
    waived = read_waived({r["id"] for r in rows})
    if args.check:
        results = [(r, GONE, "line moved or changed") for r in rows if not line_is_current(r)]
        for row, _, _ in results:
            print(f"{row['id']:4} {row['unit']:8} gone  {row['file']}:{row['line']}")
        if args.prune:
            prune(results)
        print(f"{len(rows) - len(results)} of {len(rows)} rows current, {len(results)} gone")
        sys.exit(1 if results and not args.prune else 0)
    enabled = set(read_words(ENABLED))
    known_units = {r["unit"] for r in rows}
    for unit in sorted(enabled - known_units):
        print(f"warning: enabled unit {unit} has no row in the table")
    selected = [r for r in rows if r["unit"] in enabled and re.search(args.only, r["id"])]
    skipped = len([r for r in rows if r["unit"] not in enabled])
    if not selected:
        sys.exit("run.py: no enabled mutant to run")
    build_dir = ROOT / args.build_dir
    build_dir.mkdir(parents=True, exist_ok=True)

    results = []
    tests = {}
    for row in selected:
        if row["test"] not in tests:
            tests[row["test"]] = find_test(row["test"])
    runnable = []
    for row in selected:
        if tests[row["test"]] is None:
            results.append((row, NO_TEST, f"{row['test']} is in no dv/tests/*.list"))
        else:
            runnable.append(row)

    # unchanged design first, so that a failing test is never counted as kills
    names = sorted({r["test"] for r in runnable})
    per_build = max(1, args.jobs // max(1, min(len(runnable), args.jobs)))
    base = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(baseline, tests[n], build_dir, max(1, args.jobs // len(names))): n
                   for n in names}
        for future in concurrent.futures.as_completed(futures):
            base[futures[future]] = future.result()
    for name in names:
        ok, detail, seconds = base[name]
        print(f"baseline {name}: {'passed' if ok else 'FAILED, ' + detail} ({seconds:.1f} s)")

    jobs = []
    for row in runnable:
        ok, detail, seconds = base[row["test"]]
        if not ok:
            results.append((row, BASE_FAILED, detail))
        else:
            jobs.append((row, max(60, int(10 * seconds))))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_mutant, row, tests[row["test"]], build_dir, per_build,
                               timeout): row for row, timeout in jobs}
        for future in concurrent.futures.as_completed(futures):
            verdict, detail = future.result()
            results.append((futures[future], verdict, detail))

    results.sort(key=lambda r: int(r[0]["id"][1:]))
    failing = 0
    for row, verdict, detail in results:
        note = ""
        if verdict == SURVIVED and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif verdict != KILLED:
            failing += 1
        if verdict == KILLED and row["id"] in waived:
            note = " (killed, remove its waiver)"
        location = f"{row['file']}:{row['line']}"
        print(f"{row['id']:4} {row['unit']:8} {row['class']:7} {verdict:15} {location:32} "
              f"{row['operator']:13} {row['test']:16} {detail}{note}")

    write_results(results, build_dir / "results.tsv")
    if args.prune:
        prune(results)

    count = {}
    for _, verdict, _ in results:
        count[verdict] = count.get(verdict, 0) + 1
    others = [f"{count[v]} {v}" for v in (GONE, TIMEOUT, CRASHED, NO_TEST, BASE_FAILED)
              if v in count]
    print(f"{len(results)} run of {len(rows)} rows, {skipped} rows of units not enabled")
    if others:
        print(", ".join(others))
    print(f"{count.get(KILLED, 0)} killed, {count.get(SURVIVED, 0)} survived, "
          f"{count.get(NOT_BUILT, 0)} not built")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
