#!/usr/bin/env python3
"""Summarize a synthesis run per unit: cells, macros and worst setup slack.

Reads, in a build folder made by `make synth`, the flow's synthesis statistics
(reports/asap7/TOP/base/synth_stat.txt) and the timing script's cells.rpt and
endpoints.rpt. A unit is an instance under the top, with its generate scopes
(g_out[0].u_blend). --depth 2 also lists the units inside each one.
"""

import argparse
import pathlib
import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")
ENDPOINT = re.compile(r"^(\S+)(?: \([\w.]+\))?\s+(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)"
                      r"\s+(-?\d+(?:\.\d+)?)(?:\s+\((VIOLATED|MET)\))?$")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?cells$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def unit_of(name, depth):
    """Instance path of the unit holding a cell or pin, to the given depth."""
    parts = [p for p in re.split(r"[./]", name.replace("\\", "")) if p]
    units = []
    scopes = []
    for part in parts[:-1]:
        if part.startswith("u_"):
            units.append(".".join(scopes + [part]))
            scopes = []
            if len(units) == depth:
                break
        elif part.startswith("g_"):
            scopes.append(part)
        else:
            break
    return "/".join(units) if units else "(top)"


def read_cells(build, depth):
    lines = read(build / "cells.rpt")
    if not lines or not lines[0].startswith("# cells of "):
        raise ReportError("cells.rpt has no header line")
    cells = {}
    macros = {}
    for number, line in enumerate(lines[1:], 2):
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"cells.rpt line {number} cannot be parsed: {line!r}")
        unit = unit_of(fields[0], depth)
        cells[unit] = cells.get(unit, 0) + 1
        if MACRO.match(fields[1]):
            macros[unit] = macros.get(unit, 0) + 1
    if not cells:
        raise ReportError("cells.rpt lists no cells")
    return cells, macros


def read_endpoints(build, depth):
    lines = read(build / "endpoints.rpt")
    slack = {}
    clocks = []
    clock = None
    table = False
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if text.startswith("clock "):
            clock = text.split()[1]
            clocks.append(clock)
            table = False
            continue
        if clock is None:
            raise ReportError(f"endpoints.rpt line {number} comes before any clock")
        if not text or text == "No paths found.":
            table = False
            continue
        if set(text) == {"-"}:
            table = True
            continue
        if not table:
            # Group and column headings
            continue
        match = ENDPOINT.match(text)
        if not match:
            raise ReportError(f"endpoints.rpt line {number} cannot be parsed: {line!r}")
        pin = match.group(1)
        value = float(match.group(4))
        unit = "(ports)" if "/" not in pin and "." not in pin else unit_of(pin, depth)
        key = (unit, clock)
        slack[key] = min(value, slack.get(key, value))
        slack[("(total)", clock)] = min(value, slack.get(("(total)", clock), value))
    if not clocks:
        raise ReportError("endpoints.rpt names no clock")
    return slack, clocks


def read_stat(build, top):
    path = build / "reports" / "asap7" / top / "base" / "synth_stat.txt"
    total = None
    for line in read(path):
        match = STAT_CELLS.match(line)
        if match:
            total = int(match.group(1))
    if total is None:
        raise ReportError(f"{path} has no cell count")
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("build", type=pathlib.Path, help="build folder of one top")
    parser.add_argument("--depth", type=int, default=1, help="unit levels to list")
    args = parser.parse_args()
    try:
        lines = read(args.build / "cells.rpt")
        top = lines[0].split()[-1] if lines else ""
        cells, macros = read_cells(args.build, args.depth)
        slack, clocks = read_endpoints(args.build, args.depth)
        stat_total = read_stat(args.build, top)
    except ReportError as error:
        print(f"report: {error}")
        return 1

    total = sum(cells.values())
    print(f"report: {top}, {total} cells in the timed netlist,"
          f" {stat_total} in the synthesis statistics")
    header = f"{'unit':<40} {'cells':>8} {'macros':>6}" + "".join(f" {c:>10}" for c in clocks)
    print(header)
    print("-" * len(header))
    units = sorted(set(cells) | {u for u, _ in slack if u != "(total)"})
    for unit in units + ["(total)"]:
        count = total if unit == "(total)" else cells.get(unit, 0)
        macro = sum(macros.values()) if unit == "(total)" else macros.get(unit, 0)
        row = f"{unit:<40} {count:>8} {macro:>6}"
        for clock in clocks:
            value = slack.get((unit, clock))
            row += f" {'-' if value is None else f'{value:.0f}':>10}"
        print(row)
    print("Slack in ps, worst setup endpoint per clock at the slow corner; - is no endpoint.")
    return 0


if __name__ == "__main__":
    sys.exit(main())
