#!/usr/bin/env python3
# =============================================================================
# scenarios.py : scenario cover points seen in the test logs
# =============================================================================
"""Reads the logs of a test run and reports which scenario cover points the
tests reached, as far as the testbenches print them.

Top-level points come from the INFO lines of dv/tb (commit, malformed frame,
error range and flush lines), counted only in a test whose closing INFO line
shows at least one compared frame. Unit points come from the closing summary
lines of the sequencer, DMA and tile-cache testbenches. A point reached only
by failing tests is reported as such. A log of a listed bench that lacks its
summary line is an error.
"""

import argparse
import collections
import math
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))

import run_tests  # noqa: E402

DEPTHS = (8, 10, 12, 16)
RANGES = range(4, 17)
HISTORIES = range(1, 6)
SHAPES = ("SHORT_LINE", "LONG_LINE", "NO_TLAST", "EARLY_TUSER", "EARLY_TUSER_MIDLINE",
          "EXTRA_LINES", "MID_START")
RESPONSES = {2: "SLVERR", 3: "DECERR"}
HOLDS = ("enable", "config", "slot-writes", "slot-ref", "slot-read", "tag", "decision",
         "drain")
FLUSHES = ("request", "size", "base", "malformed", "extra")


# =============================================================================
# Cover point table
# =============================================================================

def point_names():
    names = []
    names += [f"top: block size {size}" for size in (8, 16)]
    names += [f"top: depth {depth} bits" for depth in DEPTHS]
    names += [f"top: history {history}" for history in HISTORIES]
    names += [f"top: search range {value}" for value in RANGES]
    names.append("top: odd block count at 8x8")
    names += [f"top: malformed {shape.lower()}" for shape in SHAPES]
    names += [f"top: read error {name}" for name in RESPONSES.values()]
    names += [f"top: write error {name}" for name in RESPONSES.values()]
    names.append("top: flush command")
    names.append("top: scene cut")
    names += [f"seq: flush by {cause}" for cause in FLUSHES]
    names.append("seq: scene cut drop and SCENE_CUT event")
    names += [f"seq: frame with {count} references" for count in range(5)]
    names += [f"seq: start of frame held by {hold}" for hold in HOLDS]
    names += ["seq: read error", "seq: write error", "seq: commit refused",
              "seq: reset with traffic"]
    names += ["dma: failed read burst", "dma: failed write burst",
              "dma: 32 reads outstanding", "dma: 16 writes outstanding",
              "dma: reset with traffic in flight"]
    names += ["cache: read waiting on a commit", "cache: window off x", "cache: window off y",
              "cache: poison by failed burst", "cache: poison by failed slot",
              "cache: late slot failure"]
    return names


# =============================================================================
# Log parsing
# =============================================================================

def top_points(text):
    closing = re.findall(r"^INFO\s+\d+ (\d+) frames compared", text, re.M)
    if not closing:
        return None
    if int(closing[-1]) == 0:
        return set()
    hits = set()
    for width, depth, block, value, history in re.findall(
            r"^INFO\s+\d+ commit (\d+)x\d+ depth=(\d+) block=(\d+) range=(\d+) history=(\d+)",
            text, re.M):
        hits |= {f"top: block size {block}", f"top: depth {depth} bits",
                 f"top: history {history}", f"top: search range {value}"}
        if block == "8" and math.ceil(int(width) / 8) % 2 == 1:
            hits.add("top: odd block count at 8x8")
    for shape in re.findall(r"sent as SHAPE_(\w+)", text):
        hits.add(f"top: malformed {shape.lower()}")
    for kind, answer in re.findall(r"^INFO\s+\d+ (reads of|writes to) \[.*\) answer (\d+)",
                                   text, re.M):
        if int(answer) in RESPONSES:
            what = "read" if kind == "reads of" else "write"
            hits.add(f"top: {what} error {RESPONSES[int(answer)]}")
    if re.search(r"^INFO\s+\d+ flush requested", text, re.M):
        hits.add("top: flush command")
    return hits


def seq_points(text):
    flushes = re.search(r"^flushes: request (\d+) size (\d+) base (\d+) malformed (\d+) "
                        r"extra (\d+), scene-cut drops (\d+)", text, re.M)
    refs = re.search(r"^frames by references: (\d+) (\d+) (\d+) (\d+) (\d+), "
                     r"read errors (\d+), write errors (\d+)", text, re.M)
    holds = re.search(r"^holds seen: " + " ".join(rf"{h} (\d+)" for h in HOLDS), text, re.M)
    totals = re.search(r"^cycles \d+, .* commits \d+ passed (\d+) refused, resets (\d+)",
                       text, re.M)
    if not (flushes and refs and holds and totals):
        return None
    hits = {f"seq: flush by {cause}" for cause, count in zip(FLUSHES, flushes.groups())
            if int(count)}
    if int(flushes[6]) and "event SCENE_CUT driven by the sequencer and checked" in text:
        hits.add("seq: scene cut drop and SCENE_CUT event")
    hits |= {f"seq: frame with {count} references" for count in range(5) if int(refs[count + 1])}
    hits |= {f"seq: start of frame held by {hold}" for hold, count in zip(HOLDS, holds.groups())
             if int(count)}
    for label, value in (("read error", refs[6]), ("write error", refs[7]),
                         ("commit refused", totals[1]), ("reset with traffic", totals[2])):
        if int(value):
            hits.add(f"seq: {label}")
    return hits


def dma_points(text):
    counts = re.search(r"^reads \d+, writes \d+, failed read bursts (\d+), "
                       r"failed write bursts (\d+)", text, re.M)
    peaks = re.search(r"^max outstanding reads (\d+), writes (\d+)", text, re.M)
    if not (counts and peaks):
        return None
    hits = set()
    if int(counts[1]):
        hits.add("dma: failed read burst")
    if int(counts[2]):
        hits.add("dma: failed write burst")
    if int(peaks[1]) >= 32:
        hits.add("dma: 32 reads outstanding")
    if int(peaks[2]) >= 16:
        hits.add("dma: 16 writes outstanding")
    if re.search(r"^reset at cycle \d+ with traffic in flight", text, re.M):
        hits.add("dma: reset with traffic in flight")
    return hits


def cache_points(text):
    reads = re.search(r"^reads \d+ \(waiting on commit (\d+), off x (\d+), off y (\d+)\)",
                      text, re.M)
    poison = re.search(r"^poisoned pixels: (\d+) by failed burst, (\d+) by failed slot",
                       text, re.M)
    if not (reads and poison):
        return None
    hits = set()
    for label, value in (("read waiting on a commit", reads[1]), ("window off x", reads[2]),
                         ("window off y", reads[3]), ("poison by failed burst", poison[1]),
                         ("poison by failed slot", poison[2])):
        if int(value):
            hits.add(f"cache: {label}")
    late = re.search(r"^late slot failures (\d+)", text, re.M)
    if late and int(late[1]):
        hits.add("cache: late slot failure")
    return hits


PARSERS = {"tb_top": top_points, "tb_seq": seq_points, "tb_dma": dma_points,
           "tb_cache": cache_points}


# =============================================================================
# Report
# =============================================================================

def collect(log_dir, tests):
    passing = collections.defaultdict(list)
    failing = collections.defaultdict(list)
    problems = []
    for name, _, top, _ in tests:
        parser = PARSERS.get(top)
        if parser is None:
            continue
        log = log_dir / f"{name}.log"
        if not log.exists():
            problems.append(f"{name}: no log")
            continue
        text = log.read_text(errors="replace")
        hits = parser(text)
        if hits is None:
            problems.append(f"{name}: summary lines missing from the log")
            continue
        passed = re.search(r"^TEST PASSED\s*$", text, re.M) is not None
        for hit in hits:
            (passing if passed else failing)[hit].append(name)
    return passing, failing, problems


def shorten(names):
    shown = ", ".join(sorted(names)[:3])
    return shown + (f" and {len(names) - 3} more" if len(names) > 3 else "")


def scenario_report(log_dir, tests):
    passing, failing, problems = collect(log_dir, tests)
    rule = "=" * 78
    out = [rule, "Scenario cover points in the logs", rule, ""]
    missed = 0
    for name in point_names():
        if passing[name]:
            state, where = "HIT", shorten(passing[name])
        elif failing[name]:
            state, where = "FAILING ONLY", shorten(failing[name])
        else:
            state, where = "NOT HIT", ""
            missed += 1
        out.append(f"{name:44} {state:13} {where}")
    out.append("")
    out.append(f"{len(point_names()) - missed} of {len(point_names())} cover points reached")
    out += ["ERROR " + problem for problem in problems]
    return "\n".join(out) + "\n", not problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log_dir", type=pathlib.Path)
    parser.add_argument("--output", type=pathlib.Path)
    args = parser.parse_args()
    tests = run_tests.read_lists("", sorted(run_tests.LIST_DIR.glob("*.list")))
    text, ok = scenario_report(args.log_dir, tests)
    print(text)
    if args.output:
        args.output.write_text(text)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
