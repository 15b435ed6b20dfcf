#!/usr/bin/env python3
"""Merge the coverage files of a test run and judge lines, branches and cover points."""

import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
COVER_FILE = "dv/checkers/ibs_cover.sv"
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_point(text):
    """Split a coverage key into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def source_lines(spec):
    """Expand a list such as 12-13,17 into line numbers."""
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(path):
    path = pathlib.Path(path)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return path.as_posix()
    return path.as_posix()


def read_exclusions(path):
    """Rows of kind, place, source text and reason; a row whose text no longer matches fails."""
    lines, bins, problems = {}, {}, []
    for number, row in enumerate(path.read_text().splitlines(), start=1):
        if not row.strip() or row.startswith("#"):
            continue
        cells = row.split("\t")
        if len(cells) != 4 or not cells[3].strip():
            problems.append(f"{path.name}:{number}: expected kind, place, text and reason")
            continue
        kind, place, text, reason = cells
        if kind == "line":
            name, _, line = place.rpartition(":")
            source = (ROOT / name).read_text().splitlines() if (ROOT / name).exists() else []
            if not line.isdigit() or int(line) > len(source) or source[int(line) - 1].strip() != text.strip():
                problems.append(f"{path.name}:{number}: {place} no longer reads '{text.strip()}'")
                continue
            lines[(name, int(line))] = reason
        elif kind == "cover":
            bins[place] = reason
        else:
            problems.append(f"{path.name}:{number}: unknown kind '{kind}'")
    return lines, bins, problems


def merge(runs, out):
    files = sorted(runs.glob("*.dat"))
    if not files:
        sys.exit(f"FAIL coverage: no coverage files in {runs}")
    tool = shutil.which("verilator_coverage")
    if not tool:
        sys.exit("FAIL coverage: verilator_coverage not found")
    merged = out / "merged.dat"
    print(f"merging {len(files)} coverage files", flush=True)
    subprocess.run([tool, "--write", str(merged)] + [str(f) for f in files], check=True)
    return merged, files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--results", type=pathlib.Path)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--known", type=pathlib.Path,
                        help="known-issues list; a listed coverage target reports its misses without failing")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    # Merge and read the counters
    merged, files = merge(args.runs, args.out)
    excluded_lines, excluded_bins, problems = read_exclusions(args.exclusions)
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    cover_hits = collections.defaultdict(int)
    unparsed = 0
    for row in merged.read_text().splitlines():
        if not row.startswith("C "):
            continue
        match = POINT.match(row)
        if not match:
            unparsed += 1
            continue
        point, count = parse_point(match.group(1)), int(match.group(2))
        name = relative(point.get("f", ""))
        kind = point.get("t")
        if kind == "covergroup" and name == COVER_FILE:
            cover_hits[point["h"]] += count
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        line = int(point["l"])
        if (name, line) in excluded_lines:
            continue
        for covered in source_lines(point.get("S", "")):
            if (name, covered) not in excluded_lines:
                line_hits[(name, covered)] += count
        if kind == "branch" or point.get("o") in BRANCH_ARMS:
            branch_hits[(name, line, point.get("n"), point.get("o"))] += count
    if unparsed:
        problems.append(f"{unparsed} lines of {merged} did not parse")

    # Tabulate by unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        unit = units[name.split("/")[1]]
        unit[0] += count > 0
        unit[1] += 1
    for (name, *_), count in branch_hits.items():
        unit = units[name.split("/")[1]]
        unit[2] += count > 0
        unit[3] += 1
    report = [f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        totals = [a + b for a, b in zip(totals, figures)]
        report.append(row_text(unit, figures))
    report.append(row_text("total", totals))

    # List the cover points
    report.append("")
    report.append(f"cover points ({COVER_FILE})")
    unhit = []
    for name in sorted(cover_hits):
        count = cover_hits[name]
        note = ""
        if count == 0 and name in excluded_bins:
            note = f"  excluded: {excluded_bins[name]}"
        elif name in excluded_bins:
            problems.append(f"excluded cover point {name} was hit {count} times")
            note = "  EXCLUDED BUT HIT"
        elif count == 0:
            unhit.append(name)
            note = "  NOT HIT"
        report.append(f"  {name:<60} {count:>10}{note}")
    for name in sorted(set(excluded_bins) - set(cover_hits)):
        problems.append(f"excluded cover point {name} does not exist")
    if not cover_hits:
        problems.append(f"no cover points of {COVER_FILE} in the coverage files")

    # Note the tests that left no coverage file, such as the model checks
    if args.results and args.results.is_dir():
        with_data = {f.name.rsplit(".", 2)[0] for f in files}
        quiet = sorted(r.stem for r in args.results.glob("*.result") if r.stem not in with_data)
        if quiet:
            report.append("")
            report.append("tests without coverage data: " + " ".join(quiet))

    # Keep the missed lines and arms for reading beside the source
    missed = [f"{name}:{line} line" for (name, line), count in sorted(line_hits.items()) if count == 0]
    missed += [f"{name}:{line} {arm} arm" for (name, line, _, arm), count in sorted(branch_hits.items()) if count == 0]
    (args.out / "missed.txt").write_text("\n".join(missed) + "\n")

    text = "\n".join(report)
    print(text)
    (args.out / "coverage.txt").write_text(text + "\n")

    # Judge
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    unmet = []
    if line_pct < args.min:
        unmet.append(f"lines {line_pct:.1f}% below {args.min:.0f}%")
    if branch_pct < args.min:
        unmet.append(f"branches {branch_pct:.1f}% below {args.min:.0f}%")
    if unhit:
        unmet.append(f"{len(unhit)} of {len(cover_hits)} cover points not hit")
    print(f"MEASURE coverage_lines {line_pct:.2f}")
    print(f"MEASURE coverage_branches {branch_pct:.2f}")
    hit = sum(count > 0 for count in cover_hits.values())
    waived = sum(cover_hits[name] == 0 for name in excluded_bins if name in cover_hits)
    print(f"MEASURE cover_points_hit {hit} of {len(cover_hits)}, {waived} excluded")
    for reason in problems + unmet:
        print(f"coverage: {reason}")
    if problems:
        print("FAIL coverage")
        return 1

    # Report a listed miss as a known issue, as make test does for its targets
    if unmet:
        known = args.known and args.known.is_file() and any(
            line.split(" ", 1)[0] == "coverage" for line in args.known.read_text().splitlines())
        print("known issue: coverage (FAIL)" if known else "FAIL coverage")
        return 0 if known else 1
    print("PASS coverage")
    return 0


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def row_text(unit, figures):
    lines = f"{figures[0]}/{figures[1]}"
    branches = f"{figures[2]}/{figures[3]}"
    line_pct = f"{percent(figures[0], figures[1]):.1f}" if figures[1] else "-"
    branch_pct = f"{percent(figures[2], figures[3]):.1f}" if figures[3] else "-"
    return f"{unit:<10} {lines:>15} {line_pct:>6} {branches:>15} {branch_pct:>6}"


if __name__ == "__main__":
    sys.exit(main())
