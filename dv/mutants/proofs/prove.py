#!/usr/bin/env python3
"""Mutant equivalence proofs."""

import argparse
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.dont_write_bytecode = True
from draw import ROOT, read_table, replace_line  # noqa: E402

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


def prove(row, timeout):
    """Make the x copy of the mutated file and run the proof; return PASS or why not."""
    proof = PROOFS / f"{row['id']}.sby"
    if not proof.is_file():
        return f"no proof {proof.relative_to(ROOT)}"
    line = unknown_line(row["old"], row["new"])
    if line is None:
        return "the mutant does not flip a 0 to a 1 or back"

    # Copy the file with the flipped constant made x
    folder = ROOT / "build" / "eqy" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    if replace_line(lines, row, line) is None:
        return f"{row['file']}:{row['line']} no longer holds: {row['old']}"
    (folder / Path(row["file"]).name).write_text("".join(lines))
    print(f"prove: {row['id']} {row['file']}:{row['line']} made: {line}", flush=True)

    # Run the proof from the repository root
    with open(folder / "sby.log", "w") as log:
        try:
            subprocess.run(["sby", "-f", "-d", str(folder / "sby"), str(proof)], cwd=ROOT,
                           stdout=log, stderr=subprocess.STDOUT, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return f"time-out after {timeout} s"
    status = folder / "sby" / "status"
    result = status.read_text().split()[0] if status.is_file() else "ERROR"
    return "PASS" if result == "PASS" else f"{result}, see {(folder / 'sby.log').relative_to(ROOT)}"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent with their proof files.")
    parser.add_argument("ids", nargs="+", help="mutant ids with a proof in dv/mutants/proofs")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table()}
    failed = 0
    for name in args.ids:
        if name not in rows:
            print(f"prove: no row {name}")
            failed += 1
            continue
        start = time.monotonic()
        result = prove(rows[name], args.timeout)
        print(f"prove: {name} {result} ({time.monotonic() - start:.0f} s)", flush=True)
        failed += result != "PASS"
    print(f"prove: {len(args.ids) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
