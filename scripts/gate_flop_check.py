#!/usr/bin/env python3
"""Cell wrappers that set a platform flop model beside its liberty flop for lth_gate_flop_tb"""

import argparse
import os
import sys

from gate_sim_netlist import flop, read_liberty


def wrappers(cell_type, cell):
    """Defines, the platform cell and the liberty flop, each as its own file text."""
    inputs = cell["inputs"]
    outputs = list(cell["outputs"])
    pins = {pin: f"pins[{bit}] " for bit, pin in enumerate(inputs)}
    pins.update({pin: f"outputs[{bit}] " for bit, pin in enumerate(outputs)})
    ports = f"(\n    input [{len(inputs) - 1}:0] pins,\n    output [{len(outputs) - 1}:0] outputs\n);\n"

    defines = [
        f"`define LTH_FLOP_CELL \"{cell_type}\"",
        f"`define LTH_FLOP_INPUTS {len(inputs)}",
        f"`define LTH_FLOP_OUTPUTS {len(outputs)}",
        f"`define LTH_FLOP_PIN_NAMES \"{' '.join(inputs)}\"",
        f"`define LTH_FLOP_OUTPUT_NAMES \"{' '.join(outputs)}\"",
    ]

    connections = ",\n".join(f"      .{pin}({net.strip()})" for pin, net in pins.items())
    model = [
        "module lth_gate_flop_model " + ports,
        f"  {cell_type} u_cell (\n{connections}\n  );",
        "endmodule",
    ]

    body = []
    flop(cell_type, cell, pins, 0, body)
    sim = ["module lth_gate_flop_sim " + ports] + body + ["endmodule"]
    return {name: "\n".join(lines) + "\n" for name, lines in
            (("defines.vh", defines), ("model.v", model), ("sim.v", sim))}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--out", required=True, help="folder for the wrapper files of each flop type")
    parser.add_argument("cell_list", help="cell types, one a line")
    args = parser.parse_args()

    cells = read_liberty(args.liberty)
    with open(args.cell_list) as handle:
        used = sorted({line.strip() for line in handle if line.strip()})
    if not used:
        sys.exit(f"gate_flop_check: no cell types in {args.cell_list}")

    os.makedirs(args.out, exist_ok=True)
    flops = []
    for cell_type in used:
        if cell_type not in cells:
            sys.exit(f"gate_flop_check: {cell_type} not in the liberty files")
        cell = cells[cell_type]
        if cell["ff"] is None:
            continue
        try:
            files = wrappers(cell_type, cell)
        except ValueError as error:
            sys.exit(f"gate_flop_check: {cell_type} cannot be checked: {error}")
        for name, content in files.items():
            with open(os.path.join(args.out, f"{cell_type}_{name}"), "w") as sink:
                sink.write(content)
        flops.append(cell_type)

    with open(os.path.join(args.out, "flop_types.txt"), "w") as sink:
        sink.write("".join(f"{cell_type}\n" for cell_type in flops))
    print(f"gate_flop_check: {len(flops)} flop types among {len(used)} cell types")


if __name__ == "__main__":
    main()
