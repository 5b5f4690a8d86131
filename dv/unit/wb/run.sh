#!/usr/bin/env bash
# Build and run one write-back unit test
#   usage: dv/unit/wb/run.sh TEST SEED
# The build is shared by all runs and taken under a lock.
set -euo pipefail

test=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/wb$coverage_suffix
mkdir -p "$build"

# Build under a lock, with the reference model for the scaler and the matrix
echo "wb: building"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique -O2 -CFLAGS "-std=c++17 -I$root/dv/tb/model" "${cxx_options[@]}" \
  --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module tb_wb_top -o tb_wb \
  -f rtl/mdp_top.f dv/unit/wb/tb_wb_top.sv dv/unit/wb/tb_wb.cpp \
  dv/tb/model/mdp_model.cpp dv/tb/model/mdp_pixel.cpp dv/tb/model/mdp_port.cpp \
  >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: write-back testbench did not build"
  exit 2
}

# Run from random initial state
echo "wb: running $test, seed $seed"
exec "$build/tb_wb" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" +test="$test" +seed="$seed"
