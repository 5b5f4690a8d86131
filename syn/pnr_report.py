#!/usr/bin/env python3
"""Summarize layout runs: cells, area, setup and hold at both corners and violations.

Reads, in each build folder made by `make pnr`, the run's step times
(run.rpt), the timing script's pnr_timing.rpt and the flow's detailed-route
metrics (logs/asap7/TOP/base/5_2_route.json). With --plan, the folders of
every layout of the plan are read, and a missing one fails, as does a line of
the plan that names logic laid out by no entry. With no folder and no plan,
every unit under build/pnr is read.
"""

import argparse
import json
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
STEPS = ["synth", "floorplan", "place", "cts", "route", "finish"]
CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]
DRV = ["max_slew", "max_capacitance", "max_fanout"]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def number(text, path, line):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{path} line {line}: {text!r} is not a number") from None


def read_run(build):
    path = build / "run.rpt"
    steps = {}
    for index, line in enumerate(read(path), 1):
        fields = line.split()
        if len(fields) != 4 or fields[0] != "step" or fields[1] not in STEPS:
            raise ReportError(f"{path} line {index} cannot be parsed: {line!r}")
        steps[fields[1]] = (number(fields[2], path, index), number(fields[3], path, index))
    missing = [step for step in STEPS if step not in steps]
    if missing:
        raise ReportError(f"{path} has no time for {', '.join(missing)}")
    seconds = sum(value[0] for value in steps.values())
    peak = max(value[1] for value in steps.values()) / 1048576
    return seconds, peak


def read_timing(build):
    path = build / "pnr_timing.rpt"
    design = {}
    timing = {}
    drv = {}
    for index, line in enumerate(read(path), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] in ("cells", "macros") and len(fields) == 2:
            design[fields[0]] = int(number(fields[1], path, index))
        elif fields[0].endswith("_um2") and len(fields) == 2:
            design[fields[0]] = number(fields[1], path, index)
        elif fields[0] == "unrouted_nets" and len(fields) == 2:
            design[fields[0]] = int(number(fields[1], path, index))
        elif fields[0] == "core_size_um" and len(fields) == 3:
            design[fields[0]] = (number(fields[1], path, index), number(fields[2], path, index))
        elif fields[0] == "drv" and len(fields) == 3 and fields[1] in DRV:
            drv[fields[1]] = int(number(fields[2], path, index))
        elif len(fields) == 6 and (fields[0], fields[1]) in CHECKS:
            wns = None if fields[3] == "-" else number(fields[3], path, index)
            timing[(fields[0], fields[1], fields[2])] = (
                wns, number(fields[4], path, index), int(number(fields[5], path, index)))
        else:
            raise ReportError(f"{path} line {index} cannot be parsed: {line!r}")
    for key in ("cells", "macros", "cell_area_um2", "macro_area_um2", "core_area_um2",
                "core_size_um", "unrouted_nets"):
        if key not in design:
            raise ReportError(f"{path} has no {key} line")
    for corner, check in CHECKS:
        if (corner, check, "(all)") not in timing:
            raise ReportError(f"{path} has no {check} figures at {corner}")
    missing = [name for name in DRV if name not in drv]
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)} count")
    return design, timing, drv


def read_drc(build):
    found = list((build / "logs").glob("*/*/*/5_2_route.json"))
    if len(found) != 1:
        raise ReportError(f"{build}/logs holds {len(found)} detailed-route metrics files, not one")
    metrics = json.loads(found[0].read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{found[0]} has no {key}")
    return int(metrics[key])


def figure(value):
    return "-" if value is None else f"{value:.1f}"


def report(build):
    seconds, peak = read_run(build)
    design, timing, drv = read_timing(build)
    drc = read_drc(build)
    area = design["cell_area_um2"] + design["macro_area_um2"]
    width, height = design["core_size_um"]
    print(f"pnr: {build.name}")
    print(f"  cells {design['cells']}, macros {design['macros']},"
          f" core {width:.1f} x {height:.1f} um ({design['core_area_um2']:.0f} um2),"
          f" utilization {100 * area / design['core_area_um2']:.1f} %")
    clocks = sorted({clock for _, _, clock in timing if clock != "(all)"})
    for corner, check in CHECKS:
        for clock in clocks + ["(all)"]:
            entry = timing.get((corner, check, clock))
            if entry is None:
                raise ReportError(f"{build}/pnr_timing.rpt has no {check} line for {clock}")
            wns, tns, failing = entry
            print(f"  {check:<5} {corner} {clock:<9} WNS {figure(wns):>6} ps"
                  f"  TNS {figure(tns):>8} ps  failing endpoints {failing}")
    print(f"  unrouted nets {design['unrouted_nets']}, DRC {drc}, max slew {drv['max_slew']}, max capacitance {drv['max_capacitance']},"
          f" max fanout {drv['max_fanout']}")
    print(f"  run time {seconds / 60:.0f} min, peak memory {peak:.1f} GB")

    # Judge the layout: every net routed without DRC, no negative slack at either corner
    misses = [f"{check} at {corner}" for corner, check in CHECKS
              if timing[(corner, check, "(all)")][2] > 0]
    if design["unrouted_nets"] > 0:
        misses.append(f"{design['unrouted_nets']} unrouted nets")
    if drc > 0:
        misses.append(f"{drc} DRC violations")
    misses += [f"{count} {name.replace('_', ' ')} violations" for name, count in drv.items() if count > 0]
    print(f"  sign-off: {'met' if not misses else 'missed (' + ', '.join(misses) + ')'}")
    return not misses


def planned(plan):
    builds = []
    gaps = []
    for index, line in enumerate(read(plan), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        if text.startswith("!"):
            gaps.append(text[1:].strip())
            continue
        fields = text.split()
        if len(fields) > 2:
            raise ReportError(f"{plan} line {index} cannot be parsed: {line!r}")
        builds.append(ROOT / "build" / "pnr" / "_".join(fields))
    if not builds:
        raise ReportError(f"{plan} names no layout")
    return builds, gaps


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("builds", type=pathlib.Path, nargs="*", help="build folders of units")
    parser.add_argument("--plan", type=pathlib.Path, help="judge the layouts of this plan")
    args = parser.parse_args()
    gaps = []
    builds = args.builds
    if args.plan:
        try:
            planned_builds, gaps = planned(args.plan)
        except ReportError as error:
            print(f"pnr_report: {error}")
            return 1
        builds = builds + planned_builds
    if not builds:
        builds = sorted(p for p in (ROOT / "build" / "pnr").glob("*") if p.is_dir())
    if not builds:
        print("pnr_report: no layout build found")
        return 1
    met = 0
    for build in builds:
        try:
            if report(build):
                met += 1
        except ReportError as error:
            print(f"pnr_report: {build.name}: {error}")
    print(f"pnr_report: {met} of {len(builds)} layouts met sign-off")
    for gap in gaps:
        print(f"pnr_report: not laid out: {gap}")
    return 0 if met == len(builds) and not gaps else 1


if __name__ == "__main__":
    sys.exit(main())
