#!/usr/bin/env python3
"""Flat simulation netlist of the gate-level lth_cpr, one assignment or flop per cell"""

import argparse
import gzip
import re
import sys

CELL_START = re.compile(r"^\s+(\w+_ASAP7_\w+)\s+(\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
CELL_END = re.compile(r"^\s+\);$")
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[!*+^()'&|]|\S)")


def open_liberty(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def read_liberty(paths):
    cells = {}
    for path in paths:
        cell = None
        pin = None
        group = None
        with open_liberty(path) as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    cell = {"outputs": {}, "inputs": [], "ff": None}
                    cells[match.group(1)] = cell
                    pin = None
                    continue
                if cell is None:
                    continue
                match = re.match(r"\s*pin\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*(ff|latch)\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)", line)
                if match:
                    group = {"kind": match.group(1), "vars": (match.group(2), match.group(3))}
                    cell["ff"] = group
                    pin = None
                    continue
                match = re.match(r"\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", line)
                if not match:
                    continue
                key, value = match.group(1), match.group(2).strip()
                if pin is not None and key == "direction":
                    if value == "input":
                        cell["inputs"].append(pin)
                elif pin is not None and key == "function":
                    cell["outputs"][pin] = value
                elif pin is None and cell["ff"] is not None and key in (
                    "clocked_on", "next_state", "clear", "preset", "clear_preset_var1",
                    "data_in", "enable"):
                    cell["ff"][key] = value
    return cells


def to_verilog(expression, pins):
    """Liberty function to a Verilog expression over the connected nets."""
    out = []
    for token in TOKEN.findall(expression):
        if token in pins:
            out.append("(" + pins[token] + ")")
        elif token == "!":
            out.append("~")
        elif token in ("*", "&"):
            out.append("&")
        elif token in ("+", "|"):
            out.append("|")
        elif token in ("^", "(", ")"):
            out.append(token)
        elif token in ("1", "0"):
            out.append("1'b" + token)
        else:
            raise ValueError(f"cannot translate {token!r} in {expression!r}")
    return " ".join(out)


def edge(expression, pins):
    """Event for an asynchronous control: a pin, or a pin inverted."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", expression)
    if not match or match.group(2) not in pins:
        raise ValueError(f"unsupported control {expression!r}")
    return ("negedge " if match.group(1) else "posedge ") + pins[match.group(2)]


def flop(cell_type, cell, pins, index, lines):
    group = cell["ff"]
    if group["kind"] != "ff":
        raise ValueError(f"{cell_type}: latches are not supported")
    state, state_inverted = group["vars"]
    reg = f"gate_state_{index}"
    lines.append(f"  reg {reg};")
    clock = edge(group["clocked_on"], pins)
    controls = []
    if group.get("clear"):
        controls.append(("clear", group["clear"], "1'b0"))
    if group.get("preset"):
        controls.append(("preset", group["preset"], "1'b1"))
    inverted_ok = True
    if len(controls) == 2:
        both = group.get("clear_preset_var1")
        if both not in ("L", "H"):
            raise ValueError(f"{cell_type}: clear_preset_var1 {both!r} is not supported")
        if both == "H":
            controls.reverse()
        inverted_ok = group.get("clear_preset_var2") == {"L": "H", "H": "L"}[both]

    # An asynchronous control that loses to the other one acts only while that
    # one is inactive. Each flop waits on the rise of these conditions, so the
    # release of the winner while the loser is still asserted loads the loser's
    # value, as the platform's models do.
    events = [clock]
    branches = []
    blocked = []
    for name, expression, value in controls:
        condition = f"gate_{name}_{index}"
        terms = [f"({to_verilog(expression, pins)})"] + [f"~{other}" for other in blocked]
        lines.append(f"  wire {condition} = {' & '.join(terms)};")
        events.append(f"posedge {condition}")
        branches.append((condition, value))
        blocked.append(condition)
    lines.append(f"  always @({' or '.join(events)})")
    keyword = "if"
    for condition, value in branches:
        lines.append(f"    {keyword} ({condition}) {reg} <= {value};")
        keyword = "else if"
    next_state = to_verilog(group["next_state"], pins)
    lines.append(f"    {'else ' if branches else ''}{reg} <= {next_state};")
    for pin, function in cell["outputs"].items():
        if pin not in pins:
            continue
        if function == state:
            value = reg
        elif function in (state_inverted, "!" + state) and inverted_ok:
            value = "~" + reg
        else:
            raise ValueError(f"{cell_type}: output {pin} = {function!r}")
        lines.append(f"  assign {pins[pin]} = {value};")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--functions", help="one module per combinational cell type used")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    cells = read_liberty(args.liberty)
    used = set()
    index = 0
    with open(args.netlist) as source, open(args.output, "w") as sink:
        instance = None
        for line in source:
            if instance is None:
                match = CELL_START.match(line)
                if match:
                    instance = (match.group(1), match.group(2), {})
                    continue
                sink.write(line.replace("module lth_cpr(", "module lth_cpr_netlist(", 1))
                continue
            if CELL_END.match(line):
                cell_type, name, pins = instance
                instance = None
                if cell_type not in cells:
                    sys.exit(f"gate_sim_netlist: {cell_type} not in the liberty files")
                cell = cells[cell_type]
                used.add(cell_type)
                lines = []
                if cell["ff"] is not None:
                    flop(cell_type, cell, pins, index, lines)
                else:
                    for pin, function in cell["outputs"].items():
                        if pin in pins:
                            lines.append(f"  assign {pins[pin]} = {to_verilog(function, pins)};")
                if not lines:
                    sys.exit(f"gate_sim_netlist: {cell_type} {name} drives nothing")
                sink.write("\n".join(lines) + "\n")
                index += 1
                continue
            match = PIN.match(line)
            if not match:
                sys.exit(f"gate_sim_netlist: unparsed line in {instance[1]}: {line.rstrip()}")
            instance[2][match.group(1)] = match.group(2).strip() + " "
    print(f"gate_sim_netlist: {index} cells of {len(used)} types")

    if args.functions:
        with open(args.functions, "w") as sink:
            for cell_type in sorted(used):
                cell = cells[cell_type]
                if cell["ff"] is not None:
                    continue
                ports = cell["inputs"] + list(cell["outputs"])
                pins = {pin: pin for pin in ports}
                sink.write(f"module {cell_type} ({', '.join(ports)});\n")
                for pin in cell["inputs"]:
                    sink.write(f"  input {pin};\n")
                for pin, function in cell["outputs"].items():
                    sink.write(f"  output {pin};\n")
                    sink.write(f"  assign {pin} = {to_verilog(function, pins)};\n")
                sink.write("endmodule\n")


if __name__ == "__main__":
    main()
