#!/usr/bin/env python3
"""Combinational paths from the inputs to the outputs of a netlist module."""

import argparse
import json
import sys


def is_register(cell_type):
    """Flip-flops, latches and memories end a combinational path."""
    name = cell_type.lower()
    return "dff" in name or "dlatch" in name or name.startswith("$mem")


def through_paths(module):
    """Map each output port to the input ports that reach it through logic alone."""
    driver = {}
    for cell in module["cells"].values():
        for port, direction in cell["port_directions"].items():
            if direction == "output":
                for bit in cell["connections"][port]:
                    driver[bit] = cell
    input_of = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                input_of[bit] = name

    paths = {}
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        seen = set()
        stack = [bit for bit in port["bits"] if not isinstance(bit, str)]
        reached = set()
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in input_of:
                reached.add(input_of[bit])
                continue
            cell = driver.get(bit)
            if cell is None or is_register(cell["type"]):
                continue
            for port_name, direction in cell["port_directions"].items():
                if direction == "input":
                    stack.extend(b for b in cell["connections"][port_name] if not isinstance(b, str))
        paths[name] = reached
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="Yosys JSON netlist")
    parser.add_argument("top", help="module to check")
    parser.add_argument("--allow", action="append", default=[],
                        help="OUTPUT=INPUT,... paths that are expected")
    args = parser.parse_args()

    allowed = {}
    for entry in args.allow:
        output, _, inputs = entry.partition("=")
        allowed[output] = set(inputs.split(","))

    module = json.load(open(args.netlist))["modules"][args.top]
    paths = through_paths(module)
    failures = 0
    for output in sorted(paths):
        for source in sorted(paths[output]):
            if source in allowed.get(output, set()):
                print(f"paths: {source} -> {output} allowed")
            else:
                print(f"FAIL: {source} reaches {output} with no register")
                failures += 1
    print(f"paths: {len(paths)} outputs of {args.top} checked")
    if failures:
        return 1
    print(f"PASS: no input of {args.top} reaches an output without a register")
    return 0


if __name__ == "__main__":
    sys.exit(main())
