#!/usr/bin/env python3
# =============================================================================
# run.py : build and run the mutants of the enabled units
# =============================================================================

import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

import draw
sys.path.insert(0, str(draw.ROOT / "dv" / "scripts"))
from run_tests import VERILATOR_FLAGS, build_key, read_lists  # noqa: E402  same flags and lists

ROOT = draw.ROOT
HERE = ROOT / "dv" / "mutants"
MAX_WAIVED = 2

# Seconds a mutant may run before it counts as a timeout: ten times its
# test's baseline, and never less than this, so that a mutant that hangs
# reaches the testbench's cycle watchdog in the unoptimized build.
RUN_FLOOR = 600

# One object file per generated file, so the compiler cache (OBJCACHE) can
# reuse every file that a mutant leaves unchanged. The C++ is compiled without
# optimization: a build then takes a third of the time and a run three to four
# times as long, and the builds are most of the work.
FLAGS = [*VERILATOR_FLAGS, "--output-groups", "0", "-MAKEFLAGS", "OPT_FAST=-O0"]

# A kill needs one of these in the run log. Any other end without TEST PASSED
# is a crash.
KILLS = [
    ("test",      re.compile(r"TEST FAILED.*$", re.M)),
    ("assertion", re.compile(r"Assertion failed in (\S+)")),
    ("watchdog",  re.compile(r"%Fatal:.*watchdog.*$", re.M | re.I)),
    ("fatal",     re.compile(r"%Fatal:.*$", re.M)),
    ("error",     re.compile(r"%Error: (?!.*(didn't converge|Verilated model)).*$", re.M)),
]
OTHER = ["gone", "timeout", "crashed", "no test", "baseline failed"]

def words(name):
    lines = (HERE / name).read_text().splitlines() if (HERE / name).exists() else []
    return [w for w in (line.split("#", 1)[0].strip() for line in lines) if w]

def build(cwd, flist, top, obj, jobs):
    obj.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with (obj / "build.log").open("w") as out:
        code = subprocess.run(["verilator", *FLAGS, "-j", str(jobs), "--top-module", top,
                               "-f", flist, "-Mdir", str(obj)],
                              cwd=cwd, stdout=out, stderr=subprocess.STDOUT).returncode
    return code == 0, time.time() - start

def run(cwd, binary, plusargs, log, timeout):
    """Exit code (None after the timeout), log text and seconds of one test."""
    start = time.time()
    try:
        with log.open("w") as out:
            code = subprocess.run([str(binary), "+verilator+rand+reset+2", *plusargs], cwd=cwd,
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = None
    return code, log.read_text(errors="replace"), time.time() - start

def passed(code, text):
    return code == 0 and re.search(r"^TEST PASSED\s*$", text, re.M) is not None

def run_mutant(row, test, build_dir, jobs, timeout):
    name, flist, top, plusargs = test
    work = build_dir / row["id"]

    # copy of rtl/ beside links to the rest, so the file lists read unchanged
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for entry in ROOT.iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (work / entry.name).symlink_to(entry)

    # the fault, on the line that still reads as drawn
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "gone", f"line {row['line']} no longer reads as in the table"
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + row["new"] + text[len(text.rstrip("\n")):]
    path.write_text("".join(lines))

    built, _ = build(work, flist, top, work / "obj", jobs)
    if not built:
        return "not built", f"see {os.path.relpath(work / 'obj' / 'build.log', ROOT)}"
    code, text, seconds = run(work, work / "obj" / f"V{top}", plusargs, work / "run.log", timeout)
    shutil.rmtree(work / "obj", ignore_errors=True)
    if code is None:
        return "timeout", f"no verdict after {timeout} s"
    if passed(code, text):
        return "survived", f"{name} passed in {seconds:.1f} s"
    for label, pattern in KILLS:
        match = pattern.search(text)
        if match:
            found = match.group(1) if label == "assertion" else match.group(0)
            return "killed", f"{label}: {found.strip().rstrip(':')[:100]}"
    return "crashed", f"exit {code} without a failure message, see run.log"

def parallel(jobs, calls):
    """Results of the calls by key, started in the order given."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(*call): key for key, call in calls.items()}
        return {futures[f]: f.result() for f in concurrent.futures.as_completed(futures)}

def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the enabled units.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    parser.add_argument("--prune", action="store_true",
                        help="remove and replace rows that are gone or do not build")
    args = parser.parse_args()
    if not draw.TABLE.exists():
        sys.exit("run.py: dv/mutants/mutants.tsv is missing, run make mutants-draw")
    cache = os.environ.get("OBJCACHE", "").split()
    if cache and shutil.which(cache[0]) is None:
        sys.exit(f"run.py: the compiler cache {cache[0]} (OBJCACHE) is not installed")

    # table and waivers
    rows = draw.read_rows()
    waived = dict(line.partition(" ")[::2] for line in words("waived.txt"))
    for key, reason in waived.items():
        if not reason.strip() or key not in {r["id"] for r in rows}:
            sys.exit(f"run.py: waiver of {key} gives no reason or is not in the table")
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run.py: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")

    enabled = set(words("enabled.txt"))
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

    # Every bench is built once on the unchanged design and its tests must pass
    # there, so that a broken test is never counted as kills. The bench with
    # the most rows gets every job and the others build beside it with one.
    bench_of = {r["test"]: tests[r["test"]][1:3] for r in runnable}
    uses = {b: sum(bench_of[r["test"]] == b for r in runnable) for b in bench_of.values()}
    largest = max(uses, key=uses.get, default=None)
    obj = {b: build_dir / "baseline" / build_key(*b) for b in uses}
    built = parallel(args.jobs, {b: (build, ROOT, *b, obj[b], args.jobs if b == largest else 1)
                                 for b in sorted(uses, key=uses.get, reverse=True)})
    for bench, (ok, seconds) in sorted(built.items()):
        print(f"baseline build {bench[1]}: {'done' if ok else 'FAILED'} in {seconds:.0f} s")
    base = parallel(args.jobs, {n: (run, ROOT, obj[b] / f"V{b[1]}", tests[n][3],
                                    obj[b] / f"{n}.log", 600)
                                for n, b in sorted(bench_of.items()) if built[b][0]})
    failed = {}
    for name, bench in sorted(bench_of.items()):
        if not built[bench][0]:
            failed[name] = f"bench does not build, see " \
                           f"{os.path.relpath(obj[bench] / 'build.log', ROOT)}"
        elif not passed(base[name][0], base[name][1]):
            failed[name] = f"test fails unchanged (exit {base[name][0]})"
        seconds = base[name][2] if name in base else 0.0
        print(f"baseline {name}: {'FAILED, ' + failed[name] if name in failed else 'passed'} "
              f"({seconds:.1f} s)")
    results |= {r["id"]: ("baseline failed", failed[r["test"]])
                for r in runnable if r["test"] in failed}

    # mutants of the slowest benches first, so that none is left to build alone at the end
    per_build = max(1, args.jobs // max(1, min(len(runnable), args.jobs)))
    order = sorted((r for r in runnable if r["test"] not in failed),
                   key=lambda r: -built[bench_of[r["test"]]][1])
    results |= parallel(args.jobs, {r["id"]: (run_mutant, r, tests[r["test"]], build_dir,
                                              per_build, max(RUN_FLOOR, int(10 * base[r["test"]][2])))
                                    for r in order})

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

    count = collections.Counter(verdict for verdict, _ in results.values())
    print(f"{len(results)} run of {len(rows)} rows, "
          f"{sum(r['unit'] not in enabled for r in rows)} rows of units not enabled")
    if any(v in count for v in OTHER):
        print(", ".join(f"{count[v]} {v}" for v in OTHER if v in count))
    print(f"{count.get('killed', 0)} killed, {count.get('survived', 0)} survived, "
          f"{count.get('not built', 0)} not built")
    sys.exit(1 if failing else 0)

if __name__ == "__main__":
    main()
