#!/usr/bin/env python3
"""Monitor faults on copies."""

import argparse
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
COPIES = ROOT / "build" / "mon_faults"

MONITOR = "rtl/mdp_mon.sv"
CRC = "rtl/mdp_mon_crc.sv"

# Name, fault, file, line as it stands, its replacement
FAULTS = [
    (
        'f01_region_line',
        'CRC region takes one line more (y < y1 becomes y <= y1)',
        MONITOR,
        'assign line_in = (line_r >= frame_r.y0) && (line_r < frame_r.y1);',
        'assign line_in = (line_r >= frame_r.y0) && (line_r <= frame_r.y1);',
    ),
    (
        'f02_region_pair',
        'the right pixel of a pair taken up to one pair past the right bound',
        MONITOR,
        "assign column_in[1] = (x_right >= X_W'(frame_r.x0)) && (x_right < X_W'(frame_r.x1));",
        "assign column_in[1] = (x_right >= X_W'(frame_r.x0)) && (x_right < X_W'(frame_r.x1) + X_W'(2));",
    ),
    (
        'f03_last_pair',
        'frame ends one pair before its last active pair',
        MONITOR,
        "frame_r.last_pair     <= (i_port_cfg.hact >> 1) - COORD_W'(1);",
        "frame_r.last_pair     <= (i_port_cfg.hact >> 1) - COORD_W'(2);",
    ),
    (
        'f04_freeze_count',
        'freeze count off by one (run > FREEZE_FRAMES)',
        MONITOR,
        '(run_nxt >= judge_cfg_r.freeze_frames) && !(repeated_r && raised_r);',
        '(run_nxt > judge_cfg_r.freeze_frames) && !(repeated_r && raised_r);',
    ),
    (
        'f05_drop_every_other',
        'result crossing drops every other result',
        MONITOR,
        'assign send   = judge_r && !send_busy;',
        "logic drop_r;\n  always_ff @(posedge i_vp_clk) if (!i_vp_rst_n) drop_r <= 1'b0; else if (judge_r) drop_r <= !drop_r;\n  assign send   = judge_r && !send_busy && !drop_r;",
    ),
    (
        'f06_run_wraps',
        'run count wraps at 255 instead of saturating',
        MONITOR,
        "assign run_nxt = !repeated_r ? '0 : ((run_r == '1) ? run_r : run_r + FREEZE_W'(1));",
        "assign run_nxt = !repeated_r ? '0 : (run_r + FREEZE_W'(1));",
    ),
    (
        'f07_raised_sticky',
        'FROZEN raised flag not cleared by a new run',
        MONITOR,
        'raised_r                         <= (repeated_r && raised_r) || frozen;',
        'raised_r                         <= raised_r || frozen;',
    ),
    (
        'f08_live_expect',
        "mismatch compares with the settings in force at the result, not the frame's",
        MONITOR,
        'mismatch_r <= end_cfg_r.check_en && (crc != end_cfg_r.expect_crc);',
        'mismatch_r <= i_port_cfg.crc_check_en && (crc != i_port_cfg.crc_expect);',
    ),
    (
        'f09_cut_keeps_run',
        'a cut frame does not clear the run',
        MONITOR,
        'if (!i_vp_rst_n || cut || skip) begin',
        'if (!i_vp_rst_n || skip) begin',
    ),
    (
        'f10_prev_parity',
        'previous result always stored as parity 0',
        MONITOR,
        'prev_r[judge_cfg_r.parity] <= result_r;',
        'prev_r[0] <= result_r;',
    ),
    (
        'f11_pair_order',
        'CRC takes the right pixel of a pair first',
        CRC,
        "assign pair_bytes = {WORD_W'(i_data[1]), WORD_W'(i_data[0])};",
        "assign pair_bytes = {WORD_W'(i_data[0]), WORD_W'(i_data[1])};",
    ),
    (
        'f12_single_pixel',
        'a single pixel in the region takes the wrong pixel of its pair',
        CRC,
        "assign one_bytes  = i_take[0] ? WORD_W'(i_data[0]) : WORD_W'(i_data[1]);",
        "assign one_bytes  = i_take[1] ? WORD_W'(i_data[0]) : WORD_W'(i_data[1]);",
    ),
    (
        'f13_frozen_with_mismatch',
        'FROZEN dropped from a result that also mismatches',
        MONITOR,
        "assign result = '{crc: result_r, mismatch: mismatch_r, frozen: frozen};",
        "assign result = '{crc: result_r, mismatch: mismatch_r, frozen: frozen && !mismatch_r};",
    ),
    (
        'f14_start_idle',
        'a frame that starts while the CRC is already running keeps the old state',
        CRC,
        'assign base = start_r ? INIT : crc_r;',
        'assign base = (start_r && !(|take_r)) ? INIT : crc_r;',
    ),
    (
        'f15_port_reset_keeps_run',
        'a port reset does not clear the run',
        MONITOR,
        'if (!i_vp_rst_n || cut || skip) begin',
        'if (cut || skip) begin',
    ),
    (
        'f16_no_skip',
        'a frame without CRC_EN does not clear the run',
        MONITOR,
        'assign skip = pulse_r && !frame_r.crc_en;',
        "assign skip = 1'b0;",
    ),
]

def unit_tests():
    """Return (name, command) of every monitor unit test."""
    rows = []
    for line in (ROOT / "dv/unit/mon/tests.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, command = line.partition(" ")
            rows.append((name, command.strip()))
    return rows


def run_fault(fault):
    """Apply one fault to its own copy and run every monitor unit test there."""
    name, what, path, old, new = fault
    copy = COPIES / name
    if copy.exists():
        shutil.rmtree(copy)
    for part in ["rtl", "dv/unit/mon", "dv/scripts", "dv/tb/coverage"]:
        shutil.copytree(ROOT / part, copy / part)
    text = (copy / path).read_text()
    if text.count(old) != 1:
        return name, what, "LINE-GONE", [], 0.0
    (copy / path).write_text(text.replace(old, new))

    start = time.monotonic()
    results = []
    for test, command in unit_tests():
        run = subprocess.run(["bash", "-c", command], cwd=copy, capture_output=True, text=True)
        log = run.stdout + run.stderr
        if "did not build" in log:
            return name, what, "NO-BUILD", [], 0.0
        failures = [line for line in log.splitlines() if line.startswith("FAIL:")]
        results.append((test, run.returncode != 0, failures[0] if failures else ""))
    return name, what, "RAN", results, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Run the monitor unit tests on copies with deliberate faults.")
    parser.add_argument("names", nargs="*", help="faults to run, all when none")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    chosen = [fault for fault in FAULTS if not args.names or fault[0] in args.names]

    # Every fault must fail at least one test
    missed = 0
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        for name, what, status, results, seconds in pool.map(run_fault, chosen):
            if status != "RAN":
                print(f"{status:9} {name}: {what}")
                missed += 1
                continue
            caught = [test for test, failed, _ in results if failed]
            print(f"{'CAUGHT' if caught else 'MISSED':9} {name}: {what}, by {len(caught)} of {len(results)} "
                  f"tests ({seconds:.0f} s)", flush=True)
            for test, failed, line in results:
                if failed:
                    print(f"    {test}: {line[:160]}")
            missed += not caught
    print(f"faults: {len(chosen) - missed} of {len(chosen)} caught")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
