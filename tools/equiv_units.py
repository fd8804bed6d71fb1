#!/usr/bin/env python3
# =============================================================================
# equiv_units.py : eqcheck of a netlist unit by unit
# =============================================================================
"""Prove a netlist with kept units against the RTL, one eqcheck job per unit.

Each module of the netlist, the top included, is proved against a gatesyn
reference of the same module in which the units that it instantiates are
black boxes, so that these are compared at their pins. The jobs of the
modules named by --hint-units are guided by the stages of a synthesis of that
module alone, with the same units as black boxes. Prints one line per unit and
exits 1 unless every job ends in a proof.
"""

import argparse
import concurrent.futures
import json
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE_RE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
VARIANT_RE = re.compile(r"^(.+?)__[0-9a-f]+$")
BOX_RE = re.compile(r"^// (\S+): (\S+) #\((.*)\)$")
CELLS_RE = re.compile(r"\[FLOW-040\] (\d+) cells")
PARAMETER_RE = re.compile(r"\.(\w+)\(([^()]*)\)")
HEX_RE = re.compile(r"^\d*'[sS]?[hH]([0-9a-fA-F_]+)$")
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
    parser.add_argument("--hint-units", default="", help="comma-separated modules synthesized alone for hints")
    parser.add_argument("--clock-period", help="clock period of the hint synthesis in ps")
    parser.add_argument("--syn-threads", type=int, default=1)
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


def source_name(module):
    # A unit kept with several sets of parameters is written once for each,
    # as NAME__HASH
    match = VARIANT_RE.match(module)
    return match.group(1) if match else module


def instances(text):
    return [(match.group(1), match.group(2)) for match in map(INSTANCE_RE.match, text.splitlines()) if match]


def count_instances(text):
    return len(instances(text))


def kept_instances(text, modules):
    return {name: kind for kind, name in instances(text) if kind in modules}


def parents_first(modules, top):
    order = []
    placed = set()

    def visit(module):
        if module not in placed:
            placed.add(module)
            order.append(module)
            for kind in sorted(set(kept_instances(modules[module], modules).values())):
                visit(kind)

    visit(top)
    return order


# =============================================================================
# References
# =============================================================================

def parameter_value(value):
    match = HEX_RE.match(value.strip())
    return str(int(match.group(1).replace("_", ""), 16)) if match else value.strip()


def write_reference(args, sources, module, folder, boxes, parameters):
    command = ["gatesyn", "ref", "--top", source_name(module), "--ignore-assertions", "--boxes-by-parameters"]
    for define in args.define:
        command += ["-D", define]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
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


def match_boxes(module, folder, netlist_kinds):
    """Pair each kept child of the netlist with its box in the reference.

    Both sides keep the instance names of the source, but name a child that
    has parameters by hashes of their own. Returns the box name and the
    parameters for each child module, or a problem.
    """
    boxes = {}
    for line in (folder / "in" / "ref.v.boxes").read_text().splitlines():
        match = BOX_RE.match(line)
        if match:
            parameters = [(name, parameter_value(value)) for name, value in PARAMETER_RE.findall(match.group(3))]
            boxes[match.group(1)] = parameters
    reference = {name: kind for kind, name in instances((folder / "in" / "ref.v").read_text())}

    pairs = {}
    for name, kind in sorted(netlist_kinds.items()):
        box = reference.get(name)
        if box is None or source_name(box) != source_name(kind):
            return None, f"{module}: the reference has no box {source_name(kind)} named {name}"
        pair = (box, boxes.get(box, []))
        if pairs.setdefault(kind, pair) != pair:
            return None, f"{module}: {kind} stands for two boxes of the reference"
    return pairs, None


def rename_boxes(text, pairs):
    lines = []
    for line in text.splitlines(keepends=True):
        match = INSTANCE_RE.match(line)
        if match and match.group(1) in pairs:
            line = line.replace(match.group(1), pairs[match.group(1)][0], 1)
        lines.append(line)
    return "".join(lines)


# =============================================================================
# Jobs
# =============================================================================

# Hint runs are small, but only one synthesis runs at a time to hold memory
SYNTHESIS_LOCK = threading.Lock()


def synthesize_hints(args, sources, module, parameters, boxes):
    """Synthesize one unit alone with its stages; returns seconds, cells and a problem."""
    folder = args.work / module / "hints"
    folder.mkdir()
    (folder / "clock.sdc").write_text(f"create_clock -name clk -period {args.clock_period} "
                                      f"[get_ports {args.clock}]\n")
    command = ["gatesyn", "--top", source_name(module), "--ignore-assertions", "--same-polarity",
               "--reset", args.reset, "--sdc", str(folder / "clock.sdc"), "--threads", str(args.syn_threads),
               "--stages", str(args.work / module / "in" / "stages"), "-o", str(folder / "net.v")]
    # Cells as in synth.tcl
    for pattern in ("*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"):
        command += ["--dont-use", pattern]
    for lib in args.cell_lib + args.macro_lib:
        command += ["--lib", lib]
    for define in args.define:
        command += ["-D", define]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]

    # The stages must hold the boxes of the reference under the same names,
    # or eqcheck leaves every stage out.
    for box in boxes:
        command += ["--blackbox", box]
    command += ["--boxes-by-parameters"]
    command += [str(source) for source in sources]

    with SYNTHESIS_LOCK:
        start = time.monotonic()
        with open(folder / "synth.log", "w") as log:
            try:
                status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=args.wall).returncode
            except subprocess.TimeoutExpired:
                return args.wall, None, f"the hint synthesis of {module} overran {args.wall} s"
        seconds = round(time.monotonic() - start)
    cells = CELLS_RE.search((folder / "synth.log").read_text())
    if status != 0 or not cells or not (args.work / module / "in" / "stages" / "hints.lec").is_file():
        return seconds, None, f"the hint synthesis of {module} failed (exit {status}, {folder / 'synth.log'})"
    return seconds, int(cells.group(1)), None


def write_job(args, module, folder):
    libraries = ", ".join(f"'{lib}'" for lib in args.cell_lib + args.macro_lib)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{source_name(module)}'",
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
    if (folder / "in" / "stages").is_dir():
        lines.append("hints: ['in/stages']")
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def unit_boxes(modules, module):
    return sorted({source_name(kind) for kind in kept_instances(modules[module], modules).values()})


def prepare_unit(args, sources, modules, module, parameters):
    """Write the reference and netlist of one module; returns its children's parameters."""
    folder = args.work / module
    (folder / "in").mkdir(parents=True)
    children = kept_instances(modules[module], modules)
    boxes = unit_boxes(modules, module)

    problem = write_reference(args, sources, module, folder, boxes, parameters)
    if problem:
        return {}, problem
    pairs, problem = match_boxes(module, folder, children)
    if problem:
        return {}, problem
    (folder / "in" / "net.v").write_text(rename_boxes(modules[module], pairs))
    write_job(args, module, folder)
    return {kind: pair[1] for kind, pair in pairs.items()}, None


def run_unit(args, sources, module, cells, problem, hint_parameters, boxes):
    folder = args.work / module
    if problem:
        return module, cells, False, "REFUSED", 0, problem

    hinted = ""
    if hint_parameters is not None:
        seconds, hint_cells, problem = synthesize_hints(args, sources, module, hint_parameters, boxes)
        if problem:
            return module, cells, False, "REFUSED", seconds, problem
        write_job(args, module, folder)
        hinted = f", hints from {hint_cells} cells synthesized in {seconds} s"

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
        if hinted:
            hinted += f" ({report.get('hints')})"
    except (OSError, ValueError, KeyError) as error:
        return module, cells, False, "REFUSED", seconds, f"report.json cannot be read ({error})"
    detail = f"{verdict}, peak {peak} MB" + (f", {why}" if why else "") + hinted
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
    hint_units = {unit for unit in args.hint_units.split(",") if unit}
    if hint_units and not args.clock_period:
        fail("--hint-units needs --clock-period")
    if hint_units - set(units):
        fail(f"--hint-units names modules that are not units: {', '.join(sorted(hint_units - set(units)))}")
    file_list = args.source_root / "rtl" / "vtnr.f"
    sources = [args.source_root / line.strip() for line in file_list.read_text().splitlines()
               if line.strip() and not line.strip().startswith(("#", "//"))]

    # Every unit must be a module of its own, and nothing else may be kept
    modules = split_modules(args.netlist)
    expected = set(units) | {args.top}
    found = {source_name(module) for module in modules}
    missing = sorted(expected - found)
    extra = sorted(module for module in modules if source_name(module) not in expected)
    if args.top not in modules:
        fail(f"the netlist lacks the module {args.top}")
    if missing:
        fail(f"the netlist lacks the modules {', '.join(missing)}")
    if extra:
        fail(f"the netlist holds modules that are not units: {', '.join(extra)}")
    order = parents_first(modules, args.top)
    unplaced = sorted(set(modules) - set(order))
    if unplaced:
        fail(f"the netlist holds modules that {args.top} does not reach: {', '.join(unplaced)}")

    # References are written parents first, because a unit with parameters
    # takes them from the box that stands for it in its parent
    shutil.rmtree(args.work, ignore_errors=True)
    args.work.mkdir(parents=True)
    parameters = {}
    problems = {}
    for module in order:
        found_parameters, problems[module] = prepare_unit(args, sources, modules, module,
                                                          parameters.get(module, []))
        parameters.update(found_parameters)

    order = sorted(order, key=lambda module: (module == args.top, -count_instances(modules[module])))
    only = [module for module in args.only.split(",") if module]
    if only:
        unknown = sorted(set(only) - set(order))
        if unknown:
            fail(f"--only names modules that are not in the netlist: {', '.join(unknown)}")
        order = [module for module in order if module in only]
        say(f"eqcheck: only {', '.join(order)} are checked, so a pass covers these alone")
    say(f"eqcheck: {len(modules) - 1} unit modules and {args.top} in the netlist, {args.jobs} at a time, "
        f"budget {args.wall} s and {args.rss} GB each, logs in {args.work}")
    for module in sorted(module for module in parameters if parameters[module]):
        values = ", ".join(f"{name}={value}" for name, value in parameters[module])
        say(f"eqcheck: {module} is {source_name(module)} with {values}")
    if hint_units:
        say(f"eqcheck: {', '.join(sorted(hint_units))} synthesized alone for hints, with their units as "
            f"black boxes, one at a time, clock period {args.clock_period} ps")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_unit, args, sources, module, count_instances(modules[module]), problems[module],
                               parameters.get(module, []) if source_name(module) in hint_units else None,
                               unit_boxes(modules, module))
                   for module in order]
        for future in concurrent.futures.as_completed(futures):
            module, cells, passed, verdict, seconds, detail = future.result()
            results.append((module, passed))
            say(f"eqcheck: {module:<26} {verdict:<11} {cells:>8} cells {seconds:>6} s  {detail}")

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
