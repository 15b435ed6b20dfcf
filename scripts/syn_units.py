#!/usr/bin/env python3
"""Cells, flip-flops, macros and area of each unit of a Yosys netlist."""

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

KINDS = (("flip-flops", re.compile(r"DFF|DHL|DLL|SDF|ICG")),
         ("AO/OA", re.compile(r"AO|OA|A2O|O2A")),
         ("XOR", re.compile(r"XOR|XNOR")),
         ("INV/BUF", re.compile(r"INV|BUF|CKINV|HB")),
         ("macros", re.compile(r"fake")),
         ("other", re.compile(r"")))
DETAILED_UNITS = 5
SUBMODULES = 6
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


def kind_of(cell):
    return next(kind for kind, pattern in KINDS if pattern.match(cell))


def submodule(path):
    """Path below the unit up to its first instance, loop indices dropped. The
    cells that ABC made have no name of their own, so they stay with the
    module that holds them."""
    parts = re.sub(r"\[\d+\]", "[]", ".".join(path).replace("\\", "")).split(".")
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[:index + 1])
    return "unnamed cells" if parts[-1].startswith("_") else "named cells"


def below(name, kept):
    """Path of an instance under the unit that the first level of its name gives."""
    parts = name.lstrip("\\").split(".")
    return parts[1:] if kept or len(parts) > 1 else parts


def describe(unit, roots, modules):
    """Cells of a unit by kind and by submodule."""
    kinds = defaultdict(int)
    parts = defaultdict(lambda: defaultdict(int))

    def walk(kind, path):
        if kind in modules:
            for inner_kind, inner_name in modules[kind]:
                walk(inner_kind, path + [inner_name])
            return
        kinds[kind_of(kind)] += 1
        parts[submodule(path)][kind_of(kind)] += 1

    for kind, path in roots:
        walk(kind, path)
    def spell(counts):
        return ", ".join(f"{counts[kind]} {kind}" for kind, _ in KINDS if counts[kind])

    print(f"\n== {unit}: {spell(kinds)}")
    for name, counts in sorted(parts.items(), key=lambda item: -sum(item[1].values()))[:SUBMODULES]:
        print(f"   {name:46} {spell(counts)}")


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
    roots = defaultdict(list)
    for kind, name in modules[args.top]:
        unit = unit_name(name, 0, kind in modules)
        if unit == "u_tree" and kind in modules:
            for inner_kind, inner_name in modules[kind]:
                inner_unit = unit_name(inner_name, 1, inner_kind in modules)
                units["u_tree." + inner_unit].add(instance_tally(inner_kind))
                roots["u_tree." + inner_unit].append((inner_kind, below(inner_name, inner_kind in modules)))
        else:
            units[unit].add(instance_tally(kind))
            roots[unit].append((kind, below(name, kind in modules)))

    whole = Tally()
    print(f"{'unit':24} {'cells':>10} {'flops':>9} {'area um2':>12} {'macros':>7} {'macro um2':>12}")
    for unit in sorted(units):
        tally = units[unit]
        whole.add(tally)
        print(f"{unit:24} {tally.cells:10d} {tally.flops:9d} {tally.area:12.1f} "
              f"{tally.macros:7d} {tally.macro_area:12.1f}")
    print(f"{'total':24} {whole.cells:10d} {whole.flops:9d} {whole.area:12.1f} "
          f"{whole.macros:7d} {whole.macro_area:12.1f}", flush=True)

    # Cells of the largest units by kind and by submodule
    for unit in sorted(units, key=lambda name: -units[name].cells)[:DETAILED_UNITS]:
        describe(unit, roots[unit], modules)
    return 0


if __name__ == "__main__":
    sys.exit(main())
