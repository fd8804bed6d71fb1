#!/usr/bin/env python3
# =============================================================================
# summary.py : proof results table from the proof folders
# =============================================================================
"""Reads every task of every .sby file in this folder, finds its result in
<build>/<file>_<task>/status, and prints one line per task. Exits non-zero
unless every task passed, and a missing or unreadable result counts as a
failure."""

import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent


def sections(text):
    current = None
    found = {}
    for line in text.splitlines():
        line = line.split("#", 1)[0].rstrip()
        if not line.strip():
            continue
        header = re.fullmatch(r"\[(\w+)\]", line.strip())
        if header:
            current = header.group(1)
            found.setdefault(current, [])
        elif current:
            found[current].append(line.strip())
    return found


def task_tags(task_lines):
    tags = {}
    for line in task_lines:
        words = line.split()
        tags[words[0]] = set(words)
    return tags


def pick(lines, tags, key):
    """Value of an option or engine line whose tag prefix matches the task."""
    value = None
    for line in lines:
        match = re.fullmatch(r"(?:(\w+):\s*)?(.*)", line)
        tag, body = match.group(1), match.group(2)
        if tag and tag not in tags:
            continue
        if key is None:
            value = body
        elif body.split()[0] == key:
            value = body.split(None, 1)[1]
    return value


def describe(options, engines, tags):
    mode = pick(options, tags, "mode")
    depth = pick(options, tags, "depth") or "20"
    engine = pick(engines, tags, None) or "?"
    if mode == "prove" and engine.startswith("abc pdr"):
        kind = "unbounded (PDR)"
    elif mode == "prove":
        kind = f"k-induction, k = {depth}"
    elif mode == "cover":
        kind = f"cover, depth {depth}"
    else:
        kind = f"bounded, depth {depth}"
    return kind, engine


def main():
    build = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else pathlib.Path("build/formal")
    rows = []
    failed = 0
    for sby in sorted(HERE.glob("*.sby")):
        parts = sections(sby.read_text())
        tags = task_tags(parts.get("tasks", []))
        for task, task_set in tags.items():
            kind, engine = describe(parts.get("options", []), parts.get("engines", []), task_set)
            folder = build / f"{sby.stem}_{task}"
            status_file = folder / "status"
            log_file = folder / "logfile.txt"
            status = status_file.read_text().split()[0] if status_file.exists() else "MISSING"
            seconds = "?"
            if log_file.exists():
                match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)",
                                  log_file.read_text(errors="replace"))
                if match:
                    seconds = match.group(1)
            if status != "PASS" or seconds == "?":
                failed += 1
            rows.append((f"{sby.stem}_{task}", status, kind, engine, seconds))

    if not rows:
        print("formal: no proof tasks found")
        return 1
    lines = [f"{'task':24} {'result':8} {'kind':24} {'engine':16} seconds"]
    lines += [f"{r[0]:24} {r[1]:8} {r[2]:24} {r[3]:16} {r[4]}" for r in rows]
    lines.append(f"{len(rows) - failed} of {len(rows)} tasks passed")
    text = "\n".join(lines)
    print(text)
    build.mkdir(parents=True, exist_ok=True)
    (build / "summary.txt").write_text(text + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
