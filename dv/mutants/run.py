#!/usr/bin/env python3
# =============================================================================
# run.py : run the mutants of the enabled units
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

import draw
sys.path.insert(0, str(draw.ROOT / "dv" / "scripts"))
from run_tests import VERILATOR_FLAGS, read_lists  # noqa: E402  flags of the test runner

ROOT = draw.ROOT
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
MAX_WAIVED = 2

# A kill needs one of these in the run log. Any other end without TEST PASSED
# is a crash.
KILL_PATTERNS = [
    ("test",      re.compile(r"TEST FAILED.*$", re.M)),
    ("assertion", re.compile(r"Assertion failed in (\S+)")),
    ("watchdog",  re.compile(r"%Fatal:.*watchdog.*$", re.M | re.I)),
    ("fatal",     re.compile(r"%Fatal:.*$", re.M)),
    ("error",     re.compile(r"%Error: (?!.*(didn't converge|Verilated model)).*$", re.M)),
]
OTHER_VERDICTS = ["gone", "timeout", "crashed", "no test", "baseline failed"]

def words(path):
    lines = path.read_text().splitlines() if path.exists() else []
    return [w for w in (line.split("#", 1)[0].strip() for line in lines) if w]

def retarget(flist, work, written):
    """Copy of a file list, nested lists included, that reads rtl/ from the copy."""
    target = work / "lists" / re.sub(r"[^A-Za-z0-9_.]", "_", flist)
    if flist not in written:
        written.add(flist)
        lines = []
        for line in (ROOT / flist).read_text().splitlines():
            entry = line.strip()
            if entry[:3] in ("-f ", "-F "):
                line = f"-f {retarget(entry[3:].strip(), work, written)}"
            elif entry.startswith(("rtl/", "+incdir+rtl")):
                line = re.sub(r"^(\+incdir\+)?", rf"\g<1>{work}/", entry)
            lines.append(line)
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text("\n".join(lines) + "\n")
    return target

def build_and_run(flist, top, plusargs, obj, jobs, timeout):
    """Builds the bench and runs the test, as (built, exit code or None, log text, seconds)."""
    obj.mkdir(parents=True, exist_ok=True)
    with (obj / "build.log").open("w") as out:
        built = subprocess.run(["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "--top-module",
                                top, "-f", str(flist), "-Mdir", str(obj)],
                               cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode == 0
    if not built:
        return False, None, "", 0.0
    start, log = time.time(), obj.parent / "run.log"
    try:
        with log.open("w") as out:
            code = subprocess.run([str(obj / f"V{top}"), "+verilator+rand+reset+2", *plusargs],
                                  cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = None
    return True, code, log.read_text(errors="replace"), time.time() - start

def passed(code, text):
    return code == 0 and re.search(r"^TEST PASSED\s*$", text, re.M) is not None

def baseline(test, build_dir, jobs):
    name, flist, top, plusargs = test
    obj = build_dir / "baseline" / name / "obj"
    built, code, text, seconds = build_and_run(ROOT / flist, top, plusargs, obj, jobs, 600)
    if not built:
        return False, f"bench does not build, see {os.path.relpath(obj / 'build.log', ROOT)}", 0.0
    if not passed(code, text):
        return False, f"test fails unchanged (exit {code})", seconds
    return True, "", seconds

def run_mutant(row, test, build_dir, jobs, timeout):
    name, flist, top, plusargs = test
    work = build_dir / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")

    # the fault, on the line that still reads as drawn
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "gone", f"line {row['line']} no longer reads as in the table"
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + row["new"] + text[len(text.rstrip("\n")):]
    path.write_text("".join(lines))

    built, code, text, seconds = build_and_run(retarget(flist, work, set()), top, plusargs,
                                               work / "obj", jobs, timeout)
    if not built:
        return "not built", f"see {os.path.relpath(work / 'obj' / 'build.log', ROOT)}"
    shutil.rmtree(work / "obj", ignore_errors=True)
    if code is None:
        return "timeout", f"no verdict after {timeout} s"
    if passed(code, text):
        return "survived", f"{name} passed in {seconds:.1f} s"
    for label, pattern in KILL_PATTERNS:
        match = pattern.search(text)
        if match:
            found = match.group(1) if label == "assertion" else match.group(0)
            return "killed", f"{label}: {found.strip().rstrip(':')[:100]}"
    return "crashed", f"exit {code} without a failure message, see run.log"

def parallel(jobs, calls):
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(*call): key for key, call in calls.items()}
        return {futures[f]: f.result() for f in concurrent.futures.as_completed(futures)}

def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the enabled units.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    parser.add_argument("--check", action="store_true", help="only compare every row with the RTL")
    parser.add_argument("--relocate", action="store_true",
                        help="move rows whose unchanged text now stands on another line")
    parser.add_argument("--prune", action="store_true",
                        help="remove and replace rows that are gone or do not build")
    args = parser.parse_args()
    if not draw.TABLE.exists():
        sys.exit("run.py: dv/mutants/mutants.tsv is missing, run make mutants-draw")

    # table upkeep
    rows = draw.read_rows()
    if args.relocate:
        draw.edit_table(moved={r["id"]: draw.located(r) for r in rows
                               if draw.located(r) not in (None, r["line"])})
        rows = draw.read_rows()
    waived = dict(line.partition(" ")[::2] for line in words(WAIVED))
    for key, reason in waived.items():
        if not reason.strip() or key not in {r["id"] for r in rows}:
            sys.exit(f"run.py: waiver of {key} gives no reason or is not in the table")
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run.py: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    if args.check:
        gone = [r for r in rows if draw.located(r) != r["line"]]
        for row in gone:
            print(f"{row['id']:4} {row['unit']:8} gone  {row['file']}:{row['line']}")
        if args.prune and gone:
            draw.edit_table(removed={r["id"] for r in gone}, added=draw.replace(gone, rows))
        print(f"{len(rows) - len(gone)} of {len(rows)} rows current, {len(gone)} gone")
        sys.exit(1 if gone and not args.prune else 0)

    enabled = set(words(ENABLED))
    for unit in sorted(enabled - {r["unit"] for r in rows}):
        print(f"warning: enabled unit {unit} has no row in the table")
    selected = [r for r in rows if r["unit"] in enabled and re.search(args.only, r["id"])]
    if not selected:
        sys.exit("run.py: no enabled mutant to run")
    build_dir = ROOT / args.build_dir
    build_dir.mkdir(parents=True, exist_ok=True)
    tests = {}
    for test in read_lists("", sorted((ROOT / "dv" / "tests").glob("*.list"))):
        tests.setdefault(test[0], test)
    results = {r["id"]: ("no test", f"{r['test']} is in no dv/tests/*.list")
               for r in selected if r["test"] not in tests}
    runnable = [r for r in selected if r["test"] in tests]

    # unchanged design first, so that a failing test is never counted as kills
    names = sorted({r["test"] for r in runnable})
    base = parallel(args.jobs, {n: (baseline, tests[n], build_dir,
                                    max(1, args.jobs // len(names))) for n in names})
    for name in names:
        ok, detail, seconds = base[name]
        print(f"baseline {name}: {'passed' if ok else 'FAILED, ' + detail} ({seconds:.1f} s)")
    results |= {r["id"]: ("baseline failed", base[r["test"]][1])
                for r in runnable if not base[r["test"]][0]}
    per_build = max(1, args.jobs // max(1, min(len(runnable), args.jobs)))
    results |= parallel(args.jobs, {r["id"]: (run_mutant, r, tests[r["test"]], build_dir,
                                              per_build, max(60, int(10 * base[r["test"]][2])))
                                    for r in runnable if base[r["test"]][0]})

    # one line per mutant and the closing count
    failing = 0
    table = ["id\tunit\tclass\toperator\ttest\tverdict\tdetail"]
    for row in selected:
        verdict, detail = results[row["id"]]
        note = ""
        if verdict == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']].strip()})"
        elif verdict != "killed":
            failing += 1
        elif row["id"] in waived:
            note = " (killed, remove its waiver)"
        print(f"{row['id']:4} {row['unit']:8} {row['class']:7} {verdict:15} "
              f"{row['file'] + ':' + str(row['line']):32} {row['operator']:13} {row['test']:16} "
              f"{detail}{note}")
        table.append("\t".join([*(row[c] for c in ("id", "unit", "class", "operator", "test")),
                                 verdict, detail]))
    (build_dir / "results.tsv").write_text("\n".join(table) + "\n")
    if args.prune:
        leaving = [r for r in selected if results[r["id"]][0] in ("not built", "gone")]
        if leaving:
            draw.edit_table(removed={r["id"] for r in leaving}, added=draw.replace(leaving, rows))

    count = {}
    for verdict, _ in results.values():
        count[verdict] = count.get(verdict, 0) + 1
    print(f"{len(results)} run of {len(rows)} rows, "
          f"{sum(r['unit'] not in enabled for r in rows)} rows of units not enabled")
    if any(v in count for v in OTHER_VERDICTS):
        print(", ".join(f"{count[v]} {v}" for v in OTHER_VERDICTS if v in count))
    print(f"{count.get('killed', 0)} killed, {count.get('survived', 0)} survived, "
          f"{count.get('not built', 0)} not built")
    sys.exit(1 if failing else 0)

if __name__ == "__main__":
    main()
