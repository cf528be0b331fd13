#!/usr/bin/env python3
"""Port-to-port paths and clock gate nesting of an elaborated netlist"""

import argparse
import json
import re
import sys
from collections import deque

CLOCK_GATE = "ICGx1_ASAP7_75t_R"
GATE_CLOCK_PIN = "CLK"
GATE_OUTPUT_PIN = "GCLK"
COMBINATIONAL = re.compile(
    r"^\$_(BUF|NOT|AND|NAND|OR|NOR|XOR|XNOR|ANDNOT|ORNOT|MUX|NMUX|MUX4|MUX8|MUX16|"
    r"AOI3|OAI3|AOI4|OAI4|TBUF)_$")
SEQUENTIAL = re.compile(
    r"^\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|DLATCHSR|SR|FF)_")
PATHS_SHOWN = 10


def fail(message):
    print(f"check_structure: FAIL {message}", flush=True)
    sys.exit(1)


def load(path, top):
    try:
        with open(path, encoding="utf-8") as handle:
            netlist = json.load(handle)
    except (OSError, json.JSONDecodeError) as error:
        fail(f"cannot read {path}: {error}")
    if top not in netlist.get("modules", {}):
        fail(f"no module {top} in {path}")
    return netlist["modules"][top], netlist["modules"]


def bit_names(module):
    names = {}
    for name, net in module["netnames"].items():
        hidden = net.get("hide_name", 0)
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, str):
                continue
            label = name if len(net["bits"]) == 1 else f"{name}[{index + net.get('offset', 0)}]"
            if bit not in names or (names[bit][0] and not hidden):
                names[bit] = (hidden, label)
    return {bit: label for bit, (_, label) in names.items()}


def cell_pins(cell, modules):
    directions = cell.get("port_directions")
    if directions is None and cell["type"] in modules:
        directions = {name: port["direction"]
                      for name, port in modules[cell["type"]]["ports"].items()}
    if directions is None:
        fail(f"no pin directions for cell type {cell['type']}")
    inputs, outputs = [], []
    for pin, bits in cell["connections"].items():
        direction = directions.get(pin)
        if direction == "input":
            inputs.extend(b for b in bits if not isinstance(b, str))
        elif direction == "output":
            outputs.extend(b for b in bits if not isinstance(b, str))
        else:
            fail(f"pin {pin} of cell type {cell['type']} has direction {direction}")
    return inputs, outputs


def check_gates(module, modules, clock_port, names):
    if clock_port not in module["ports"]:
        fail(f"no clock port {clock_port}")
    clock_bits = module["ports"][clock_port]["bits"]
    drivers = {}
    for name, cell in module["cells"].items():
        if cell["type"] == CLOCK_GATE:
            for bit in cell["connections"].get(GATE_OUTPUT_PIN, []):
                drivers[bit] = name

    gates = 0
    nested = []
    for name, cell in sorted(module["cells"].items()):
        if cell["type"] != CLOCK_GATE:
            continue
        gates += 1
        bits = cell["connections"].get(GATE_CLOCK_PIN)
        if bits is None or len(bits) != 1:
            fail(f"clock gate {name} has no single {GATE_CLOCK_PIN} pin")
        if bits != clock_bits:
            source = drivers.get(bits[0])
            where = f"gate {source}" if source else f"net {names.get(bits[0], bits[0])}"
            nested.append(f"{name} is clocked by {where}")
    return gates, nested


def check_paths(module, modules, names):
    inputs = {}
    outputs = {}
    for port, info in module["ports"].items():
        for bit in info["bits"]:
            if isinstance(bit, str):
                continue
            if info["direction"] == "input":
                inputs[bit] = port
            elif info["direction"] == "output":
                outputs.setdefault(bit, port)
            else:
                fail(f"port {port} is {info['direction']}")

    # Index the combinational cells by their input bits
    fanout = {}
    counts = {"combinational": 0, "sequential": 0, "instances": 0}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if COMBINATIONAL.match(kind):
            counts["combinational"] += 1
            cell_inputs, cell_outputs = cell_pins(cell, modules)
            for bit in cell_inputs:
                fanout.setdefault(bit, []).append((name, cell_outputs))
        elif SEQUENTIAL.match(kind):
            counts["sequential"] += 1
        elif kind.startswith("$"):
            fail(f"cell {name} has type {kind}, which the check does not know")
        elif kind in modules and modules[kind].get("attributes", {}).get("blackbox"):
            counts["instances"] += 1
        else:
            fail(f"cell {name} is an instance of {kind}, which is not a black box")

    # Walk forward from every input bit
    came_from = {bit: None for bit in inputs}
    queue = deque(inputs)
    while queue:
        bit = queue.popleft()
        for name, cell_outputs in fanout.get(bit, ()):
            for out in cell_outputs:
                if out not in came_from:
                    came_from[out] = (bit, name)
                    queue.append(out)

    paths = {}
    for bit, port in outputs.items():
        if bit not in came_from:
            continue
        trail = []
        step = bit
        while came_from[step] is not None:
            trail.append(names.get(step, f"net {step}"))
            step, _ = came_from[step]
        paths.setdefault((inputs[step], port),
                         (len(trail), names.get(step), names.get(bit, port), trail[:0:-1]))
    return inputs, outputs, counts, paths, came_from


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="JSON netlist, flattened and mapped to single-bit cells")
    parser.add_argument("--top", default="yd_pf")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--min-gates", type=int, default=1,
                        help="fail when fewer clock gates are found")
    args = parser.parse_args()

    module, modules = load(args.netlist, args.top)
    names = bit_names(module)
    problems = []

    # Check that every clock gate takes the free clock
    gates, nested = check_gates(module, modules, args.clock, names)
    print(f"check_structure: {gates} clock gates ({CLOCK_GATE}) found, "
          f"{gates - len(nested)} clocked by {args.clock}, {len(nested)} by another net")
    for line in nested[:PATHS_SHOWN]:
        print(f"check_structure:   {line}")
    if len(nested) > PATHS_SHOWN:
        print(f"check_structure:   and {len(nested) - PATHS_SHOWN} more")
    if gates < args.min_gates:
        problems.append(f"{gates} clock gates found, at least {args.min_gates} expected")
    if nested:
        problems.append(f"{len(nested)} clock gates not clocked by {args.clock}")

    # Look for combinational paths from input ports to output ports
    inputs, outputs, counts, paths, came_from = check_paths(module, modules, names)
    print(f"check_structure: {len(inputs)} input bits, {len(outputs)} output bits, "
          f"{counts['combinational']} combinational cells, {counts['sequential']} flops and "
          f"latches, {counts['instances']} black box instances")
    reached = sum(1 for bit in outputs if bit in came_from)
    print(f"check_structure: {len(paths)} input to output port pairs joined without a flop, "
          f"reaching {reached} output bits")
    for depth, start, bit, trail in [paths[key] for key in sorted(paths)][:PATHS_SHOWN]:
        shown = "".join(f" -> {net}" for net in trail[:4]) + (" -> ..." if len(trail) > 4 else "")
        cells = "cell" if depth == 1 else "cells"
        print(f"check_structure:   {start}{shown} -> {bit} ({depth} {cells})")
    if len(paths) > PATHS_SHOWN:
        print(f"check_structure:   and {len(paths) - PATHS_SHOWN} more")
    if not inputs or not outputs or not counts["sequential"]:
        problems.append("the netlist has no input, output or flop")
    if paths:
        problems.append(f"{len(paths)} combinational port to port paths")

    if problems:
        fail("; ".join(problems))
    print("check_structure: PASS")


if __name__ == "__main__":
    main()
