#!/usr/bin/env python3
"""RTL coverage report and sign-off check."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DATA = ROOT / "build" / "coverage"
REPORT = ROOT / "build" / "coverage_report"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_FILES = [ROOT / "dv" / "coverage" / "tb_cover_plan.sv", ROOT / "dv" / "unit" / "regs" / "tb_regs_cover.sv"]
FILELIST = ROOT / "rtl" / "mdp_top.f"
TARGET = 90.0
INFO_SKIPPED = ("TN", "LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH")


def fail(message):
    print(f"coverage: {message}")
    print("FAIL: coverage")
    print("0 passed, 1 failed")
    sys.exit(1)


def relative(name):
    """Return a source path relative to the repository, or None when outside it."""
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def merge(files):
    """Merge the runs' data with verilator_coverage, return (dat, info)."""
    if not shutil.which("verilator_coverage"):
        fail("verilator_coverage not found on PATH")
    REPORT.mkdir(parents=True, exist_ok=True)
    merged = REPORT / "merged.dat"
    info = REPORT / "merged.info"
    for output in (merged, info):
        output.unlink(missing_ok=True)
    steps = [
        ["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
        ["verilator_coverage", "--annotate", str(REPORT / "annotated"), "--annotate-min", "1", str(merged)],
    ]
    for step in steps:
        result = subprocess.run(step, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            fail(f"{step[0]} {step[1]} failed with exit code {result.returncode}")
    for output in (merged, info):
        if not output.is_file() or output.stat().st_size == 0:
            fail(f"verilator_coverage wrote no {output.name}")
    return merged, info


def read_lines(info):
    """Return {file: {line: count}} of the files of the repository, from the info file."""
    files = {}
    current = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        text = text.strip()
        tag, _, value = text.partition(":")
        if text == "end_of_record":
            current = None
        elif tag == "SF":
            name = relative(value)
            current = files.setdefault(name, {}) if name else {}
        elif tag == "DA" and current is not None and re.fullmatch(r"\d+,\d+", value):
            line, count = map(int, value.split(","))
            current[line] = max(current.get(line, 0), count)
        elif tag == "BRDA" and current is not None and re.fullmatch(r"\d+,\d+,[^,]+,(\d+|-)", value):
            pass
        elif tag in INFO_SKIPPED:
            pass
        else:
            fail(f"{info.name}:{number}: cannot parse '{text}'")
    return files


def read_points(merged):
    """Return the branch points {file: {(line, column, kind): count}}, cover points {label: count}
    and the builds whose line or branch points count each file {file: {build}}."""
    branches = {}
    covers = {}
    builds = {}
    plans = {path.relative_to(ROOT).as_posix() for path in COVER_FILES}
    for number, text in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{merged.name}:{number}: cannot parse '{text[:80]}'")
        fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
        if not {"f", "l", "t"} <= fields.keys() or not fields["l"].isdigit():
            fail(f"{merged.name}:{number}: point without file, line or type")
        name = relative(fields["f"])
        count = int(match.group(2))
        if fields["t"] in ("line", "branch") and name:
            if not fields.get("h"):
                fail(f"{merged.name}:{number}: point without hierarchy")
            top = fields["h"].split(".")[0]
            builds.setdefault(name, set()).add("top level" if top == "mdp_top" else "unit tests")
        if fields["t"] == "branch" and name:
            key = (int(fields["l"]), int(fields.get("n", "0")), fields.get("o", ""))
            points = branches.setdefault(name, {})
            points[key] = max(points.get(key, 0), count)
        elif fields["t"] == "user" and name in plans:
            label = fields.get("o", "")
            covers[label] = covers.get(label, 0) + count
    return branches, covers, builds


def read_exclusions():
    """Return the rows of the exclusion list as dicts."""
    rows = []
    if not EXCLUSIONS.is_file():
        fail(f"{EXCLUSIONS.relative_to(ROOT)} not found")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        where = f"{EXCLUSIONS.name}:{number}"
        if len(parts) < 4 or not parts[3].strip():
            fail(f"{where}: expected FILE LINES POINT REASON")
        name, lines, point, reason = parts
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
        if not match:
            fail(f"{where}: '{lines}' is not a line or a line range")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            fail(f"{where}: the range {lines} runs backwards")
        if not (ROOT / name).is_file():
            fail(f"{where}: {name} not found")
        if not re.fullmatch(r"line|branch|all|branch:\w+", point):
            fail(f"{where}: '{point}' is not line, branch, branch:KIND or all")
        rows.append({"where": where, "file": name, "first": first, "last": last,
                     "point": point, "reason": reason, "used": 0})
    return rows


def excluded(rows, name, line, kind, branch=None):
    """Return the row that excludes a point, or None."""
    for row in rows:
        if row["file"] != name or not row["first"] <= line <= row["last"]:
            continue
        point = row["point"]
        if point == "all" or point == kind or (kind == "branch" and point == f"branch:{branch}"):
            row["used"] += 1
            return row
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data and check the sign-off figures.")
    parser.add_argument("--holes", action="store_true", help="list every line and branch not hit")
    args = parser.parse_args()

    # Find the data of the instrumented runs
    files = sorted(DATA.glob("*.dat")) if DATA.is_dir() else []
    if not files:
        fail("no coverage data in build/coverage (run the tests with MDP_COVERAGE=1 first)")
    sources = sorted((ROOT / "rtl").glob("*.sv"))
    newest = max(source.stat().st_mtime for source in sources)
    stale = [f.name for f in files if f.stat().st_mtime < newest]
    if stale:
        fail(f"{len(stale)} data files are older than the RTL, for example {stale[0]}")
    print(f"coverage: merging {len(files)} data files")
    merged, info = merge(files)

    # Lines and branches of the shipped RTL
    listed = [line.strip() for line in FILELIST.read_text().splitlines()
              if line.strip() and not line.strip().startswith("#")]
    data = read_lines(info)
    branch_data, points, builds = read_points(merged)
    rows = read_exclusions()
    # A package without functions has no points, a module always has some
    missing = [name for name in listed
               if name not in data and re.search(r"^\s*module\b", (ROOT / name).read_text(), re.MULTILINE)]
    if missing:
        fail(f"no coverage data for {' '.join(missing)}")

    table = []
    holes = []
    totals = [0, 0, 0, 0]
    for name in listed:
        lines = data.get(name, {})
        branches = branch_data.get(name, {})
        line_hit = line_total = branch_hit = branch_total = 0
        for line, count in sorted(lines.items()):
            if excluded(rows, name, line, "line"):
                continue
            line_total += 1
            line_hit += count > 0
            if count == 0:
                holes.append(f"{name}:{line} line")
        for (line, column, branch), count in sorted(branches.items()):
            if excluded(rows, name, line, "branch", branch):
                continue
            branch_total += 1
            branch_hit += count > 0
            if count == 0:
                holes.append(f"{name}:{line}:{column} branch {branch}")
        table.append((name, line_hit, line_total, branch_hit, branch_total))
        for i, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[i] += value

    # Report each file and the total
    print(f"{'file':32} {'lines':>23} {'branches':>23}")
    for name, line_hit, line_total, branch_hit, branch_total in table:
        print(f"{name:32} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total):6.1f}% "
              f"{branch_hit:7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':32} {totals[0]:7}/{totals[1]:<7} {line_percent:6.1f}% "
          f"{totals[2]:7}/{totals[3]:<7} {branch_percent:6.1f}%")

    # Report each file as the test plan's results give it
    # The top-level testbench is named mdp_top, and its coverage build counts
    # only the files of its top_counted list.
    print()
    print(f"{'file':32} {'lines hit':>24} {'branches hit':>24}  counted by")
    for name, line_hit, line_total, branch_hit, branch_total in table:
        counted = " and ".join(sorted(builds.get(name, []))) or "no points"
        print(f"{name:32} {f'{line_hit:,} of {line_total:,}':>24} {f'{branch_hit:,} of {branch_total:,}':>24}  {counted}")
    print(f"{'total':32} {f'{totals[0]:,} of {totals[1]:,} ({line_percent:.1f}%)':>24} "
          f"{f'{totals[2]:,} of {totals[3]:,} ({branch_percent:.1f}%)':>24}")
    print()
    if args.holes:
        for hole in holes:
            print(f"  not hit: {hole}")

    problems = []
    unused = [row["where"] for row in rows if row["used"] == 0]
    if unused:
        problems.append(f"exclusions that match no point: {' '.join(unused)}")
    print(f"coverage: {len(rows)} exclusions, {sum(row['used'] for row in rows)} points excluded")

    # Cover points of the test plan
    # A label may be bound at several levels, and a hit at any of them counts
    labels = []
    for path in COVER_FILES:
        text = path.read_text()
        found = re.findall(r"^\s*`TB_COVER\((\w+),", text, re.MULTILINE)
        if "`define TB_COVER" not in text:
            found = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.MULTILINE)
        if not found:
            fail(f"no cover point found in {path.relative_to(ROOT)}")
        labels += [label for label in found if label not in labels]
    not_built = [label for label in labels if label not in points]
    not_hit = [label for label in labels if points.get(label, 0) == 0]
    for label in labels:
        state = "no data" if label not in points else f"{points[label]} hits"
        print(f"cover {label:28} {state}")
    print(f"coverage: {len(labels) - len(not_hit)} of {len(labels)} cover points hit")
    if not_built:
        problems.append(f"cover points without data: {' '.join(not_built)}")
    elif not_hit:
        problems.append(f"cover points never hit: {' '.join(not_hit)}")

    # Check the sign-off figures
    if line_percent < TARGET:
        problems.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if branch_percent < TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")
    print(f"coverage: annotated sources in {(REPORT / 'annotated').relative_to(ROOT)}")
    if problems:
        fail("; ".join(problems))
    print(f"PASS: coverage, lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
