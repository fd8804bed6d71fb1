#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : figures and checks of a layout run
# =============================================================================
"""Print the routed figures of doc/layout.rst from the reports of make pnr.

Exits 1 when a target of doc/layout.rst section 2.1 is missed, or when a
report, figure or line that a check needs is missing or cannot be read.
"""

import argparse
import ast
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "vtnr_top"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = {"setup": "max", "hold": "min"}
PATH_COUNT = 5

# stated clock, 320 MHz
CLOCK_PORT = "i_clk"
CLOCK_PERIOD_PS = 3125.0

STARTPOINT_RE = re.compile(r"^Startpoint: (\S+)")
ENDPOINT_RE = re.compile(r"^Endpoint: (\S+)")
SLACK_RE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")
CORNER_RE = re.compile(r"^Corner: (\S+)")
PATH_TYPE_RE = re.compile(r"^Path Type: (\S+)")
DRC_RE = re.compile(r"^violation type: (.+)$")

FINISH_KEYS = {
    "die_area_um2": "finish__design__die__area",
    "core_area_um2": "finish__design__core__area",
    "cell_area_um2": "finish__design__instance__area",
    "stdcell_area_um2": "finish__design__instance__area__stdcell",
    "macro_area_um2": "finish__design__instance__area__macros",
    "utilisation": "finish__design__instance__utilization",
    "instances": "finish__design__instance__count",
    "macros": "finish__design__instance__count__macros",
    "setup_ws_ps_all_corners": "finish__timing__setup__ws",
    "hold_ws_ps_all_corners": "finish__timing__hold__ws",
    "setup_tns_ps": "finish__timing__setup__tns",
    "hold_tns_ps": "finish__timing__hold__tns",
    "setup_violations": "finish__timing__drv__setup_violation_count",
    "hold_violations": "finish__timing__drv__hold_violation_count",
    "max_slew_violations": "finish__timing__drv__max_slew",
    "max_cap_violations": "finish__timing__drv__max_cap",
    "design_nets": "finish__design__nets",
}
ROUTE_DRC_KEY = "detailedroute__route__drc_errors"
ROUTE_KEYS = {
    "routed_nets": "detailedroute__route__net",
    "routed_special_nets": "detailedroute__route__net__special",
    "route_violations_not_counted": "detailedroute__route__drc_errors_not_counted",
    "antenna_nets": "detailedroute__antenna__violating__nets",
    "antenna_pins": "detailedroute__antenna__violating__pins",
}
ANTENNA_NETS_RE = re.compile(r"ANT-0002\] Found (\d+) net violations")
ANTENNA_PINS_RE = re.compile(r"ANT-0001\] Found (\d+) pin violations")
ANTENNA_NET_RE = re.compile(r"^Net: (\S+)")
UNROUTED_LINE = "Design has unrouted nets."
HOLD_BUFFER_KEYS = {
    "hold_buffers_cts": ("4_1_cts.json", "cts__design__instance__count__hold_buffer"),
    "hold_buffers_global_route": ("5_1_grt.json", "globalroute__design__instance__count__hold_buffer"),
}
ESTIMATE_LINE = "Falling back to global route-based estimates"

# Constraints
SDC_DELAY_RE = re.compile(r"^set_(input|output)_delay\s+(-?[0-9.]+)\s+(.*?)\s*\[get_ports \{([^}]*)\}\]\s*$")
SDC_EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                  "set_clock_groups", "set_disable_timing", "set_case_analysis")
SDC_STATED_DELAY_RE = re.compile(r"-(min|max)\s+(\$\w+|\[expr \{[^}]*\}\]|-?[0-9.]+)\s")
REASON_RE = re.compile(r"^#\s*\w")
SDC_VALUE_RE = re.compile(r"-?[0-9.]+|\[expr \{.*\}\]")
OPERATORS = {ast.Add: lambda a, b: a + b, ast.Sub: lambda a, b: a - b,
             ast.Mult: lambda a, b: a * b, ast.Div: lambda a, b: a / b}

# Netlists
RTL_UNIT_RE = re.compile(r"^\s*(vtnr_\w+)\s+(u_\w+)\s*\(")
RTL_UNIT_PARAMETERS_RE = re.compile(r"^\s*(vtnr_\w+)\s*#\s*\(")
RTL_UNIT_NAME_RE = re.compile(r"^\s*\)\s*(u_\w+)\s*\(")
MODULE_RE = re.compile(r"^module\s+([\w$]+)")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([\w$]+)\s*;")
INSTANCE_RE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
NOT_INSTANCES = {"module", "input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1",
                 "tri", "endmodule"}


def fail(message):
    print(f"pnr_summary: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")


def figure(metrics, key, path):
    if key not in metrics or not isinstance(metrics[key], (int, float)):
        fail(f"{path} has no figure '{key}'")
    return metrics[key]


def read_paths(path, corner, path_type):
    """Start, end and slack of each path of a report_checks report of one corner and check."""
    starts, ends, slacks, corners, path_types = [], [], [], [], []
    for line in read_text(path).splitlines():
        for pattern, found in ((STARTPOINT_RE, starts), (ENDPOINT_RE, ends), (CORNER_RE, corners),
                               (PATH_TYPE_RE, path_types)):
            match = pattern.match(line)
            if match:
                found.append(match.group(1))
        match = SLACK_RE.match(line)
        if match:
            slacks.append(float(match.group(1)))
        elif "slack" in line and "(" in line:
            fail(f"{path}: cannot read '{line.strip()}'")
    if not slacks or not len(starts) == len(ends) == len(slacks):
        fail(f"{path}: {len(starts)} start points, {len(ends)} end points and {len(slacks)} slacks")
    if corners != [corner] * len(slacks) or path_types != [path_type] * len(slacks):
        fail(f"{path}: the paths are not all of corner {corner} and path type {path_type}")
    return list(zip(slacks, starts, ends))


def unrouted_nets(path):
    """Nets of the DEF with two connections or more and no wire."""
    declared, count, unrouted = None, 0, []
    name, connections, header, wired = None, 0, False, False
    with path.open() as lines:
        for line in lines:
            if declared is None:
                if line.startswith("NETS "):
                    declared = int(line.split()[1])
                continue
            if line.startswith("END NETS"):
                break
            text = line.strip()
            if text.startswith("- "):
                name = text.split()[1]
                text = text.split(None, 2)[2] if len(text.split()) > 2 else ""
                count, connections, header, wired = count + 1, 0, True, False
            if header:
                connections += text.split("+", 1)[0].count("(")
                header = "+" not in text and not text.endswith(";")
            if any(f"+ {kind}" in text for kind in ("ROUTED", "FIXED", "COVER")):
                wired = True
            if text.endswith(";") and connections >= 2 and not wired:
                unrouted.append(name)
        else:
            fail(f"{path} has no complete NETS section")
    if count != declared:
        fail(f"{path} declares {declared} nets and holds {count}")
    return count, unrouted


def read_netlist(path):
    """Ports of each module, and the master and name of each instance."""
    ports, instances = {}, {}
    module = None
    for line in read_text(path).splitlines():
        match = MODULE_RE.match(line)
        if match:
            module = match.group(1)
            ports[module], instances[module] = [], []
            continue
        if module is None:
            continue
        if line.startswith("endmodule"):
            module = None
            continue
        match = PORT_RE.match(line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[module].append((direction, name))
            else:
                step = 1 if int(low) <= int(high) else -1
                for bit in range(int(low), int(high) + step, step):
                    ports[module].append((direction, f"{name}[{bit}]"))
            continue
        match = INSTANCE_RE.match(line)
        if match and match.group(1) not in NOT_INSTANCES:
            instances[module].append((match.group(1), match.group(2)))
    if not ports:
        fail(f"{path} holds no module")
    return ports, instances


def cell_counts(instances):
    """Leaf cells under each module, its child modules included."""
    counts = {}

    def count(module):
        if module not in counts:
            counts[module] = sum(count(master) if master in instances else 1
                                 for master, _ in instances[module])
        return counts[module]

    for module in instances:
        count(module)
    return counts


def read_rtl_units(path):
    """Module and instance name of each unit that the RTL top places."""
    units = []
    waiting = None
    for line in read_text(path).splitlines():
        match = RTL_UNIT_RE.match(line)
        if match:
            units.append((match.group(1), match.group(2)))
            continue
        match = RTL_UNIT_PARAMETERS_RE.match(line)
        if match:
            waiting = match.group(1)
            continue
        match = RTL_UNIT_NAME_RE.match(line)
        if match and waiting:
            units.append((waiting, match.group(1)))
            waiting = None
    if not units or waiting:
        fail(f"{path}: cannot read the units that it places")
    return units


def read_constraints(path):
    """Clocks, port delays, their clocks and timing exceptions of a written SDC file."""
    clocks, delays, delay_clocks, exceptions = [], {}, set(), []
    for line in read_text(path).splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        command = line.split()[0]
        if command == "create_clock":
            name = re.search(r"-name\s+(\S+)", line)
            period = re.search(r"-period\s+([0-9.]+)", line)
            source = re.search(r"\[get_ports \{?([^}\]\s]+)\}?\]\s*$", line)
            if not (name and period and source):
                fail(f"{path}: cannot read '{line}'")
            clocks.append((name.group(1), float(period.group(1)), source.group(1)))
        elif command in ("set_input_delay", "set_output_delay"):
            match = SDC_DELAY_RE.match(line)
            if not match:
                fail(f"{path}: cannot read '{line}'")
            kind, value, options, names = match.groups()
            options = options.split()
            clock = re.search(r"-clock \[get_clocks \{(\S+)\}\]", match.group(3))
            if not clock:
                fail(f"{path}: no clock in '{line}'")
            delay_clocks.add(clock.group(1))
            limits = [limit for limit in ("min", "max") if f"-{limit}" in options]
            edges = [edge for edge in ("rise", "fall") if f"-{edge}" in options] or ["rise", "fall"]
            for name in names.split():
                for limit in limits or ["both"]:
                    for edge in edges:
                        delays.setdefault((kind, name), {}).setdefault(limit, set()).add((edge, float(value)))
        elif command in SDC_EXCEPTIONS:
            exceptions.append(line)
    return clocks, delays, delay_clocks, exceptions


def plain_command(line):
    return " ".join(line.replace("{", "").replace("}", "").split())


def sdc_number(text, variables, path):
    """Value of a number, a variable or a bracketed expr of an SDC file."""
    def value(node):
        if isinstance(node, ast.Constant) and isinstance(node.value, (int, float)):
            return node.value
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -value(node.operand)
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](value(node.left), value(node.right))
        raise ValueError(text)

    match = re.fullmatch(r"\[expr \{(.*)\}\]", text.strip())
    expression = match.group(1) if match else text
    try:
        expression = re.sub(r"\$(\w+)", lambda name: repr(variables[name.group(1)]), expression)
        return float(value(ast.parse(expression, mode="eval").body))
    except (KeyError, ValueError, SyntaxError):
        fail(f"{path}: cannot work out the value '{text}'")


def read_stated_constraints(path):
    """Port delays and timing exceptions of the layout's own SDC."""
    variables, delays, exceptions = {}, {}, []
    previous = ""
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        words = text.split(None, 2)
        if words[:1] == ["set"] and len(words) == 3 and SDC_VALUE_RE.fullmatch(words[2]):
            variables[words[1]] = sdc_number(words[2], variables, path)
        elif words[:1] in (["set_input_delay"], ["set_output_delay"]):
            match = SDC_STATED_DELAY_RE.search(text)
            if not match:
                fail(f"{path}:{number}: cannot read '{text}'")
            key = (words[0].split("_")[1], match.group(1))
            value = sdc_number(match.group(2), variables, path)
            if delays.setdefault(key, value) != value:
                fail(f"{path}:{number}: a second {key[1]} {key[0]} delay, {value:g} ps after {delays[key]:g} ps")
        elif words[:1] and words[0] in SDC_EXCEPTIONS:
            exceptions.append((f"{path}:{number}", plain_command(text), bool(REASON_RE.match(previous))))
        previous = text
    return delays, exceptions


def main():
    parser = argparse.ArgumentParser(description="Figures and checks of a layout run")
    parser.add_argument("work", type=Path, help="work folder of the flow")
    parser.add_argument("--rtl-top", type=Path, required=True, help="RTL of the top module")
    parser.add_argument("--sdc", type=Path, required=True, help="constraints given to the flow")
    args = parser.parse_args()
    logs = args.work / "logs" / PLATFORM / DESIGN / VARIANT
    reports = args.work / "reports" / PLATFORM / DESIGN / VARIANT
    results = args.work / "results" / PLATFORM / DESIGN / VARIANT
    missed = []

    # Final metrics
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    values = {name: figure(finish, key, finish_path) for name, key in FINISH_KEYS.items()}

    # Hold buffers added by the repair after the clock tree and after global route
    for name, (file_name, key) in HOLD_BUFFER_KEYS.items():
        path = logs / file_name
        values[name] = figure(read_metrics(path), key, path)

    # The final timing must come from extracted parasitics
    spef_path = results / "6_final.spef"
    if not spef_path.is_file() or spef_path.stat().st_size == 0:
        fail(f"{spef_path} is missing or empty")
    with spef_path.open() as spef:
        if not spef.readline().startswith("*SPEF"):
            fail(f"{spef_path} does not begin with a SPEF header")
    report_log = logs / "6_report.log"
    if ESTIMATE_LINE in read_text(report_log):
        fail(f"{report_log}: the final timing used parasitics estimated from the global route")

    # Router violations, as counted by the router and as listed
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    drc_metric = figure(route, ROUTE_DRC_KEY, route_path)
    drc_path = reports / "5_route_drc.rpt"
    if not drc_path.is_file():
        fail(f"{drc_path} is missing")
    drc_listed = sum(1 for line in drc_path.read_text().splitlines() if DRC_RE.match(line))
    if drc_listed != drc_metric:
        fail(f"{drc_path} lists {drc_listed} violations, the router counts {drc_metric}")
    if drc_metric != 0:
        missed.append(f"the router left {drc_metric} violations")
    for name, key in ROUTE_KEYS.items():
        values[name] = figure(route, key, route_path)
    if values["route_violations_not_counted"] != 0:
        missed.append(f"the router left {values['route_violations_not_counted']} violations that it does not count")

    # Every net routed
    def_nets, unrouted = unrouted_nets(results / "6_final.def")
    if values["routed_nets"] != def_nets \
            or values["routed_nets"] + values["routed_special_nets"] != values["design_nets"]:
        fail(f"the router took {values['routed_nets']} nets and {values['routed_special_nets']} supply nets, "
             f"the final DEF holds {def_nets} nets and the design {values['design_nets']}")
    if unrouted:
        missed.append(f"{len(unrouted)} nets have no wire, first {unrouted[0]}")
    route_log = read_text(logs / "5_2_route.log")
    if UNROUTED_LINE in route_log:
        missed.append(f"{logs / '5_2_route.log'} records that the design has unrouted nets")

    # Antenna violations, as counted in the metrics and by the last check in the log
    antenna_nets = ANTENNA_NETS_RE.findall(route_log)
    antenna_pins = ANTENNA_PINS_RE.findall(route_log)
    if not antenna_nets or not antenna_pins:
        fail(f"{logs / '5_2_route.log'} has no antenna check")
    if (int(antenna_nets[-1]), int(antenna_pins[-1])) != (values["antenna_nets"], values["antenna_pins"]):
        fail(f"the antenna check of {logs / '5_2_route.log'} does not agree with {route_path}")
    antenna_path = reports / "drt_antennas.log"
    if not antenna_path.is_file():
        fail(f"{antenna_path} is missing")
    antenna_report = antenna_path.read_text()
    antenna_listed = {match.group(1) for match in map(ANTENNA_NET_RE.match, antenna_report.splitlines()) if match}
    if antenna_report.strip() and not antenna_listed:
        fail(f"{antenna_path}: cannot read the nets that it lists")
    if len(antenna_listed) != values["antenna_nets"]:
        fail(f"{antenna_path} lists {len(antenna_listed)} nets, {route_path} counts {values['antenna_nets']}")
    if values["antenna_nets"] or values["antenna_pins"]:
        missed.append(f"{values['antenna_nets']} nets and {values['antenna_pins']} pins violate the antenna rules")

    # Worst slacks, final metrics
    for check in CHECKS:
        if values[f"{check}_ws_ps_all_corners"] < 0:
            missed.append(f"{check} worst slack of the final metrics is {values[f'{check}_ws_ps_all_corners']} ps")
        if values[f"{check}_violations"] > 0:
            missed.append(f"the final metrics count {values[f'{check}_violations']} {check} violations")

    # Worst paths by corner
    worst, paths = {}, {}
    for corner in CORNERS:
        for check, path_type in CHECKS.items():
            paths[(check, corner)] = read_paths(reports / f"6_{check}_{corner}.rpt", corner, path_type)
            worst[(check, corner)] = min(slack for slack, _, _ in paths[(check, corner)])
    for check in CHECKS:
        reported = min(worst[(check, corner)] for corner in CORNERS)
        metric = values[f"{check}_ws_ps_all_corners"]
        # the reports round to a hundredth of a picosecond
        if abs(reported - metric) > 0.01:
            fail(f"the {check} reports give a worst slack of {reported:.2f} ps, the final metrics {metric} ps")
    missed += [f"{check} worst slack at {corner} is {slack:.2f} ps"
               for (check, corner), slack in worst.items() if slack < 0]

    # Clock, port delays and exceptions of the final timing
    routed_ports, routed_instances = read_netlist(results / "6_final.v")
    if DESIGN not in routed_ports:
        fail(f"{results / '6_final.v'} has no module {DESIGN}")
    sdc_path = results / "6_1_fill.sdc"
    clocks, delays, delay_clocks, exceptions = read_constraints(sdc_path)
    if read_constraints(results / "6_final.sdc") != (clocks, delays, delay_clocks, exceptions):
        fail(f"{results / '6_final.sdc'} does not hold the constraints of {sdc_path}")
    stated_delays, stated_exceptions = read_stated_constraints(args.sdc)
    if len(clocks) != 1:
        fail(f"{sdc_path} defines {len(clocks)} clocks")
    clock_name, clock_period, clock_port = clocks[0]
    if clock_port != CLOCK_PORT or abs(clock_period - CLOCK_PERIOD_PS) > 0.001:
        missed.append(f"the clock is {clock_period:g} ps on {clock_port}, not {CLOCK_PERIOD_PS:g} ps "
                      f"on {CLOCK_PORT}")
    if delay_clocks != {clock_name}:
        missed.append(f"the port delays are taken from {', '.join(sorted(delay_clocks))}, not {clock_name}")
    port_values = {}
    without_delay, wrong_delay = [], []
    for direction, port in routed_ports[DESIGN]:
        if port == CLOCK_PORT:
            continue
        kind = {"input": "input", "output": "output"}.get(direction)
        given = delays.get((kind, port), {})
        for limit in ("min", "max"):
            if {edge for edge, _ in given.get(limit, ())} != {"rise", "fall"}:
                without_delay.append(f"{port} ({limit})")
            for value in {value for _, value in given.get(limit, ())}:
                port_values.setdefault(f"{kind}_delay_{limit}_ps", set()).add(value)
                stated = stated_delays.get((kind, limit))
                if stated is None or abs(value - stated) > 0.001:
                    wrong_delay.append(f"{port} ({limit}) {value:g} ps")
    if without_delay:
        missed.append(f"{len(without_delay)} port delays are not given apart for minimum and maximum, "
                      f"first {without_delay[0]}")
    if wrong_delay:
        missed.append(f"{len(wrong_delay)} port delays differ from those of {args.sdc}, first {wrong_delay[0]}")

    # Timing exceptions, each stated with a reason
    unexplained = [f"{place}: {text}" for place, text, reasoned in stated_exceptions if not reasoned]
    if unexplained:
        missed.append(f"{len(unexplained)} timing exceptions have no reason written just above them, "
                      f"first {unexplained[0]}")
    unstated = [text for text in map(plain_command, exceptions)
                if text not in {stated for _, stated, _ in stated_exceptions}]
    if unstated:
        missed.append(f"{sdc_path} holds {len(unstated)} timing exceptions that {args.sdc} does not, "
                      f"first {unstated[0]}")

    # Electrical limits of the cell libraries
    for name, limit in (("max_slew_violations", "slew"), ("max_cap_violations", "capacitance")):
        if values[name] != 0:
            missed.append(f"{values[name]} pins exceed the {limit} limit of their cell")

    # Units of the RTL top in the routed netlist
    counts = cell_counts(routed_instances)
    placed = {name: master for master, name in routed_instances[DESIGN]}
    unit_cells = {}
    for module, name in read_rtl_units(args.rtl_top):
        master = placed.get(name)
        if master is None or not (master == module or master.startswith(module + "__")) \
                or master not in routed_instances:
            missed.append(f"unit {name} ({module}) is not a module of the routed netlist")
            continue
        unit_cells[name] = counts[master]
        if counts[master] == 0:
            missed.append(f"unit {name} ({module}) has no cells in the routed netlist")

    for name, value in values.items():
        text = f"{value:.3f}" if name == "utilisation" else f"{value:.1f}" if isinstance(value, float) else str(value)
        print(f"{name:<28} {text}")
    print(f"{'route_drc_violations':<28} {drc_metric}")
    for corner in CORNERS:
        for check in CHECKS:
            print(f"{check + '_ws_ps_' + corner:<28} {worst[(check, corner)]:.2f}")
    print(f"{'clock':<28} {clock_name} {clock_period:g} ps on {clock_port}")
    print(f"{'port_bits':<28} {len(routed_ports[DESIGN])}")
    for name, found in sorted(port_values.items()):
        print(f"{name:<28} {' '.join(f'{value:g}' for value in sorted(found))}")
    print(f"{'timing_exceptions':<28} {len(exceptions)}")
    print(f"{'units':<28} {len(unit_cells)}")
    print()
    print(f"{'unit':<16} {'cells':>9}")
    for name, cells in sorted(unit_cells.items(), key=lambda item: -item[1]):
        print(f"{name:<16} {cells:>9}")
    print()
    print(f"{'check':<6} {'corner':<6} {'slack ps':>9}  path")
    for (check, corner), found in paths.items():
        for slack, start, end in found[:PATH_COUNT]:
            if slack < 0:
                print(f"{check:<6} {corner:<6} {slack:>9.2f}  {start} -> {end}")

    # Targets
    for reason in missed:
        print(f"pnr_summary: target missed, {reason}", file=sys.stderr)
    if missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
