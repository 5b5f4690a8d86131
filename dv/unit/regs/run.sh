#!/usr/bin/env bash
# Build the mdp_regs testbench once and run one of its tests
#   usage: dv/unit/regs/run.sh TEST [plusargs...]
set -euo pipefail

test=$1
shift
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/regs/sim$coverage_suffix
mkdir -p "$build"

# Build under a lock, since tests run in parallel
echo "regs: building the testbench"
(
  flock 9
  verilator "${coverage_build[@]}" --binary --timing --assert \
    --x-assign unique --x-initial unique \
    --build-jobs 2 -j 2 -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    -Mdir "$build" --top-module tb_regs -Idv/unit/regs \
    rtl/mdp_pkg.sv rtl/mdp_regs_pkg.sv rtl/mdp_ram_1p.sv rtl/mdp_regs_mul.sv \
    rtl/mdp_regs_check_rot.sv rtl/mdp_regs_check_fetch.sv rtl/mdp_regs_check_layer.sv rtl/mdp_regs_check_out.sv rtl/mdp_regs_check_wb.sv \
    rtl/mdp_regs_check.sv rtl/mdp_regs_table.sv rtl/mdp_regs_scoef.sv rtl/mdp_regs_apb.sv \
    rtl/mdp_regs_bank.sv rtl/mdp_regs_status.sv rtl/mdp_regs_commit.sv rtl/mdp_regs.sv \
    dv/unit/regs/tb_regs_ref.sv dv/unit/regs/tb_regs_if.sv dv/unit/regs/tb_regs_env.sv \
    dv/unit/regs/tb_regs.sv ${coverage_suffix:+dv/unit/regs/tb_regs_cover.sv} >"$build/build.log" 2>&1
) 9>"$build.lock" || {
  cat "$build/build.log"
  echo "FAIL: $test did not build"
  exit 2
}

# Run from random initial state, seed 7 unless SEED is set
seed=${SEED:-7}
echo "regs: running $test with seed $seed"
log=$build/$test.$seed.log
set +e
"$build/Vtb_regs" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" +test="$test" "$@" | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$log" || echo "FAIL: $test stopped with exit code $status"
  exit 1
fi
grep -q '^PASS' "$log" || {
  echo "FAIL: $test ended without a verdict"
  exit 1
}
