#!/usr/bin/env python3
# =============================================================================
# syn_summary.py : timing and area summary of a gatesyn run
# =============================================================================
"""Read the reports of tools/synth.tcl and print the figures of doc/synthesis.rst.

Exits 1 when a report is missing, a line cannot be read, a figure is absent,
or the layout estimate of FLOW-040 misses the stated clock or is taken at
another one.
"""

import collections
import re
import sys
from pathlib import Path

SUMMARY_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")
SUMMARY_RE = re.compile(r"^([a-z ]+?) (-?[0-9.]+)( s| MB)?$")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
CELL_RE = re.compile(r"^\s+(\d+)\s+([0-9.]+)\s+(\w+)$")
ESTIMATE_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
    r"the clock of ([0-9.]+) ps is (met with|missed by) ([0-9.]+) ps"
)
ENDPOINT_LIMIT = 100000

# stated clock, 320 MHz
CLOCK_PERIOD_PS = 3125.0


def fail(message):
    print(f"syn_summary: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text().splitlines()


def unit_of(name):
    name = name.split("/")[0]
    if name.startswith(("i_", "o_")):
        return "port"
    if "." not in name:
        return "top"
    return name.split(".")[0]


def main():
    if len(sys.argv) != 2:
        fail("usage: syn_summary.py OUT_DIR")
    out = Path(sys.argv[1])

    # Summary report
    figures = {}
    for line in read(out / "summary.rpt"):
        if line.startswith(("#", "slacks are")) or not line.strip():
            continue
        match = SUMMARY_RE.match(line)
        if not match:
            fail(f"summary.rpt: cannot read '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for key in SUMMARY_KEYS:
        if key not in figures:
            fail(f"summary.rpt has no '{key}'")

    # Layout estimate of the run
    estimate = None
    for line in read(out / "synth.log"):
        match = ESTIMATE_RE.search(line)
        if match:
            estimate = match
    if estimate is None:
        fail("synth.log has no FLOW-040 note")
    estimate_period = float(estimate.group(4))
    estimate_slack = float(estimate.group(6))
    if estimate.group(5) == "missed by":
        estimate_slack = -estimate_slack

    # Failing endpoints, grouped by the unit of start and end point
    groups = collections.defaultdict(list)
    count = 0
    macro_count = 0
    for line in read(out / "endpoints.rpt"):
        if line.startswith("#") or not line.strip():
            continue
        # the whole report when no endpoint fails
        if line.strip() == "no path is found":
            continue
        match = ENDPOINT_RE.match(line)
        if not match:
            fail(f"endpoints.rpt: cannot read '{line}'")
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        if slack > 0:
            fail(f"endpoints.rpt: endpoint with positive slack '{line}'")
        count += 1
        macro_count += ".u_macro/" in end
        groups[(unit_of(start), unit_of(end))].append((slack, start, end))
    if count >= ENDPOINT_LIMIT:
        fail("endpoints.rpt reached the endpoint limit, so the count is cut off")
    if (count == 0) != (figures["worst slack"] >= 0):
        fail("endpoints.rpt does not agree with the worst slack of summary.rpt")

    # Area by kind of cell
    kinds = collections.Counter()
    kind_counts = collections.Counter()
    for line in read(out / "area.rpt"):
        match = CELL_RE.match(line)
        if not match or match.group(3) == "cells":
            continue
        cells, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        kind = "macro" if cell.startswith("fake") else "register" if cell.startswith("DFF") else "logic"
        kinds[kind] += area
        kind_counts[kind] += cells
    if abs(sum(kinds.values()) - figures["area"]) > 1.0:
        fail("area.rpt: cell areas do not add up to the total")

    print(f"cells                         {int(figures['cells'])}")
    print(f"registers                     {int(figures['registers'])}")
    print(f"area_um2                      {figures['area']:.1f}")
    for kind in ("macro", "register", "logic"):
        print(f"{kind + '_cells':<29} {kind_counts[kind]}")
        print(f"{kind + '_area_um2':<29} {kinds[kind]:.1f}")
    print(f"wns_ps_unrepaired             {figures['worst slack']:.1f}")
    print(f"tns_ps_unrepaired             {figures['total negative slack']:.1f}")
    print(f"failing_endpoints_unrepaired  {count}")
    print(f"failing_at_macro_pins         {macro_count}")
    print(f"estimate_cells                {estimate.group(1)}")
    print(f"estimate_area_um2             {estimate.group(3)}")
    print(f"estimate_slack_ps             {estimate_slack:.1f}")
    print()
    print(f"{'start unit':<16} {'end unit':<16} {'endpoints':>9} {'worst ps':>9}  worst path")
    ranked = sorted(groups.items(), key=lambda item: min(path[0] for path in item[1]))
    for (start_unit, end_unit), paths in ranked:
        slack, start, end = min(paths)
        print(f"{start_unit:<16} {end_unit:<16} {len(paths):>9} {slack:>9.1f}  {start} -> {end}")

    # Targets
    missed = []
    if abs(estimate_period - CLOCK_PERIOD_PS) > 0.01:
        missed.append(f"the estimate is taken at a clock of {estimate_period:g} ps, not {CLOCK_PERIOD_PS:g} ps")
    if estimate_slack < 0:
        missed.append(f"the estimate misses the clock by {-estimate_slack:.1f} ps")
    for reason in missed:
        print(f"syn_summary: target missed, {reason}", file=sys.stderr)
    if missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
