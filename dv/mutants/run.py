#!/usr/bin/env python3
"""Mutant runs."""

import argparse
import re
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.dont_write_bytecode = True
from draw import ROOT, TABLE, read_table, read_tests, replace_line, write_table  # noqa: E402

MAX_WAIVED = 2


def tracked_files():
    """List the files of the work tree that git tracks or does not ignore."""
    result = subprocess.run(
        ["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
        cwd=ROOT, capture_output=True, check=True,
    )
    names = sorted({name for name in result.stdout.decode().split("\0") if name})
    return [name for name in names if (ROOT / name).is_file()]


def run_session(argv, cwd, log, timeout, env=None):
    """Run a program into a log, return its exit code, 127 when it is missing, or None on a time-out."""
    try:
        proc = subprocess.Popen(argv, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True, env=env)
    except FileNotFoundError:
        log.write(f"{argv[0]} not found\n")
        return 127
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        # Stop whatever the program started as well
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        log.write(f"\ntime-out after {timeout} s\n")
        return None


def run_command(command, cwd, log, timeout):
    """Run a shell command into a log, return its exit code or None on a time-out."""
    log.write(f"$ {command}\n")
    log.flush()
    # Keep mutated copies out of the coverage data
    env = {key: value for key, value in os.environ.items() if key != "MDP_COVERAGE"}
    # Share the work tree's Verilator runtime objects, which read no file of the repository
    env.setdefault("MDP_RUNTIME_CACHE", str(ROOT / "build" / "verilated"))
    return run_session(["bash", "-c", command], cwd, log, timeout, env)


def builds(copy, file, log):
    """Check that the mutated RTL still parses and elaborates."""
    top = Path(file).stem
    # A package file is elaborated through the module that imports it
    declared = re.search(r"^\s*module\s+(\w+)", (copy / file).read_text(), re.MULTILINE)
    if declared:
        top = declared.group(1)
    elif top.endswith("_pkg") and (copy / "rtl" / f"{top[:-4]}.sv").is_file():
        top = top[:-4]
    else:
        top = "mdp_top"
    listed = (copy / "rtl" / "mdp_top.f").read_text().split()
    extra = "" if file in listed else f" {file}"
    checks = [
        f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -f rtl/mdp_top.f{extra} --top-module {top}",
        f"slang -q -f rtl/mdp_top.f{extra} --top {top}",
    ]
    return all(run_command(check, copy, log, 300) == 0 for check in checks)


def harness_builds(copy, command, log):
    """Build the top-level testbench of a copy ahead of a top-level test."""
    if not command.startswith("dv/tests/top/run.sh"):
        return True
    return run_command("HARNESS_JOBS=2 dv/tests/top/run.sh --build-only", copy, log, 3600) == 0


def run_mutant(row, files, command, timeout, message):
    """Build one mutant copy and run its test; return (result, seconds).

    With message set, the test must fail with that text in its log, so that
    a probe shows the check it was written for.
    """
    start = time.monotonic()
    copy = ROOT / "build" / "mutants" / row["id"]
    log_path = ROOT / "build" / "mutants" / f"{row['id']}.log"
    if copy.exists():
        shutil.rmtree(copy)
    for name in files:
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)

    with open(log_path, "w") as log:
        path = copy / row["file"]
        lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
        index = replace_line(lines, row, row["new"])
        if index is None:
            log.write(f"{row['file']}:{row['line']} no longer holds: {row['old']}\n")
            return "LINE-GONE", time.monotonic() - start
        if index != int(row["line"]) - 1:
            log.write(f"{row['file']}:{row['line']} moved to line {index + 1}\n")
        path.write_text("".join(lines))
        log.write(f"{row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")

        if row["file"].endswith(".sv") and not builds(copy, row["file"], log):
            return "NO-BUILD", time.monotonic() - start
        if not harness_builds(copy, command, log):
            return "NO-BUILD", time.monotonic() - start
        log.flush()
        test_start = log.tell()
        code = run_command(command, copy, log, timeout)
    seconds = time.monotonic() - start
    if code is None:
        return "TIME-OUT", seconds
    if code == 0:
        return "SURVIVED", seconds
    if message:
        with open(log_path, "rb") as text:
            text.seek(test_start)
            if message not in text.read().decode(errors="replace"):
                return "MISSED", seconds
    return "KILLED", seconds


def main():
    parser = argparse.ArgumentParser(
        description="Apply mutants to copies of the repository and run the test of each.")
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when none")
    parser.add_argument("-j", "--jobs", type=int, default=min(len(os.sched_getaffinity(0)), 4))
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--update", action="store_true",
                        help="record results in the table and drop rows that do not build or whose line is gone")
    parser.add_argument("--table", type=Path, default=TABLE,
                        help="table of changes to run (the mutant table by default)")
    parser.add_argument("--message", action="store_true",
                        help="the kind column holds a text that the failing test must print (probe tables)")
    args = parser.parse_args()
    table = args.table if args.table.is_absolute() else Path.cwd() / args.table
    name = "probes" if args.message else "mutants"

    rows = read_table(table)
    tests = read_tests()
    known_ids = {row["id"] for row in rows}
    unknown = [name for name in args.ids if name not in known_ids]
    if unknown:
        print(f"{name}: no row {' '.join(unknown)}")
        return 1
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    if not selected:
        print(f"{name}: the table has no rows to run")
        return 1
    waived = [row for row in rows if row["status"].startswith("waived:")]
    missing = sorted({row["test"] for row in selected if row["test"] not in tests})
    if missing:
        print(f"{name}: tests not in dv/tests.txt: {' '.join(missing)}")
        return 1

    files = tracked_files()
    results = {}
    to_run = []
    for row in selected:
        if row["status"].startswith("waived:"):
            results[row["id"]] = "WAIVED"
            print(f"WAIVED    {row['id']} {row['file']}:{row['line']} {row['status'][7:].strip()}")
        elif row["status"].startswith("equivalent:"):
            # Proved equivalent: the proof runs as its own entry of the test list
            results[row["id"]] = "EQUIVALENT"
            print(f"EQUIVALENT {row['id']} {row['file']}:{row['line']} {row['status'][11:].strip()}")
        else:
            to_run.append(row)
    print(f"{name}: running {len(to_run)} {name}, {args.jobs} at a time", flush=True)

    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {pool.submit(run_mutant, row, files, tests[row["test"]], args.timeout,
                               row["kind"] if args.message else ""): row
                   for row in to_run}
        for future in as_completed(futures):
            row = futures[future]
            result, seconds = future.result()
            results[row["id"]] = result
            print(f"{result:9} {row['id']} {row['file']}:{row['line']} by {row['test']} "
                  f"({seconds:.0f} s)", flush=True)

    counts = {}
    for result in results.values():
        counts[result] = counts.get(result, 0) + 1
    if args.update:
        kept = []
        for row in rows:
            result = results.get(row["id"])
            if result in ("NO-BUILD", "LINE-GONE"):
                print(f"{name}: {row['id']} leaves the table ({result.lower()})")
                continue
            if result == "KILLED":
                row["status"] = f"killed by {row['test']}"
            elif result in ("SURVIVED", "MISSED"):
                row["status"] = result.lower()
            kept.append(row)
        write_table(kept, table)
    print(f"{name}: " + ", ".join(f"{count} {name.lower()}" for name, count in sorted(counts.items())))
    if len(waived) > MAX_WAIVED:
        print(f"{name}: {len(waived)} rows are waived, at most {MAX_WAIVED} may be")
        return 1
    return 0 if all(result in ("KILLED", "WAIVED", "EQUIVALENT") for result in results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
