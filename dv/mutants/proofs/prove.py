#!/usr/bin/env python3
"""Mutant equivalence proofs."""

import argparse
import os
import shutil
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.dont_write_bytecode = True
from draw import ROOT, read_table, replace_line  # noqa: E402
from run import run_session  # noqa: E402

PROOFS = ROOT / "dv" / "mutants" / "proofs"


def unknown_line(old, new):
    """Return the old line with the constant that the mutant flips made x."""
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    end = 0
    while end < min(len(old), len(new)) - start and old[-1 - end] == new[-1 - end]:
        end += 1
    if sorted((old[start:len(old) - end], new[start:len(new) - end])) != ["0", "1"]:
        return None
    return old[:start] + "x" + old[len(old) - end:]


def copy_with_line(row, line, folder):
    """Write the row's file with its line replaced into folder, or return why not."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    if replace_line(lines, row, line) is None:
        return f"{row['file']}:{row['line']} no longer holds: {row['old']}"
    (folder / Path(row["file"]).name).write_text("".join(lines))
    return None


def run_logged(command, log_path, timeout):
    """Run a command from the repository root into a log; return its exit code or None on a time-out."""
    with open(log_path, "w") as log:
        return run_session(command, ROOT, log, timeout)


def prove_eqy(row, timeout, jobs):
    """Check the mutated file against the original with eqy; return PASS or why not."""
    config = PROOFS / f"{row['id']}.eqy"
    if not config.is_file():
        return f"no eqy configuration {config.relative_to(ROOT)}"

    # Copy the file with the mutant applied, the gate of the configuration
    folder = ROOT / "build" / "eqy" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    problem = copy_with_line(row, row["new"], folder)
    if problem:
        return problem
    print(f"prove: {row['id']} eqy, gold {row['file']}, gate with: {row['new']}", flush=True)

    # Run eqy; only its PASS file counts
    work = folder / "eqy"
    log = folder / "eqy.log"
    code = run_logged(["eqy", "-f", "-j", str(jobs), "-d", str(work), str(config)], log, timeout)
    if code is None:
        return f"time-out after {timeout} s, see {log.relative_to(ROOT)}"
    if code == 0 and (work / "PASS").is_file():
        return "PASS"
    verdict = next((name for name in ("FAIL", "UNKNOWN", "ERROR", "TIMEOUT") if (work / name).is_file()), "ERROR")
    return f"{verdict} (exit {code}), see {log.relative_to(ROOT)}"


def prove_sby(row, timeout, jobs):
    """Make the x copy of the mutated file and run the x-propagation proof; return PASS or why not."""
    proof = PROOFS / f"{row['id']}.sby"
    if not proof.is_file():
        return f"no proof {proof.relative_to(ROOT)}"
    line = unknown_line(row["old"], row["new"])
    if line is None:
        return "the mutant does not flip a 0 to a 1 or back"

    # Copy the file with the flipped constant made x
    folder = ROOT / "build" / "xprop" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    problem = copy_with_line(row, line, folder)
    if problem:
        return problem
    print(f"prove: {row['id']} x-propagation, {row['file']}:{row['line']} made: {line}", flush=True)

    # Run the proof from the repository root
    log = folder / "sby.log"
    code = run_logged(["sby", "-f", "-d", str(folder / "sby"), str(proof)], log, timeout)
    if code is None:
        return f"time-out after {timeout} s, see {log.relative_to(ROOT)}"
    status = folder / "sby" / "status"
    result = status.read_text().split()[0] if status.is_file() else "ERROR"
    return "PASS" if result == "PASS" else f"{result}, see {log.relative_to(ROOT)}"


def proofs_of(row):
    """Return the proofs a row needs: eqy for an equivalent row, the x proof behind a waiver."""
    if row["status"].startswith("equivalent:"):
        return [("eqy", prove_eqy)]
    if row["status"].startswith("waived:") and (PROOFS / f"{row['id']}.sby").is_file():
        return [("sby", prove_sby)]
    return []


def main():
    parser = argparse.ArgumentParser(
        description="Prove equivalent mutants with eqy, and run the x-propagation proofs behind waivers.")
    parser.add_argument("ids", nargs="*", help="mutant ids, every equivalent row and proved waiver when none")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per proof")
    parser.add_argument("-j", "--jobs", type=int, default=min(len(os.sched_getaffinity(0)), 4),
                        help="eqy partitions proved at a time")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table()}
    unknown = [name for name in args.ids if name not in rows]
    if unknown:
        print(f"prove: no row {' '.join(unknown)}")
        return 1
    names = args.ids or [name for name, row in rows.items() if proofs_of(row)]

    # A listed row with nothing to prove is an error, never a pass
    failed = 0
    proved = 0
    for name in names:
        proofs = proofs_of(rows[name])
        if not proofs:
            print(f"prove: {name} is neither equivalent nor a waiver with a proof ({rows[name]['status']})")
            failed += 1
            continue
        for kind, prove in proofs:
            start = time.monotonic()
            result = prove(rows[name], args.timeout, max(args.jobs, 1))
            print(f"prove: {name} {kind} {result} ({time.monotonic() - start:.0f} s)", flush=True)
            if result == "PASS":
                proved += 1
            else:
                failed += 1
    print(f"prove: {proved} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
