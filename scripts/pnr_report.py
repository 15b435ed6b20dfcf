#!/usr/bin/env python3
"""Layout summary from the reports of an OpenROAD flow run."""

import argparse
import json
import re
import sys
from pathlib import Path

# Stage, report written by report_metrics, metrics file of the same step
TIMED_STAGES = [
    ("floorplan", "2_floorplan_final.rpt", "2_1_floorplan.json"),
    ("place", "3_detailed_place.rpt", "3_5_place_dp.json"),
    ("cts", "4_cts_final.rpt", "4_1_cts.json"),
    ("grt", "5_global_route.rpt", "5_1_grt.json"),
    ("finish", "6_finish.rpt", "6_report.json"),
]

# Steps that source syn/corner_slack.tcl
CORNER_STEPS = [("place", "3_5_place_dp"), ("cts", "4_1_cts"), ("grt", "5_1_grt"), ("finish", "6_report")]

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"


class ReportError(Exception):
    pass


problems = []


def problem(text):
    problems.append(text)
    print(f"FAIL {text}", flush=True)


def sections(path):
    """Split a report_metrics file into its titled sections."""
    text = path.read_text().splitlines()
    found = {}
    index = 0
    while index < len(text):
        if text[index].startswith("=====") and index + 2 < len(text) and text[index + 2].startswith("-----"):
            title = text[index + 1].strip()
            body = []
            index += 3
            while index < len(text) and not text[index].startswith("====="):
                body.append(text[index])
                index += 1
            found[title] = body
        else:
            index += 1
    if not found:
        raise ReportError(f"{path.name}: no sections found")
    return found


def section(found, path, title):
    for name, body in found.items():
        if name.endswith(" " + title):
            return body
    raise ReportError(f"{path.name}: section '{title}' is missing")


def one_value(body, path, title, pattern):
    lines = [line for line in body if line.strip()]
    for line in lines:
        match = re.fullmatch(pattern, line.strip())
        if match:
            return match.group(1)
    raise ReportError(f"{path.name}: cannot parse '{title}': {lines[:1]}")


def worst_path(body, path, title):
    """Slack and corner of the first path in a report_checks section."""
    corner = None
    for line in body:
        match = re.fullmatch(r"Corner: (\S+)", line.strip())
        if match and corner is None:
            corner = match.group(1)
        match = re.fullmatch(NUMBER + r"\s+slack \((MET|VIOLATED)\)", line.strip())
        if match:
            if corner is None:
                raise ReportError(f"{path.name}: '{title}' has no corner line")
            return float(match.group(1)), corner
    raise ReportError(f"{path.name}: '{title}' has no slack line")


def power_by_corner(body, path):
    totals = {}
    corner = None
    for line in body:
        match = re.fullmatch(r"Corner: (\S+)", line.strip())
        if match:
            corner = match.group(1)
            continue
        if line.startswith("Total"):
            fields = line.split()
            if corner is None or len(fields) != 6:
                raise ReportError(f"{path.name}: cannot parse power line '{line.strip()}'")
            totals[corner] = float(fields[4])
    if not totals:
        raise ReportError(f"{path.name}: no power totals")
    return totals


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path.name}: metric '{key}' is missing")
    return metrics[key]


def synth_stats(reports, design):
    """Cell count and area from the Yosys statistics of the synthesis step."""
    path = reports / "synth_stat.txt"
    if not path.exists():
        raise ReportError("synth_stat.txt is missing")
    cells = None
    area = None
    sequential = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\d+)\s+\S+\s+cells", line.strip())
        if match:
            cells = int(match.group(1))
            continue
        match = re.fullmatch(r"Chip area for (?:top )?module '\\?" + re.escape(design) + "': " + NUMBER,
                             line.strip())
        if match:
            area = float(match.group(1))
            sequential = None
            continue
        match = re.fullmatch(r"of which used for sequential elements: " + NUMBER + r" \(.*\)", line.strip())
        if match and area is not None:
            sequential = float(match.group(1))
    if cells is None or area is None:
        raise ReportError(f"synth_stat.txt: no cell count or no chip area for {design}")
    return {"cells": cells, "area": area, "sequential": sequential}


def timed_stage(reports, logs, stage, report_name, metrics_name):
    report = reports / report_name
    metrics_path = logs / metrics_name
    for needed in (report, metrics_path):
        if not needed.exists():
            raise ReportError(f"{needed.name} is missing")
    found = sections(report)
    metrics = json.loads(metrics_path.read_text())
    prefix = metrics_name.split(".")[0]
    prefix = {"2_1_floorplan": "floorplan", "3_5_place_dp": "detailedplace", "4_1_cts": "cts",
              "5_1_grt": "globalroute", "6_report": "finish"}[prefix]
    row = {"stage": stage}
    row["tns"] = float(one_value(section(found, report, "report_tns"), report, "report_tns",
                                 r"tns max " + NUMBER))
    row["setup"] = worst_path(section(found, report, "report_checks -path_delay max"), report,
                              "report_checks -path_delay max")
    row["hold"] = worst_path(section(found, report, "report_checks -path_delay min"), report,
                             "report_checks -path_delay min")
    if stage != "floorplan":
        row["setup_count"] = int(one_value(section(found, report, "setup_violation_count"), report,
                                           "setup_violation_count", r"setup violation count (\d+)"))
        row["hold_count"] = int(one_value(section(found, report, "hold_violation_count"), report,
                                          "hold_violation_count", r"hold violation count (\d+)"))
    row["power"] = power_by_corner(section(found, report, "report_power"), report)
    row["area"] = float(metric(metrics, metrics_path, f"{prefix}__design__instance__area__stdcell"))
    row["macro_area"] = float(metric(metrics, metrics_path, f"{prefix}__design__instance__area__macros"))
    row["util"] = float(metric(metrics, metrics_path, f"{prefix}__design__instance__utilization"))
    return row


def corner_slack(reports):
    path = reports / "corner_slack.rpt"
    if not path.exists():
        raise ReportError("corner_slack.rpt is missing")
    found = {}
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"stage (\S+) corner (\S+) setup " + NUMBER + " hold " + NUMBER, line.strip())
        if not match:
            raise ReportError(f"corner_slack.rpt: cannot parse '{line.strip()}'")
        step, corner, setup, hold = match.groups()
        found[(step, corner)] = (float(setup), float(hold))
    return found


def bus_bits(declaration):
    """Bit names of the ports in one input or output declaration of a netlist."""
    match = re.fullmatch(r"(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(.+)", declaration.strip())
    high, low, names = match.groups()
    bits = []
    for name in (item.strip().lstrip("\\") for item in names.split(",")):
        if high is None:
            bits.append(name)
        else:
            step = 1 if int(high) >= int(low) else -1
            bits.extend(f"{name}[{index}]" for index in range(int(low), int(high) + step, step))
    return bits


def port_delays(results, design):
    """Ports of the final netlist that lack a minimum or a maximum delay in the final SDC."""
    netlist = results / "6_final.v"
    sdc = results / "6_final.sdc"
    for needed in (netlist, sdc):
        if not needed.exists():
            raise ReportError(f"{needed.name} is missing")
    text = netlist.read_text()
    start = re.search(r"^module\s+\\?" + re.escape(design) + r"\b", text, re.MULTILINE)
    if not start:
        raise ReportError(f"6_final.v: no module {design}")
    end = text.find("endmodule", start.end())
    ports = {"input": [], "output": []}
    for match in re.finditer(r"^\s*(input|output|inout)\s+([^;]+);", text[start.end():end], re.MULTILINE):
        if match.group(1) == "inout":
            raise ReportError(f"6_final.v: inout port {match.group(2).strip()} has no delay rule")
        ports[match.group(1)].extend(bus_bits(match.group(2)))
    if not ports["input"] or not ports["output"]:
        raise ReportError("6_final.v: no input or no output port found")

    clocks = set()
    delays = {("input", "min"): set(), ("input", "max"): set(),
              ("output", "min"): set(), ("output", "max"): set()}
    for line in sdc.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock" and "get_ports" in line:
            match = re.search(r"\[get_ports (?:\{([^}]+)\}|([^\s\]]+))\]", line)
            clocks.update((match.group(1) or match.group(2)).split())
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        kind = "input" if words[0] == "set_input_delay" else "output"
        match = re.search(r"\[get_ports (?:\{([^}]+)\}|([^\s\]]+))\]", line)
        if not match:
            raise ReportError(f"6_final.sdc: cannot parse '{line.strip()}'")
        names = (match.group(1) or match.group(2)).split()
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]
        for bound in bounds:
            delays[(kind, bound)].update(name.lstrip("\\") for name in names)

    missing = []
    for kind in ("input", "output"):
        for name in ports[kind]:
            if name in clocks:
                continue
            for bound in ("min", "max"):
                if name not in delays[(kind, bound)]:
                    missing.append(f"{name} {bound}")
    return {"inputs": len(ports["input"]) - len(clocks & set(ports["input"])),
            "outputs": len(ports["output"]), "missing": missing}


def route(reports, logs):
    drc = reports / "5_route_drc.rpt"
    metrics_path = logs / "5_2_route.json"
    for needed in (drc, metrics_path):
        if not needed.exists():
            raise ReportError(f"{needed.name} is missing")
    violations = sum(1 for line in drc.read_text().splitlines()
                     if line.strip().startswith("violation type:"))
    metrics = json.loads(metrics_path.read_text())
    drc_metric = int(metric(metrics, metrics_path, "detailedroute__route__drc_errors"))
    if drc_metric != violations:
        raise ReportError(f"5_route_drc.rpt lists {violations} violations, the metrics {drc_metric}")
    routed = int(metric(metrics, metrics_path, "detailedroute__route__net"))
    antenna = int(metric(metrics, metrics_path, "detailedroute__antenna__violating__nets"))
    # Count the nets of the design as the detailed router read it, since the repair after
    # global routing inserts buffers and so adds nets to the count that 5_1_grt.log gives
    route_log = logs / "5_2_route.log"
    if not route_log.exists():
        raise ReportError(f"{route_log.name} is missing")
    match = re.search(r"^Number of nets:\s+(\d+)$", route_log.read_text(), re.MULTILINE)
    if not match:
        raise ReportError("5_2_route.log: no 'Number of nets' line")
    return {"violations": violations, "routed": routed, "nets": int(match.group(1)), "antenna": antenna}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", type=Path, help="flow work folder, for example build/syn/pnr")
    parser.add_argument("--design", default="ibs_top")
    args = parser.parse_args()

    reports = args.run / "reports" / "asap7" / args.design / "base"
    logs = args.run / "logs" / "asap7" / args.design / "base"
    print(f"== layout reports of {args.design} in {args.run}", flush=True)
    if not reports.is_dir() or not logs.is_dir():
        problem(f"no report or log folder under {args.run}")
        print(f"FAIL pnr-report: {len(problems)} problems", flush=True)
        return 1

    # Count the cells of the synthesized netlist
    print("== synthesis (area in um2)")
    try:
        stats = synth_stats(reports, args.design)
        sequential = "unknown" if stats["sequential"] is None else f"{stats['sequential']:.1f}"
        print(f"cells {stats['cells']}, area {stats['area']:.1f}, of which sequential {sequential}",
              flush=True)
    except (ReportError, ValueError) as error:
        problem(f"synth: {error}")

    # Summarize every timed stage
    print("== timing, area and power by stage (slack in ps, area in um2, power in W)")
    print(f"{'stage':10} {'setup':>9} {'at':>3} {'hold':>8} {'at':>3} {'tns':>10} {'setup#':>7} "
          f"{'hold#':>6} {'std area':>10} {'macro area':>11} {'util':>6} power by corner")
    for stage, report_name, metrics_name in TIMED_STAGES:
        try:
            row = timed_stage(reports, logs, stage, report_name, metrics_name)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            problem(f"{stage}: {error}")
            continue
        power = " ".join(f"{corner} {value:.3e}" for corner, value in row["power"].items())
        print(f"{stage:10} {row['setup'][0]:9.1f} {row['setup'][1]:>3} {row['hold'][0]:8.1f} "
              f"{row['hold'][1]:>3} {row['tns']:10.1f} {row.get('setup_count', '-'):>7} "
              f"{row.get('hold_count', '-'):>6} {row['area']:10.1f} {row['macro_area']:11.1f} "
              f"{row['util']:6.3f} {power}", flush=True)

    # Give setup and hold slack at each corner
    print("== worst slack by corner (ps)")
    found_corners = None
    corner_order = []
    try:
        found = corner_slack(reports)
        found_corners = found
        corners = list(dict.fromkeys(corner for _, corner in found))
        corner_order = corners
        for stage, step in CORNER_STEPS:
            cells = []
            for corner in corners:
                if (step, corner) not in found:
                    problem(f"corner_slack.rpt: no line for {step} at {corner}")
                    continue
                setup, hold = found[(step, corner)]
                cells.append(f"{corner} setup {setup:8.1f} hold {hold:8.1f}")
            print(f"{stage:10} " + "   ".join(cells), flush=True)
    except (ReportError, ValueError) as error:
        problem(str(error))

    # Count routed nets and router violations
    print("== detailed routing")
    routing = None
    try:
        routing = route(reports, logs)
        print(f"nets {routing['nets']}, routed by the detailed router {routing['routed']}")
        print(f"router DRC violations {routing['violations']}")
        print(f"nets with antenna violations {routing['antenna']}")
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        problem(f"route: {error}")

    # Check for a minimum and a maximum delay on every port
    print("== port delays")
    delays = None
    try:
        delays = port_delays(args.run / "results" / "asap7" / args.design / "base", args.design)
        print(f"inputs {delays['inputs']}, outputs {delays['outputs']}, "
              f"bounds missing {len(delays['missing'])}", flush=True)
        for item in delays["missing"][:10]:
            print(f"no delay: {item}")
    except (ReportError, ValueError) as error:
        problem(f"port delays: {error}")

    # Judge the finished layout against the release criteria
    print("== release criteria")
    if found_corners is not None and routing is not None:
        unmet = 0
        for corner in corner_order:
            setup, hold = found_corners.get(("6_report", corner), (None, None))
            for kind, value in (("setup", setup), ("hold", hold)):
                ok = value is not None and value >= 0.0
                unmet += not ok
                print(f"{'MET ' if ok else 'MISS'} {kind} slack at {corner} >= 0: {value}")
        if delays is not None:
            ok = not delays["missing"]
            unmet += not ok
            print(f"{'MET ' if ok else 'MISS'} minimum and maximum delay on every port")
        else:
            unmet += 1
            print("MISS minimum and maximum delay on every port: not checked")
        for label, ok in (("every net routed", routing["routed"] == routing["nets"]),
                          ("no router DRC violation", routing["violations"] == 0)):
            unmet += not ok
            print(f"{'MET ' if ok else 'MISS'} {label}")
        if unmet:
            problem(f"{unmet} release criteria not met")
    else:
        problem("release criteria not judged, reports are missing")

    if problems:
        print(f"FAIL pnr-report: {len(problems)} problems", flush=True)
        return 1
    print("PASS pnr-report: every report read and every release criterion met", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
