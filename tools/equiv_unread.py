#!/usr/bin/env python3
# =============================================================================
# equiv_unread.py : restore routed connections to unread unit inputs
# =============================================================================
"""The hierarchical netlist that laypnr writes can leave a net of the top, or
of a unit that holds kept units, with loads and no driver. This happens where
a repair split the loads of a unit output and one of them is a unit input bit
that no cell of that unit reads: such a pin holds no place on the routed net,
so the split drops it.

Before the routed netlist is proved, each such net is connected to the net
that now carries the unit output (or module input) that drove it in the
netlist that was laid out. This is done only where every load of the net is
a unit input bit that no cell of its unit reads, so that no value that any
cell sees changes. Any other net without a driver is refused, and so is a net
whose driver cannot be found. Every restored net is printed.
"""

import argparse
import re
import sys

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "H", "L"}
SKIPPED = ("input", "output", "inout", "wire", "assign", "module", "endmodule")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\S+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(((?:[^()]|\([^()]*\))*)\)", re.S)


def modules(text):
    """Module name to (start, end) of its text."""
    spans = {}
    for match in re.finditer(r"^module (\S+)\s*\(.*?^endmodule", text, re.S | re.M):
        spans[match.group(1)] = (match.start(), match.end())
    return spans


def bits(expr):
    expr = expr.strip()
    if expr.startswith("{"):
        return [word.strip() for word in expr[1:-1].split(",")]
    return [expr]


def port_dirs(body):
    """Port bit name to direction."""
    dirs = {}
    for match in re.finditer(r"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*([^;]+);",
                             body, re.M):
        for name in match.group(4).split(","):
            name = name.strip()
            if match.group(2) is None:
                dirs[name] = match.group(1)
                continue
            high, low = int(match.group(2)), int(match.group(3))
            for index in range(min(high, low), max(high, low) + 1):
                dirs[f"{name}[{index}]"] = match.group(1)
    return dirs


class Netlist:
    def __init__(self, text):
        self.text = text
        self.spans = modules(text)
        self.dirs = {}
        self.reads = {}

    def body(self, name):
        start, end = self.spans[name]
        return self.text[start:end]

    def port_dir(self, module, pin):
        if module not in self.dirs:
            self.dirs[module] = port_dirs(self.body(module))
        return self.dirs[module].get(pin)

    def connections(self, module):
        """(type, instance, pin bit, net) for every bit on every instance pin."""
        for match in INSTANCE.finditer(self.body(module)):
            kind, name, pins = match.groups()
            if kind in SKIPPED:
                continue
            for pin in PIN.finditer(pins):
                nets = bits(pin.group(2))
                for index, net in enumerate(nets):
                    bit = pin.group(1)
                    if kind in self.spans and (len(nets) > 1
                                               or self.port_dir(kind, bit) is None):
                        bit = f"{pin.group(1)}[{len(nets) - 1 - index}]"
                    yield kind, name, bit, net

    def read_nets(self, module):
        """Nets of a module that some cell, assign or child module reads."""
        if module in self.reads:
            return self.reads[module]
        read = set()
        for kind, _, bit, net in self.connections(module):
            if kind in self.spans:
                if self.port_dir(kind, bit) == "input" and bit in self.read_nets(kind):
                    read.add(net)
            elif bit not in OUTPUT_PINS:
                read.add(net)
        for match in re.finditer(r"^\s*assign\s+.*?=\s*(.*?);", self.body(module), re.M):
            read.update(re.findall(r"[\\\w\[\]$.]+", match.group(1)))
        self.reads[module] = read
        return read

    def drivers(self, module):
        """Net to its driver: ('port', name), ('unit', instance, pin bit) or ('cell', instance)."""
        driven = {}
        for name, direction in port_dirs(self.body(module)).items():
            if direction == "input":
                driven[name] = ("port", name)
        for kind, name, bit, net in self.connections(module):
            if kind in self.spans:
                if self.port_dir(kind, bit) == "output":
                    driven[net] = ("unit", name, bit)
            elif bit in OUTPUT_PINS or kind.startswith("fake"):
                driven[net] = ("cell", name)
        for match in re.finditer(r"^\s*assign\s+(.*?)\s*=", self.body(module), re.M):
            for net in bits(match.group(1)):
                driven[net] = ("assign", net)
        return driven


def restore(routed, laid_out, module):
    """Restored nets and refusals of one module that holds kept modules."""
    driven = routed.drivers(module)
    loads = {}
    for kind, name, bit, net in routed.connections(module):
        if net.startswith(("1'b", "0'b")) or not net:
            continue
        if kind in routed.spans:
            if routed.port_dir(kind, bit) == "input":
                loads.setdefault(net, []).append((kind, name, bit))
        elif bit not in OUTPUT_PINS:
            loads.setdefault(net, []).append((kind, name, bit))

    before = laid_out.drivers(module)
    unit_nets = {(driver[1], driver[2]): net for net, driver in driven.items()
                 if driver[0] == "unit"}
    restored, refused = {}, []
    for net in sorted(net for net in loads if net not in driven):
        pins = loads[net]
        unread = [p for p in pins if p[0] in routed.spans
                  and p[2] not in routed.read_nets(p[0])]
        if len(unread) != len(pins):
            refused.append(f"{net}: a load is read or is not a unit input, "
                           f"{', '.join(f'{p[1]}.{p[2]}' for p in pins)}")
            continue
        source = before.get(net)
        if source is None:
            refused.append(f"{net}: no driver in the netlist that was laid out")
        elif source[0] == "port":
            restored[net] = (source[1], pins, f"input {source[1]}")
        elif source[0] == "unit" and (source[1], source[2]) in unit_nets:
            restored[net] = (unit_nets[(source[1], source[2])], pins,
                             f"{source[1]}.{source[2]}")
        else:
            refused.append(f"{net}: its driver {source} has no routed net")
    return restored, refused


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--routed", required=True, help="routed netlist with the units kept")
    parser.add_argument("--laid-out", required=True, help="netlist that was laid out")
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    routed = Netlist(open(args.routed).read())
    laid_out = Netlist(open(args.laid_out).read())
    restored, refused = {}, []
    for module in routed.spans:
        if module != args.top and module not in laid_out.spans:
            continue
        found, lost = restore(routed, laid_out, module)
        if found:
            restored[module] = found
        refused += [f"{module}: {line}" for line in lost]

    count = 0
    for module, nets in sorted(restored.items()):
        for net, (target, pins, origin) in sorted(nets.items()):
            print(f"restored: {module}: {net} -> {target} ({origin}), unread at "
                  f"{', '.join(f'{p[1]}.{p[2]}' for p in pins)}")
            count += 1
    for line in refused:
        print(f"refused: {line}")
    if refused:
        sys.exit(1)

    text = routed.text
    for module in sorted(restored, key=lambda name: -routed.spans[name][0]):
        nets = restored[module]
        start, end = routed.spans[module]
        pattern = re.compile(r"(?<![\w\\$])(" + "|".join(re.escape(n) for n in nets)
                             + r")(?![\w$])(?!\s*;)")
        body = pattern.sub(lambda m: nets[m.group(1)][0], text[start:end])
        text = text[:start] + body + text[end:]
    with open(args.out, "w") as out:
        out.write(text)
    print(f"{count} net(s) restored, netlist written to {args.out}")


if __name__ == "__main__":
    main()
