#!/usr/bin/env bash
# Build and run one unpacker unit test
#   usage: dv/unit/unpack/run.sh PPC FORMAT SEED [rotated]
# Each PPC has its own testbench build, shared by all its runs and taken
# under a lock. The model writes the case into the build folder.
set -euo pipefail

ppc=$1
fmt=$2
seed=$3
mode=${4:-linear}
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unpack/ppc$ppc$coverage_suffix
case_dir=build/unpack/cases/ppc${ppc}_${fmt}_${seed}_$mode
model_args=()
case "$mode" in
  linear) ;;
  rotated) model_args=(--rotated) ;;
  *)
    echo "FAIL: unknown mode $mode"
    exit 2
    ;;
esac
mkdir -p "$build" "$case_dir"

# Build under a lock
echo "unpack: building the testbench for $ppc pixels a beat"
flock "$build.lock" verilator "${coverage_build[@]}" --binary --timing --assert \
  --x-assign unique --x-initial unique -O2 \
  --build-jobs 2 -j 2 -Wno-fatal --timescale 1ns/1ps \
  -Mdir "$build" --top-module tb_unpack -GOUT_PPC="$ppc" -o tb_unpack \
  rtl/mdp_pkg.sv rtl/mdp_fifo.sv rtl/mdp_ram_1p.sv rtl/mdp_unpack_rgb.sv rtl/mdp_unpack_align.sv \
  rtl/mdp_csc_upsample.sv rtl/mdp_unpack_frame.sv rtl/mdp_unpack.sv dv/unit/unpack/tb_unpack.sv \
  >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: unpacker testbench did not build"
  exit 2
}

# Write the case from the model
python3 dv/unit/unpack/unpack_model.py --ppc "$ppc" --fmt "$fmt" --seed "$seed" --out "$case_dir" "${model_args[@]}"

# Run from random initial state
echo "unpack: running $mode $fmt, seed $seed"
set +e
"$build/tb_unpack" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" +dir="$case_dir" | tee "$case_dir/run.log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$case_dir/run.log" || echo "FAIL: testbench stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$case_dir/run.log"; then
  echo "FAIL: testbench ended without a verdict"
  exit 1
fi
