#!/usr/bin/env python3
"""Formal proofs."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PROOFS = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"


def tasks_of(proof):
    """Return the task names of an sby file, or [None] when it has none."""
    tasks = []
    section = None
    for line in proof.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            section = heading.group(1)
            continue
        if section == "tasks":
            names = line.split(":", 1)[0].split()
            tasks.extend(name for name in names if name not in tasks)
    return tasks or [None]


def prove(name, timeout):
    """Run one proof, or one task of it as NAME:TASK; return a list of (task, result) pairs."""
    name, _, only = name.partition(":")
    proof = PROOFS / f"{name}.sby"
    if not proof.is_file():
        return [(None, f"no proof {proof.relative_to(ROOT)}")]
    tasks = tasks_of(proof)
    if only:
        if only not in tasks:
            return [(only, f"no task {only} in {proof.relative_to(ROOT)}")]
        tasks = [only]

    # Clear earlier runs
    for task in tasks:
        folder = BUILD / (name if task is None else f"{name}_{task}")
        if folder.exists():
            shutil.rmtree(folder)

    # Run sby from the build folder, all tasks at once
    # A single task gets its own folder with -d, since the tasks of one prefix
    # share a status database that each run with -f removes, and the test list
    # runs the tasks of one proof at the same time.
    log_path = BUILD / (f"{name}_{only}.log" if only else f"{name}.log")
    with open(log_path, "w") as log:
        sby_file = os.path.relpath(proof, BUILD)
        if only:
            command = ["sby", "-f", "-j", "1", "-d", f"{name}_{only}", sby_file, only]
        else:
            command = ["sby", "-f", "-j", "1", "--prefix", name, sby_file]
        proc = subprocess.Popen(
            command,
            cwd=BUILD, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            start_new_session=True)
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return [(task, f"time-out after {timeout} s") for task in tasks]

    # Every task must report PASS in its own status file
    results = []
    for task in tasks:
        folder = BUILD / (name if task is None else f"{name}_{task}")
        status = folder / "status"
        word = status.read_text().split()[0] if status.is_file() and status.read_text().strip() else "ERROR"
        if word == "PASS":
            results.append((task, "PASS"))
        else:
            results.append((task, f"{word}, see {log_path.relative_to(ROOT)}"))
    if proc.returncode != 0 and all(result == "PASS" for _, result in results):
        results.append((None, f"sby exit code {proc.returncode}, see {log_path.relative_to(ROOT)}"))
    return results


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of dv/formal.")
    parser.add_argument("names", nargs="*",
                        help="proofs to run, NAME or NAME:TASK (default: every dv/formal/*.sby)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=400, help="seconds per proof")
    args = parser.parse_args()

    names = args.names or sorted(path.stem for path in PROOFS.glob("*.sby"))
    if not names:
        print("formal: no proof found")
        return 1
    if shutil.which("sby") is None:
        print("formal: sby not found")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)

    # Run the proofs, each sby on one core
    def run(name):
        print(f"formal: {name} running", flush=True)
        start = time.monotonic()
        results = prove(name, args.timeout)
        seconds = time.monotonic() - start
        for task, result in results:
            label = name if task is None or name.endswith(f":{task}") else f"{name} {task}"
            print(f"formal: {label} {result} ({seconds:.0f} s)", flush=True)
        return results

    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        outcomes = list(pool.map(run, names))
    failed = sum(result != "PASS" for results in outcomes for _, result in results)
    total = sum(len(results) for results in outcomes)
    print(f"formal: {total - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
