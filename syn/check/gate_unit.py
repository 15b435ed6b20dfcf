#!/usr/bin/env python3
# Benches and adapters for the gate-level unit checks

import argparse
import json
import re
import sys

# Port roles by name. Every output of one bit is taken as control, and so is a
# wider output whose name ends in a control word.
CONTROL_SUFFIXES = (
    "valid", "vld", "ready", "rdy", "take", "req", "request", "ack", "grant",
    "err", "error", "errors", "fault", "corr", "corrected", "uncorrectable", "irq",
    "busy", "idle", "done", "full", "empty", "hold", "stall", "count", "credits", "state", "evt", "_we",
)
STROBE_SUFFIXES = ("valid", "vld")
STROBE_WORDS = {"we", "re", "req", "push", "pop", "start", "send"}
CLOCK_NAMES = ("clk", "clock")
RESET_NAMES = ("rst_n", "reset_n", "arst_n")


def is_control(name, width):
    return width == 1 or name.lower().endswith(CONTROL_SUFFIXES)


def is_strobe(name, width):
    last = name.lower().split("_")[-1]
    return width == 1 and (name.lower().endswith(STROBE_SUFFIXES) or last in STROBE_WORDS)


def load_ports(json_path, top):
    with open(json_path) as handle:
        design = json.load(handle)
    modules = design["modules"]
    if top not in modules:
        sys.exit(f"FAIL: module {top} not in {json_path}")
    ports = []
    for name, port in modules[top]["ports"].items():
        ports.append((name, port["direction"], len(port["bits"])))
    return ports, modules


def split_list(text):
    return [item for item in re.split(r"[\s,]+", text or "") if item]


def parse_qualified(text):
    qualified = {}
    for group in split_list(text):
        valid, _, outputs = group.partition(":")
        for name in outputs.split("+"):
            qualified[name] = valid
    return qualified


def classify(ports, control_extra, data_extra, strobe_extra, qualified):
    names = {name for name, _, _ in ports}
    for name in control_extra + data_extra + strobe_extra + list(qualified) + list(qualified.values()):
        if name not in names:
            sys.exit(f"FAIL: override names {name}, which is no port")
    clock = next((name for name in CLOCK_NAMES if name in names), None)
    reset = next((name for name in RESET_NAMES if name in names), None)
    control, strobes, others, outputs = [], [], [], []
    for name, direction, width in ports:
        if name in (clock, reset):
            continue
        if direction == "input":
            strobe = name in strobe_extra or is_strobe(name, width)
            (strobes if strobe else others).append((name, width))
        elif direction == "output":
            outputs.append((name, width))
            if name in control_extra or (is_control(name, width) and name not in data_extra):
                control.append((name, None))
        else:
            sys.exit(f"FAIL: port {name} is {direction}, which the bench cannot drive")
    return clock, reset, control, strobes, others, outputs


# Names the bench declares beside the unit's ports
BENCH_NAMES = {
    "RESET_CYCLES", "IDLE_CYCLES", "CONTROL_COUNT", "reset_unused", "unknown_total", "cycle",
    "first_unknown", "last_unknown", "unknown_count", "u_dut", "note_unknown", "check_known",
    "report_unknown", "drive_reset_inputs", "drive_idle_inputs",
}


# An attribute counts only where its VALID is high, bit by bit for a vector VALID
def unknown_test(name, mask):
    if mask is None:
        return f"^({name}) === 1'bx"
    return f"^({name} & {mask}) === 1'bx"


def vector(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def write_bench(args):
    ports, _ = load_ports(args.json, args.top)
    clashes = sorted(BENCH_NAMES & {name for name, _, _ in ports})
    if clashes:
        sys.exit(f"FAIL: port {' '.join(clashes)} of {args.top} clashes with a name of the bench")
    qualified = parse_qualified(args.qualified)
    clock, reset, control, strobes, others, outputs = classify(
        ports, split_list(args.control), split_list(args.data) + list(qualified), split_list(args.strobe), qualified)
    widths = {name: width for name, _, width in ports}
    for name, valid in qualified.items():
        if widths[valid] not in (1, widths[name]):
            sys.exit(f"FAIL: {valid} qualifies {name} but is neither one bit nor as wide")
        mask = f"{{{widths[name]}{{{valid}}}}}" if widths[valid] == 1 else valid
        control.append((name, mask))
    if not control:
        sys.exit(f"FAIL: unit {args.unit} has no control output by the naming rule or its list")

    lines = [f"// Reset from X on the netlist of unit {args.unit}", "", "`timescale 1ns / 10ps", "",
             "module tb_gate_unit;", "",
             f"  localparam int RESET_CYCLES = {args.reset_cycles};",
             f"  localparam int IDLE_CYCLES = {args.idle_cycles};",
             f"  localparam int CONTROL_COUNT = {len(control)};", ""]
    lines.append(f"  logic {clock or 'clk'};")
    # A unit without a reset port gets the same sequence with only its strobes held low
    reset_name = reset or "reset_unused"
    lines.append(f"  logic {reset_name};")
    for name, width in strobes + others:
        lines.append(f"  logic {vector(width)}{name};")
    for name, width in outputs:
        lines.append(f"  wire {vector(width)}{name};")
    lines += ["", "  int unknown_total = 0;", "  int cycle = 0;", "  int first_unknown[CONTROL_COUNT];",
              "  int last_unknown[CONTROL_COUNT];", "  int unknown_count[CONTROL_COUNT];", ""]

    connections = [name for name, _, _ in ports]
    lines.append(f"  {args.top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in connections))
    lines += ["  );", ""]

    clock_name = clock or "clk"
    lines += [f"  initial {clock_name} = 1'b0;", "", f"  always #1 {clock_name} = ~{clock_name};", "",
              f"  always @(posedge {clock_name}) cycle <= cycle + 1;", ""]

    lines.append("  // List the control outputs that follow the unknown inputs")
    lines.append("  task automatic note_unknown();")
    for name, valid in control:
        lines += [f"    if ({unknown_test(name, valid)})",
                  f"      $display(\"[cycle %0d] note: {name} = %b unknown while the inputs are X\", cycle, {name});"]
    lines += ["  endtask", ""]

    lines.append("  // Count the unknown samples of every control output")
    lines.append("  task automatic check_known();")
    for index, (name, valid) in enumerate(control):
        lines += [f"    if ({unknown_test(name, valid)}) begin",
                  f"      if (unknown_count[{index}] == 0) begin",
                  f"        first_unknown[{index}] = cycle;",
                  f"        $display(\"ERROR [cycle %0d] {args.unit}: {name} = %b unknown\", cycle, {name});",
                  "      end",
                  f"      last_unknown[{index}] = cycle;",
                  f"      unknown_count[{index}]++;",
                  "      unknown_total++;",
                  "    end"]
    lines += ["  endtask", ""]

    lines.append("  task automatic report_unknown();")
    for index, (name, _) in enumerate(control):
        lines += [f"    if (unknown_count[{index}] != 0)",
                  f"      $display(\"ERROR {args.unit}: {name} unknown in %0d of %0d samples, cycles %0d to %0d\",",
                  f"               unknown_count[{index}], IDLE_CYCLES + 1, first_unknown[{index}], last_unknown[{index}]);"]
    lines += ["  endtask", ""]

    lines.append("  // Hold the strobes low and leave every other input unknown")
    lines.append("  task automatic drive_reset_inputs();")
    for name, _ in strobes:
        lines.append(f"    {name} = '0;")
    for name, _ in others:
        lines.append(f"    {name} = 'x;")
    lines += ["  endtask", ""]

    lines.append("  task automatic drive_idle_inputs();")
    for name, _ in strobes + others:
        lines.append(f"    {name} = '0;")
    lines += ["  endtask", ""]

    lines += ["  initial begin",
              f"    $display(\"[cycle %0d] {args.unit}: start from X with {'reset asserted' if reset else 'the strobes low'}\", cycle);",
              f"    {reset_name} = 1'b0;",
              "    drive_reset_inputs();",
              f"    repeat (RESET_CYCLES) @(negedge {clock_name});",
              "    note_unknown();",
              "",
              "    // Check the state at the end of reset with known inputs, before any edge",
              "    drive_idle_inputs();",
              "    #0.1 check_known();",
              f"    $display(\"[cycle %0d] {'reset released' if reset else 'inputs known'}\", cycle);",
              f"    {reset_name} = 1'b1;",
              "    repeat (IDLE_CYCLES) begin",
              f"      @(negedge {clock_name});",
              "      check_known();",
              "    end",
              f"    $display(\"[cycle %0d] {len(control)} control outputs checked for %0d idle cycles\", cycle, IDLE_CYCLES);",
              "    report_unknown();",
              "    if (unknown_total != 0) begin",
              f"      $display(\"FAIL gate-reset {args.unit}: %0d unknown samples\", unknown_total);",
              "      $finish;",
              "    end",
              f"    $display(\"PASS gate-reset {args.unit}\");",
              "    $finish;",
              "  end", "", "endmodule", ""]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines))

    print(f"== {args.unit}: clock {clock or 'none'}, reset {reset or 'none, strobes held low instead'}")
    print(f"== {args.unit}: control outputs " + " ".join(name for name, valid in control if valid is None))
    if qualified:
        print(f"== {args.unit}: checked while their VALID is high " + " ".join(f"{name} ({valid})" for name, valid in qualified.items()))
    print(f"== {args.unit}: strobes held low in reset " + (" ".join(name for name, _ in strobes) or "none"))


# Rename every module that the netlist defines, so that none clashes with the RTL.
# Kept submodules carry their instance path in their name, which is made plain.
def write_rename(args):
    _, modules = load_ports(args.json, args.top)
    script = []
    taken = set()
    for name, module in modules.items():
        if module.get("attributes", {}).get("blackbox"):
            continue
        if re.search(r"\s", name):
            sys.exit(f"FAIL: netlist module '{name}' has white space in its name")
        plain = args.prefix + re.sub(r"\W", "_", name)
        if plain in taken:
            sys.exit(f"FAIL: two netlist modules become {plain}")
        taken.add(plain)
        # Rename the module, then point its instances at the new name
        script.append(f"rename {name} {plain}")
        script.append(f"chtype -map {name} {plain}")
    with open(args.out, "w") as handle:
        handle.write("\n".join(script) + "\n")
    print(f"== {len(taken)} netlist modules renamed with the prefix {args.prefix}")


def module_header(text, module):
    match = re.search(rf"^module\s+{module}\b", text, re.M)
    if not match:
        sys.exit(f"FAIL: no module {module} in the RTL file")
    # Skip the semicolon of a package import ahead of the lists
    depth = 0
    closed = False
    for index in range(match.start(), len(text)):
        char = text[index]
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            closed = closed or depth == 0
        elif char == ";" and depth == 0 and closed:
            return match.start(), index + 1
    sys.exit(f"FAIL: unterminated header of {module}")


def parameter_names(header):
    listing = re.search(r"#\s*\((.*?)\)\s*\(", header, re.S)
    if not listing:
        return []
    body = re.sub(r"//[^\n]*", "", listing.group(1))
    names = []
    for entry in re.finditer(r"\b(parameter|localparam)\b[^=]*?\b([A-Za-z_]\w*)\s*=", body):
        if entry.group(1) == "parameter":
            names.append(entry.group(2))
    return names


def write_adapter(args):
    with open(args.rtl) as handle:
        text = handle.read()
    start, end = module_header(text, args.module)
    header = text[start:end]
    names = parameter_names(header)
    values = split_list(args.params)
    pairs = dict(zip(values[0::2], values[1::2]))
    for name in pairs:
        if name not in names:
            sys.exit(f"FAIL: unit parameter {name} is no parameter of {args.module}")

    renamed = text[:start] + re.sub(rf"^module\s+{args.module}\b", f"module {args.module}_rtl", header, 1) + text[end:]
    with open(args.rtl_out, "w") as handle:
        handle.write(f"// {args.module} renamed to {args.module}_rtl by syn/check/gate_unit.py\n\n" + renamed)

    match = " && ".join(f"{name} == {value}" for name, value in pairs.items()) or "1"
    passed = ", ".join(f".{name}({name})" for name in names)

    # Count the cycles in which the inputs of a netlist instance change, to show that the case uses it
    ports, _ = load_ports(args.json, args.netlist_top)
    clock = next((name for name, direction, _ in ports if name in CLOCK_NAMES), None)
    inputs = [name for name, direction, _ in ports if direction == "input" and name != clock]
    activity = []
    if clock and inputs:
        joined = ", ".join(inputs)
        activity = ["",
                    f"    logic [$bits({{{joined}}})-1:0] inputs_last;",
                    "    int input_changes = 0;",
                    "",
                    f"    always @(posedge {clock}) begin",
                    f"      if ({{{joined}}} != inputs_last) input_changes <= input_changes + 1;",
                    f"      inputs_last <= {{{joined}}};",
                    "    end",
                    "",
                    "    final $display(\"GATE %m: inputs changed in %0d cycles\", input_changes);"]
    lines = [f"// {args.module} with the netlist of unit {args.unit} in place of its matching instances",
             "// Written by syn/check/gate_unit.py", "", header, "",
             f"  if ({match}) begin : g_gate",
             f"    {args.prefix}{args.netlist_top} u_gate (.*);",
             "",
             "    initial $display(\"GATE %m is the netlist of unit " + args.unit + "\");"] + activity + [
             "  end else begin : g_rtl",
             f"    {args.module}_rtl #({passed}) u_rtl (.*);",
             "  end", "", "endmodule", ""]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"== adapter {args.module}: netlist where {match}")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    bench = commands.add_parser("bench")
    bench.add_argument("--json", required=True)
    bench.add_argument("--top", required=True)
    bench.add_argument("--unit", required=True)
    bench.add_argument("--out", required=True)
    bench.add_argument("--control", default="")
    bench.add_argument("--data", default="")
    bench.add_argument("--strobe", default="")
    bench.add_argument("--qualified", default="")
    bench.add_argument("--reset-cycles", type=int, default=16)
    bench.add_argument("--idle-cycles", type=int, default=64)

    rename = commands.add_parser("rename")
    rename.add_argument("--json", required=True)
    rename.add_argument("--top", required=True)
    rename.add_argument("--prefix", default="gate_")
    rename.add_argument("--out", required=True)

    adapter = commands.add_parser("adapter")
    adapter.add_argument("--rtl", required=True)
    adapter.add_argument("--module", required=True)
    adapter.add_argument("--unit", required=True)
    adapter.add_argument("--params", default="")
    adapter.add_argument("--netlist-top", required=True)
    adapter.add_argument("--json", required=True)
    adapter.add_argument("--prefix", default="gate_")
    adapter.add_argument("--out", required=True)
    adapter.add_argument("--rtl-out", required=True)

    args = parser.parse_args()
    {"bench": write_bench, "rename": write_rename, "adapter": write_adapter}[args.command](args)


if __name__ == "__main__":
    main()
