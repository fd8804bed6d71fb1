#!/usr/bin/env python3
# =============================================================================
# report.py : RTL line and branch coverage from merged data
# =============================================================================
"""Reads a merged Verilator coverage file and reports line and branch
coverage of rtl/*.sv per file and in total, after the exclusions.

Line coverage counts source lines. A line counts when it lies in the span of
a line or branch point that is not excluded, and it is hit when one of those
points has a count above zero. Branch coverage counts decision arms: every
point of type branch (an if arm and its else arm, written or not) and every
line point opened by if, else, elsif or case (the arms of an if-else chain
and the items of a case, default included).

Points of the same file, line, column and kind are summed over instances and
benches. Code that elaboration removes (generate branches not built, arms
under a constant condition) and continuous assignments carry no point.

The exclusion file holds one exclusion a line: <file glob> | <selector> |
<reason>. Selectors are "ifndef SYNTHESIS" (every line between that directive
and its `endif), "return arms" (arms whose only statement is a return),
"text: <string>" (points whose first line holds the string) and
"lines: <first>-<last>". An exclusion without a reason, with an unknown
selector or that matches no point is an error and fails the report.
"""

import argparse
import collections
import dataclasses
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 90.0
ARM_OPENERS = {"if", "else", "elsif", "case"}
SHOWN_BLOCKS = 8


# =============================================================================
# Reading
# =============================================================================

@dataclasses.dataclass
class Point:
    file: str
    line: int
    column: int
    kind: str
    opener: str
    span: set
    count: int = 0

    @property
    def is_arm(self):
        return self.kind == "branch" or (self.kind == "line" and self.opener in ARM_OPENERS)


def parse_span(text, first):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def read_points(path):
    points = {}
    other_kinds = collections.Counter()
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a coverage file")
    for number, row in enumerate(text[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", row)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:])
        name = fields.get("f", "")
        if not fnmatch.fnmatch(name, "rtl/*.sv"):
            continue
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            other_kinds[kind] += 1
            continue
        line = int(fields["l"])
        key = (name, line, int(fields.get("n", 0)), kind, fields.get("o", ""))
        if key not in points:
            points[key] = Point(name, line, key[2], kind, key[4], set())
        points[key].span |= parse_span(fields.get("S", ""), line)
        points[key].count += int(match[2])
    return list(points.values()), other_kinds


# =============================================================================
# Exclusions
# =============================================================================

@dataclasses.dataclass
class Exclusion:
    number: int
    pattern: str
    selector: str
    reason: str
    points: int = 0


def read_exclusions(path):
    exclusions, problems = [], []
    for number, row in enumerate(path.read_text().splitlines(), 1):
        row = row.strip()
        if not row or row.startswith("#"):
            continue
        fields = [field.strip() for field in row.split("|")]
        if len(fields) != 3 or not all(fields):
            problems.append(f"exclusions line {number}: expected <glob> | <selector> | <reason>")
            continue
        if not re.fullmatch(r"ifndef SYNTHESIS|return arms|text: .+|lines: \d+-\d+", fields[1]):
            problems.append(f"exclusions line {number}: unknown selector '{fields[1]}'")
            continue
        exclusions.append(Exclusion(number, *fields))
    return exclusions, problems


def synthesis_off_lines(source):
    lines, depth = set(), 0
    for number, text in enumerate(source, 1):
        stripped = text.strip()
        if depth:
            lines.add(number)
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                depth += 1
            elif stripped.startswith("`endif"):
                depth -= 1
        elif re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            lines.add(number)
            depth = 1
    return lines


def is_return_arm(point, source):
    if not point.is_arm:
        return False
    kinds = set()
    for line in point.span:
        text = source[line - 1].split("//", 1)[0].strip() if line <= len(source) else ""
        if re.fullmatch(r"(end\s*)?(else\s*)?(if\s*\(.*\)\s*)?(begin)?", text):
            continue
        kinds.add("return" if re.fullmatch(r"([^:]*:\s*)?return\b.*;\s*(end)?", text) else "other")
    return kinds == {"return"}


def excluded_by(exclusion, point, source, off_lines):
    if not fnmatch.fnmatch(point.file, exclusion.pattern):
        return False
    selector = exclusion.selector
    if selector == "ifndef SYNTHESIS":
        return point.line in off_lines
    if selector == "return arms":
        return is_return_arm(point, source)
    if selector.startswith("text: "):
        return (point.line <= len(source)
                and selector[len("text: "):] in source[point.line - 1])
    low, high = map(int, selector[len("lines: "):].split("-"))
    return low <= point.line <= high


# =============================================================================
# Figures
# =============================================================================

@dataclasses.dataclass
class FileFigures:
    name: str
    lines_hit: int = 0
    lines: int = 0
    arms_hit: int = 0
    arms: int = 0
    excluded: int = 0
    missed: list = dataclasses.field(default_factory=list)
    unmeasured: list = dataclasses.field(default_factory=list)

    @staticmethod
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    @property
    def line_percent(self):
        return self.percent(self.lines_hit, self.lines)

    @property
    def arm_percent(self):
        return self.percent(self.arms_hit, self.arms)


def figures_of(name, points, exclusions, source_dir):
    source = (source_dir / name).read_text(errors="replace").splitlines()
    off_lines = synthesis_off_lines(source)
    result = FileFigures(name)
    kept = []
    for point in points:
        matches = [e for e in exclusions if excluded_by(e, point, source, off_lines)]
        for exclusion in matches:
            exclusion.points += 1
        if matches:
            result.excluded += 1
            if any(e.selector != "ifndef SYNTHESIS" for e in matches):
                result.unmeasured.append(point)
        else:
            kept.append(point)

    hit_by_line = {}
    for point in kept:
        for line in point.span:
            hit_by_line[line] = hit_by_line.get(line, False) or point.count > 0
    result.lines = len(hit_by_line)
    result.lines_hit = sum(hit_by_line.values())

    arms = [p for p in kept if p.is_arm]
    result.arms = len(arms)
    result.arms_hit = sum(p.count > 0 for p in arms)
    result.missed = sorted((p for p in kept if p.count == 0),
                           key=lambda p: (-len(p.span), p.line))
    return result


def describe(point):
    lines = sorted(point.span)
    where = f"{lines[0]}" if len(lines) == 1 else f"{lines[0]}-{lines[-1]}"
    kind = point.opener if point.is_arm else "block"
    return f"line {point.line:5}  {kind:6} spans {where:11} ({len(lines)} lines)"


# =============================================================================
# Report
# =============================================================================

@dataclasses.dataclass
class Summary:
    text: str
    met: bool


def describe_tree():
    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                          capture_output=True, text=True).stdout.strip() or "unknown"
    local = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=ROOT,
                           capture_output=True, text=True).stdout.split()[1::2]
    return f"commit {head}, rtl files differing from it: {' '.join(local) or 'none'}\n"


def tree_state(source_dir):
    record = source_dir / "tree.txt"
    tree = record.read_text().strip() if record.exists() else describe_tree().strip()
    changed = []
    for path in sorted((source_dir / "rtl").glob("*.sv")):
        current = ROOT / path.relative_to(source_dir)
        if not current.exists() or current.read_bytes() != path.read_bytes():
            changed.append(str(path.relative_to(source_dir)))
    return tree, changed


def write_report(merged, exclusion_path, output, source_dir, runs=(), build_seconds=None,
                 seconds=None):
    points, other_kinds = read_points(merged)
    exclusions, problems = read_exclusions(exclusion_path)
    by_file = collections.defaultdict(list)
    for point in points:
        by_file[point.file].append(point)
    figures = [figures_of(name, by_file[name], exclusions, source_dir)
               for name in sorted(by_file)]
    for exclusion in exclusions:
        if not exclusion.points:
            problems.append(f"exclusions line {exclusion.number}: matches no point")
    no_points = sorted(str(path.relative_to(source_dir))
                       for path in (source_dir / "rtl").glob("*.sv")
                       if str(path.relative_to(source_dir)) not in by_file)
    tree, changed = tree_state(source_dir)

    total = FileFigures("total")
    for item in figures:
        total.lines += item.lines
        total.lines_hit += item.lines_hit
        total.arms += item.arms
        total.arms_hit += item.arms_hit
        total.excluded += item.excluded
    met = (total.line_percent >= TARGET and total.arm_percent >= TARGET
           and not problems and bool(figures))

    out = []
    rule = "=" * 78
    out += [rule, "RTL line and branch coverage", rule, ""]
    out.append(tree)
    if changed:
        out.append("rtl files changed since the run began, lines are those of the run: "
                   + " ".join(changed))
    out.append("")
    out.append(f"{'file':32} {'lines':>13} {'line %':>7} {'arms':>11} {'arm %':>7} {'excl':>5}")
    for item in figures + [total]:
        flag = "" if min(item.line_percent, item.arm_percent) >= TARGET else "  below"
        out.append(f"{item.name:32} {item.lines_hit:6}/{item.lines:<6} {item.line_percent:7.1f}"
                   f" {item.arms_hit:5}/{item.arms:<5} {item.arm_percent:7.1f}"
                   f" {item.excluded:5}{flag}")
    out.append("")
    out.append(f"target {TARGET:.0f}% of lines and of branch arms: {'MET' if met else 'NOT MET'}")
    if no_points:
        out.append("rtl files without a coverage point: " + " ".join(no_points))
    for kind, count in sorted(other_kinds.items()):
        out.append(f"rtl points of kind '{kind}' not counted: {count}")
    for problem in problems:
        out.append("ERROR " + problem)

    out += ["", rule, "Exclusions applied", rule, ""]
    for exclusion in exclusions:
        out.append(f"{exclusion.points:5} points  {exclusion.pattern} | {exclusion.selector}")
    out.append("")
    out.append("excluded points outside ifndef SYNTHESIS, with their counts:")
    for item in figures:
        out += [f"  {item.name} {describe(point)} count {point.count}"
                for point in sorted(item.unmeasured, key=lambda p: p.line)]

    out += ["", rule, "Largest missed points of every file", rule, ""]
    for item in figures:
        if not item.missed:
            continue
        below = min(item.line_percent, item.arm_percent) < TARGET
        out.append(f"{item.name} ({len(item.missed)} missed points"
                   f"{', below target' if below else ''})")
        out += ["  " + describe(point) for point in item.missed[:SHOWN_BLOCKS]]
        out.append("")

    if runs:
        out += [rule, "Tests", rule, ""]
        out += [f"{state:24} {name:34} {secs:6.1f}s" for name, state, secs in runs]
        out.append("")
    if seconds is not None:
        out.append(f"last build ended after {build_seconds / 60:.1f} min, "
                   f"whole run {seconds / 60:.1f} min")

    text = "\n".join(out) + "\n"
    output.write_text(text)
    return Summary(text, met)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", type=pathlib.Path)
    parser.add_argument("--exclusions", type=pathlib.Path,
                        default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--output", type=pathlib.Path, default=pathlib.Path("report.txt"))
    parser.add_argument("--source", type=pathlib.Path, default=ROOT,
                        help="folder holding rtl/ as it was built")
    args = parser.parse_args()
    summary = write_report(args.merged, args.exclusions, args.output, args.source)
    print(summary.text)
    sys.exit(0 if summary.met else 1)


if __name__ == "__main__":
    main()
