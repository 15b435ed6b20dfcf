#!/usr/bin/env python3
"""Cells, flip-flops, macros and area of each unit of a Yosys netlist."""

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

INSTANCE = re.compile(r"^  (\\\S+|[A-Za-z_$][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
MODULE = re.compile(r"^module (\\\S+ |\S+?)\s*\(")


def read_areas(libraries):
    """Cell areas from the Liberty files, macros included."""
    areas = {}
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as text:
            cell = None
            for line in text:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    continue
                match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    if not areas:
        raise SystemExit("FAIL syn-units: no cell areas in the Liberty files")
    return areas


def read_netlist(path):
    """Instances of each module as (type, name) pairs."""
    modules = {}
    current = None
    with open(path) as text:
        for line in text:
            if line.startswith("module "):
                match = MODULE.match(line)
                if not match:
                    raise SystemExit(f"FAIL syn-units: cannot parse '{line.strip()}'")
                current = match.group(1).strip()
                modules[current] = []
            elif line.startswith("endmodule"):
                current = None
            elif current is not None and line.endswith("(\n") and line.startswith("  ") \
                    and not line.startswith("   "):
                match = INSTANCE.match(line.rstrip("\n"))
                if not match:
                    raise SystemExit(f"FAIL syn-units: cannot parse instance line '{line.strip()}'")
                modules[current].append((match.group(1).strip(), match.group(2).strip()))
    if not modules:
        raise SystemExit(f"FAIL syn-units: no module in {path}")
    return modules


class Tally:
    def __init__(self):
        self.cells = 0
        self.flops = 0
        self.area = 0.0
        self.macros = 0
        self.macro_area = 0.0

    def add(self, other, count=1):
        self.cells += other.cells * count
        self.flops += other.flops * count
        self.area += other.area * count
        self.macros += other.macros * count
        self.macro_area += other.macro_area * count


def unit_name(instance, depth, module):
    """First level of an instance name, or two for the tree. The name of a
    cell carries the path of the flattened modules above it, and the name of
    a kept module instance is its own path."""
    parts = instance.lstrip("\\").split(".")
    if len(parts) == 1 and not module:
        return "top" if depth == 0 else "glue"
    unit = parts[0]
    if unit == "u_tree" and depth == 0 and len(parts) > 2:
        unit += "." + parts[1]
    return unit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", default="ibs_top")
    parser.add_argument("--libs", type=Path, required=True, help="file listing the Liberty files")
    args = parser.parse_args()

    print(f"== reading {args.netlist}", flush=True)
    areas = read_areas(args.libs.read_text().split())
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        raise SystemExit(f"FAIL syn-units: top module {args.top} not in the netlist")

    # Sum each module once, its submodules included
    totals = {}

    def total(module):
        if module in totals:
            return totals[module]
        tally = Tally()
        for kind, _ in modules[module]:
            tally.add(instance_tally(kind))
        totals[module] = tally
        return tally

    def instance_tally(kind):
        if kind in modules:
            return total(kind)
        if kind not in areas:
            raise SystemExit(f"FAIL syn-units: cell {kind} has no area in the Liberty files")
        tally = Tally()
        if kind.startswith("fake"):
            tally.macros = 1
            tally.macro_area = areas[kind]
        else:
            tally.cells = 1
            tally.flops = 1 if kind.startswith("DFF") else 0
            tally.area = areas[kind]
        return tally

    # Group the top-level instances by unit, splitting the tree by its own instances
    units = defaultdict(Tally)
    for kind, name in modules[args.top]:
        unit = unit_name(name, 0, kind in modules)
        if unit == "u_tree" and kind in modules:
            for inner_kind, inner_name in modules[kind]:
                inner_unit = unit_name(inner_name, 1, inner_kind in modules)
                units["u_tree." + inner_unit].add(instance_tally(inner_kind))
        else:
            units[unit].add(instance_tally(kind))

    whole = Tally()
    print(f"{'unit':24} {'cells':>10} {'flops':>9} {'area um2':>12} {'macros':>7} {'macro um2':>12}")
    for unit in sorted(units):
        tally = units[unit]
        whole.add(tally)
        print(f"{unit:24} {tally.cells:10d} {tally.flops:9d} {tally.area:12.1f} "
              f"{tally.macros:7d} {tally.macro_area:12.1f}")
    print(f"{'total':24} {whole.cells:10d} {whole.flops:9d} {whole.area:12.1f} "
          f"{whole.macros:7d} {whole.macro_area:12.1f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
