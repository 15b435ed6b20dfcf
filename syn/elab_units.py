#!/usr/bin/env python3
"""Cells, flip-flop bits, memories and the widest read select of each unit, from the
statistics that Yosys prints for a design elaborated with its hierarchy kept."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

FLOPS = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre")
MUXES = ("$bmux", "$shiftx", "$pmux", "$demux")
KINDS = (("flop bits", FLOPS), ("mux", MUXES + ("$mux", "$bwmux")), ("XOR", ("$xor", "$xnor", "$reduce_xor", "$reduce_xnor")),
         ("NOT", ("$not", "$logic_not")), ("memories", ("$mem",)), ("other", None))
DETAILED_UNITS = 5
SUBMODULES = 6


class Tally:
    def __init__(self):
        self.cells = 0
        self.flop_bits = 0
        self.memories = 0
        self.widest = 0
        self.widest_cell = ""
        self.kinds = defaultdict(int)

    def add(self, other):
        self.cells += other.cells
        self.flop_bits += other.flop_bits
        self.memories += other.memories
        if other.widest > self.widest:
            self.widest = other.widest
            self.widest_cell = other.widest_cell


def read_stat(path):
    """Tally of each module, from its local counts."""
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        if line.strip().startswith("==="):
            match = re.fullmatch(r"=== (\S+) ===", line.strip())
            current = None
            if match:
                current = Tally()
                modules[match.group(1).lstrip("\\")] = current
            continue
        if current is None:
            continue
        match = re.fullmatch(r"(\d+|[0-9.]+E[+-]\d+)\s+(\S.*)", line.strip())
        if not match:
            continue
        count = int(float(match.group(1)))
        what = match.group(2)
        if what.startswith("$"):
            name, *sizes = what.split("_")
            kind = next(kind for kind, names in KINDS if names is None or name in names)
            current.kinds[kind] += count * int(sizes[0]) if kind == "flop bits" else count
        if what == "cells":
            current.cells = count
        elif what == "$mem_v2":
            current.memories += count
        elif what.startswith("$"):
            name, *sizes = what.split("_")
            if name in FLOPS and sizes:
                current.flop_bits += count * int(sizes[0])
            if name in MUXES and len(sizes) >= 2:
                select = int(sizes[-1]) if name != "$pmux" else int(sizes[-1]).bit_length()
                if select > current.widest:
                    current.widest = select
                    current.widest_cell = what
    if not modules:
        raise SystemExit(f"FAIL elab-units: no module statistics in {path}")
    return modules


def unit_of(module, top):
    """First-level instance of a module named after its path, two levels for the tree."""
    if module == top:
        return "top"
    if "$" not in module:
        return None
    path = module.split("$", 1)[1].split(".")
    if path[0] != top or len(path) < 2:
        return None
    unit = path[1]
    if unit == "u_tree" and len(path) > 2 and path[2].startswith("g_level"):
        unit += "." + path[2]
    return unit


def below(module, top):
    """Submodule of a unit up to its first instance, loop indices dropped."""
    path = re.sub(r"\[\d+\]", "[]", module.split("$", 1)[-1]).split(".")[2:]
    if path and path[0].startswith("g_level"):
        path = path[1:]
    first = next((index for index, part in enumerate(path) if part.startswith("u_")), None)
    return "own logic" if first is None else ".".join(path[:first + 1])


def describe(unit, names, modules, top):
    """Word-level cells of a unit by kind and by submodule."""
    kinds = defaultdict(int)
    parts = defaultdict(lambda: defaultdict(int))
    for name in names:
        for kind, count in modules[name].kinds.items():
            kinds[kind] += count
            parts[below(name, top)][kind] += count

    def spell(counts):
        return ", ".join(f"{counts[kind]} {kind}" for kind, _ in KINDS if counts[kind])

    print(f"\n== {unit}: {spell(kinds)}")
    for name, counts in sorted(parts.items(), key=lambda item: -sum(item[1].values()))[:SUBMODULES]:
        print(f"   {name:40} {spell(counts)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", type=Path)
    parser.add_argument("--top", default="ibs_top")
    args = parser.parse_args()

    print(f"== reading {args.stat}", flush=True)
    modules = read_stat(args.stat)
    units = defaultdict(Tally)
    unplaced = [name for name in modules if unit_of(name, args.top) is None]
    if unplaced:
        raise SystemExit(f"FAIL elab-units: {len(unplaced)} modules not named after a path, "
                         f"for example {unplaced[0]}")
    for name, tally in modules.items():
        units[unit_of(name, args.top)].add(tally)

    whole = Tally()
    print(f"{'unit':24} {'cells':>9} {'flop bits':>10} {'memories':>9} {'select':>7}  widest mux")
    for unit in sorted(units):
        tally = units[unit]
        whole.add(tally)
        print(f"{unit:24} {tally.cells:9d} {tally.flop_bits:10d} {tally.memories:9d} "
              f"{tally.widest:7d}  {tally.widest_cell}")
    print(f"{'total':24} {whole.cells:9d} {whole.flop_bits:10d} {whole.memories:9d} "
          f"{whole.widest:7d}  {whole.widest_cell}", flush=True)

    # Cells of the largest units by kind and by submodule
    for unit in sorted(units, key=lambda name: -units[name].cells)[:DETAILED_UNITS]:
        describe(unit, [name for name in modules if unit_of(name, args.top) == unit], modules, args.top)
    return 0


if __name__ == "__main__":
    sys.exit(main())
