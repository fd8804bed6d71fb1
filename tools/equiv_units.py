#!/usr/bin/env python3
# =============================================================================
# equiv_units.py : eqcheck of a netlist unit by unit
# =============================================================================
"""Prove a netlist with kept units against the RTL, one eqcheck job per unit.

Each module of the netlist, the top included, is proved against a gatesyn
reference of the same module in which the units that it instantiates are
black boxes, so that these are compared at their pins. Prints one line
per unit and exits 1 unless every job ends in a proof.
"""

import argparse
import concurrent.futures
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE_RE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
VERDICTS = {0: "EQUIVALENT", 1: "DIFFERENT", 2: "NO ANSWER"}

# Extra seconds before a job that overruns its own budget is stopped
WALL_MARGIN_S = 600


SUMMARY = []


def say(line):
    print(line, flush=True)
    SUMMARY.append(line)


def fail(message):
    say(f"eqcheck: FAILED, {message}")
    sys.exit(1)


def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="comma-separated modules")
    parser.add_argument("--source-root", required=True, type=Path)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--cell-lib", action="append", default=[])
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--only", default="", help="comma-separated modules to check, all if empty")
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--reset-cycles", type=int, default=2)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--rss", type=int, default=10)
    return parser.parse_args()


# =============================================================================
# Netlist
# =============================================================================

def split_modules(path):
    modules = {}
    name = None
    lines = []
    for line in path.read_text().splitlines(keepends=True):
        match = MODULE_RE.match(line)
        if name is None and match:
            name = match.group(1)
            lines = []
        if name is not None:
            lines.append(line)
            if line.startswith("endmodule"):
                if name in modules:
                    fail(f"{path} defines {name} twice")
                modules[name] = "".join(lines)
                name = None
    if name is not None:
        fail(f"{path} ends inside module {name}")
    return modules


def count_instances(text):
    return sum(1 for line in text.splitlines() if INSTANCE_RE.match(line))


def kept_children(text, kept):
    types = {match.group(1) for match in map(INSTANCE_RE.match, text.splitlines()) if match}
    return sorted(types & kept)


# =============================================================================
# Jobs
# =============================================================================

def write_reference(args, sources, module, folder, boxes):
    command = ["gatesyn", "ref", "--top", module, "--ignore-assertions"]
    for define in args.define:
        command += ["-D", define]
    for lib in args.macro_lib:
        command += ["--lib", lib]
    for box in boxes:
        command += ["--blackbox", box]
    command += ["-o", str(folder / "in" / "ref.v"), "--findings", str(folder / "in" / "findings.txt")]
    command += [str(source) for source in sources]
    with open(folder / "ref.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not (folder / "in" / "ref.v").is_file():
        return f"the reference of {module} was not written (exit {status}, {folder / 'ref.log'})"
    return None


def write_job(args, module, folder):
    libraries = ", ".join(f"'{lib}'" for lib in args.cell_lib + args.macro_lib)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{module}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        f"reset: {{{args.reset}: 0}}",
        f"reset_cycles: {args.reset_cycles}",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.rss}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def run_unit(args, sources, module, text, boxes):
    folder = args.work / module
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "in").mkdir(parents=True)
    (folder / "in" / "net.v").write_text(text)
    cells = count_instances(text)

    problem = write_reference(args, sources, module, folder, boxes)
    if problem:
        return module, cells, False, "REFUSED", 0, problem
    write_job(args, module, folder)

    start = time.monotonic()
    try:
        with open(folder / "run.log", "w") as log:
            status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=args.wall + WALL_MARGIN_S).returncode
    except subprocess.TimeoutExpired:
        seconds = round(time.monotonic() - start)
        return module, cells, False, "NO ANSWER", seconds, "eqcheck overran its budget and was stopped"
    seconds = round(time.monotonic() - start)

    try:
        report = json.loads((folder / "report.json").read_text())
        verdict = report["verdict"]
        why = report.get("why") or ""
        peak = report.get("resources", {}).get("peak_rss_mb")
    except (OSError, ValueError, KeyError) as error:
        return module, cells, False, "REFUSED", seconds, f"report.json cannot be read ({error})"
    detail = f"{verdict}, peak {peak} MB" + (f", {why}" if why else "")
    passed = status == 0 and verdict == "EQUIVALENT"
    return module, cells, passed, VERDICTS.get(status, f"REFUSED (exit {status})"), seconds, detail


# =============================================================================
# Main
# =============================================================================

def main():
    args = parse_arguments()
    units = [unit for unit in args.units.split(",") if unit]
    if not units:
        fail("no unit is named")
    if not args.netlist.is_file():
        fail(f"{args.netlist} is missing")
    file_list = args.source_root / "rtl" / "vtnr.f"
    sources = [args.source_root / line.strip() for line in file_list.read_text().splitlines()
               if line.strip() and not line.strip().startswith(("#", "//"))]

    # Every unit must be a module of its own, and nothing else may be kept
    modules = split_modules(args.netlist)
    expected = set(units) | {args.top}
    missing = sorted(expected - set(modules))
    extra = sorted(set(modules) - expected)
    if missing:
        fail(f"the netlist lacks the modules {', '.join(missing)}")
    if extra:
        fail(f"the netlist holds modules that are not units: {', '.join(extra)}")

    shutil.rmtree(args.work, ignore_errors=True)
    args.work.mkdir(parents=True)
    order = sorted(units, key=lambda unit: -count_instances(modules[unit])) + [args.top]
    only = [module for module in args.only.split(",") if module]
    if only:
        unknown = sorted(set(only) - set(order))
        if unknown:
            fail(f"--only names modules that are not units: {', '.join(unknown)}")
        order = [module for module in order if module in only]
        say(f"eqcheck: only {', '.join(order)} are checked, so a pass covers these alone")
    say(f"eqcheck: {len(units)} units and {args.top} in the netlist, {args.jobs} at a time, "
        f"budget {args.wall} s and {args.rss} GB each, logs in {args.work}")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_unit, args, sources, module, modules[module],
                               kept_children(modules[module], set(units)))
                   for module in order]
        for future in concurrent.futures.as_completed(futures):
            module, cells, passed, verdict, seconds, detail = future.result()
            results.append((module, passed))
            say(f"eqcheck: {module:<20} {verdict:<11} {cells:>8} cells {seconds:>6} s  {detail}")

    failed = [module for module, passed in results if not passed]
    try:
        if failed:
            fail(f"not proved: {', '.join(sorted(failed))}")
        if only:
            say(f"eqcheck: the {len(order)} modules checked are equivalent to the RTL")
        else:
            say(f"eqcheck: every unit, and {args.top} with the units as boxes, is equivalent to the RTL")
    finally:
        (args.work / "summary.txt").write_text("\n".join(SUMMARY) + "\n")


if __name__ == "__main__":
    main()
