#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : figures of a layout run from the flow's reports
# =============================================================================
"""Print the routed figures of doc/layout.rst from the reports of make pnr.

Exits 1 when a report or a figure is missing, a line cannot be read, the
final timing was not taken from extracted parasitics, or a target is missed
(a negative worst slack at either corner, or a router violation).
"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "vtnr_top"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_COUNT = 5

STARTPOINT_RE = re.compile(r"^Startpoint: (\S+)")
ENDPOINT_RE = re.compile(r"^Endpoint: (\S+)")
SLACK_RE = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$")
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
}
ROUTE_DRC_KEY = "detailedroute__route__drc_errors"
HOLD_BUFFER_KEYS = {
    "hold_buffers_cts": ("4_1_cts.json", "cts__design__instance__count__hold_buffer"),
    "hold_buffers_global_route": ("5_1_grt.json", "globalroute__design__instance__count__hold_buffer"),
}
ESTIMATE_LINE = "Falling back to global route-based estimates"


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


def read_paths(path):
    """Start, end and slack of each path of a report_checks report."""
    starts, ends, slacks = [], [], []
    for line in read_text(path).splitlines():
        for pattern, found in ((STARTPOINT_RE, starts), (ENDPOINT_RE, ends)):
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
    return list(zip(slacks, starts, ends))


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_summary.py PNR_DIR")
    work = Path(sys.argv[1])
    logs = work / "logs" / PLATFORM / DESIGN / VARIANT
    reports = work / "reports" / PLATFORM / DESIGN / VARIANT

    # Final metrics
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    values = {name: figure(finish, key, finish_path) for name, key in FINISH_KEYS.items()}

    # Hold buffers added by the repair after the clock tree and after global route
    for name, (file_name, key) in HOLD_BUFFER_KEYS.items():
        path = logs / file_name
        values[name] = figure(read_metrics(path), key, path)

    # The final timing must come from extracted parasitics
    results = work / "results" / PLATFORM / DESIGN / VARIANT
    read_text(results / "6_final.spef")
    report_log = logs / "6_report.log"
    if ESTIMATE_LINE in read_text(report_log):
        fail(f"{report_log}: the final timing used parasitics estimated from the global route")

    # Router violations, as counted by the router and as listed
    route_path = logs / "5_2_route.json"
    drc_metric = figure(read_metrics(route_path), ROUTE_DRC_KEY, route_path)
    drc_path = reports / "5_route_drc.rpt"
    drc_listed = 0
    if drc_path.is_file():
        drc_listed = sum(1 for line in drc_path.read_text().splitlines() if DRC_RE.match(line))
    elif drc_metric != 0:
        fail(f"{drc_path} is missing while the router counts {drc_metric} violations")
    if drc_listed != drc_metric:
        fail(f"{drc_path} lists {drc_listed} violations, the router counts {drc_metric}")

    # Worst paths by corner
    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            paths = read_paths(reports / f"6_{check}_{corner}.rpt")
            worst[(check, corner)] = paths
    corner_setup = min(worst[("setup", corner)][0][0] for corner in CORNERS)
    corner_hold = min(worst[("hold", corner)][0][0] for corner in CORNERS)
    if abs(corner_setup - values["setup_ws_ps_all_corners"]) > 0.5 \
            or abs(corner_hold - values["hold_ws_ps_all_corners"]) > 0.5:
        fail("the worst slacks by corner do not agree with the final metrics")

    for name, value in values.items():
        text = f"{value:.3f}" if name == "utilisation" else f"{value:.1f}" if isinstance(value, float) else str(value)
        print(f"{name:<28} {text}")
    print(f"{'route_drc_violations':<28} {drc_metric}")
    for corner in CORNERS:
        for check in CHECKS:
            print(f"{check + '_ws_ps_' + corner:<28} {worst[(check, corner)][0][0]:.2f}")
    print()
    print(f"{'check':<6} {'corner':<6} {'slack ps':>9}  path")
    for (check, corner), paths in worst.items():
        for slack, start, end in paths[:PATH_COUNT]:
            if slack < 0:
                print(f"{check:<6} {corner:<6} {slack:>9.2f}  {start} -> {end}")

    # Targets
    missed = [f"{check} worst slack at {corner} is {paths[0][0]:.2f} ps"
              for (check, corner), paths in worst.items() if paths[0][0] < 0]
    if drc_metric != 0:
        missed.append(f"the router left {drc_metric} violations")
    for reason in missed:
        print(f"pnr_summary: target missed, {reason}", file=sys.stderr)
    if missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
