#!/usr/bin/env python3
"""Test runner."""

import argparse
import fnmatch
import os
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TAIL_LINES = 25
TOP_RUNNER = "dv/tests/top/run.sh"
HARNESS_BUILD = "harness_build"


def read_table(path):
    """Return (name, rest) pairs of a table file, skipping comments."""
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{path.name}:{number}: expected a name and a text")
        rows.append((parts[0], parts[1]))
    return rows


def run_one(name, command, log_path, timeout):
    """Run one test command, return (status, seconds, CPU seconds)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        proc = subprocess.Popen(
            ["bash", "-c", command],
            cwd=ROOT,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            env={**os.environ, "MDP_TEST_NAME": name},
        )

        # Reap the test here, so that its own CPU time and that of every
        # process it waited for are known
        timed_out = False
        while True:
            pid, code, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, code, usage = os.wait4(proc.pid, 0)
                timed_out = True
                break
            time.sleep(0.1)
        proc.returncode = os.waitstatus_to_exitcode(code)
        if timed_out:
            log.write(f"\nTIME-OUT after {timeout} s\n")
            status = "FAIL"
        else:
            status = "PASS" if proc.returncode == 0 else "FAIL"
    return status, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def report(name, status, seconds, cpu, log_path, note="", reason=None):
    """Print one job's result, with the tail of its log when it did not pass."""
    print(f"{status:5} {name:32} {seconds:7.1f} s {cpu:7.1f} s CPU{note}")
    if status != "PASS":
        for line in log_path.read_text(errors="replace").splitlines()[-TAIL_LINES:]:
            print(f"    | {line}")
        if reason:
            print(f"    known issue: {reason}")
    sys.stdout.flush()


def main():
    parser = argparse.ArgumentParser(description="Run the tests of dv/tests.txt in parallel.")
    parser.add_argument("patterns", nargs="*", help="run only tests whose name matches (glob or substring)")
    parser.add_argument("-j", "--jobs", type=int, default=min(len(os.sched_getaffinity(0)), 8))
    parser.add_argument("-t", "--timeout", type=int, default=2400, help="seconds per test")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    args = parser.parse_args()

    tests = read_table(ROOT / "dv" / "tests.txt")
    known = dict(read_table(ROOT / "dv" / "known_issues.txt"))
    names = [name for name, _ in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"duplicate test names: {' '.join(duplicates)}")
    if HARNESS_BUILD in names:
        sys.exit(f"{HARNESS_BUILD} is the name of the testbench build")
    for name in known:
        if name not in names:
            print(f"note: known issue {name} names no test")

    if args.patterns:
        tests = [
            (name, command)
            for name, command in tests
            if any(fnmatch.fnmatchcase(name, p) or p in name for p in args.patterns)
        ]
    if args.list:
        for name, command in tests:
            print(f"{name}  {command}")
        return 0
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    logs = ROOT / "build" / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    print(f"running {len(tests)} tests, {args.jobs} at a time", flush=True)

    # Build the top-level testbench as the first job, so that the other tests
    # use the cores that its compile leaves idle. A top-level test that starts
    # before the build ends waits for it on the build's lock.
    builds = []
    if any(TOP_RUNNER in command for _, command in tests):
        builds.append((HARNESS_BUILD, f"HARNESS_JOBS={max(args.jobs, 1)} {TOP_RUNNER} --build-only"))

    results = {}
    build_failed = []
    cpu_total = 0.0
    lock = threading.Lock()
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {
            pool.submit(run_one, name, command, logs / f"{name}.log", args.timeout): name
            for name, command in builds + tests
        }
        for future in as_completed(futures):
            name = futures[future]
            status, seconds, cpu = future.result()
            cpu_total += cpu
            note = ""
            if name == HARNESS_BUILD:
                note = " (build, not a test)"
                if status != "PASS":
                    build_failed.append(name)
            else:
                if status == "FAIL" and name in known:
                    status = "KNOWN"
                elif status == "PASS" and name in known:
                    note = " (listed as a known issue, now passes)"
                results[name] = status
            with lock:
                report(name, status, seconds, cpu, logs / f"{name}.log", note,
                       known[name] if status == "KNOWN" else None)

    passed = [n for n, _ in tests if results[n] == "PASS"]
    failed = [n for n, _ in tests if results[n] == "FAIL"]
    known_failed = [n for n, _ in tests if results[n] == "KNOWN"]
    fixed = [n for n in passed if n in known]
    print()
    if build_failed:
        print(f"failed build: {' '.join(build_failed)}")
    if failed:
        print(f"failed: {' '.join(failed)}")
    if fixed:
        print(f"known issues that now pass: {' '.join(fixed)}")
    if known_failed:
        print(f"known failures ({len(known_failed)}): {' '.join(known_failed)}")
    print(f"CPU time of the tests: {cpu_total / 60:.1f} minutes")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or build_failed else 0


if __name__ == "__main__":
    sys.exit(main())
