#!/usr/bin/env bash
# Build and run one monitor unit test
#   usage: dv/unit/mon/run.sh TEST SEED [plusargs...]
# The build is shared by all runs and taken under a lock.
set -euo pipefail

test=$1
seed=$2
shift 2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/mon$coverage_suffix
mkdir -p "$build"

# Build under a lock
echo "mon: building"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique -O2 -CFLAGS -std=c++17 "${cxx_options[@]}" \
  --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module tb_mon_top -o tb_mon \
  -f rtl/mdp_top.f dv/unit/mon/tb_mon_top.sv dv/unit/mon/tb_mon.cpp \
  >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: monitor testbench did not build"
  exit 2
}

# Run from random initial state
echo "mon: running $test, seed $seed"
exec "$build/tb_mon" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" +test="$test" +seed="$seed" "$@"
