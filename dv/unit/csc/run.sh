#!/usr/bin/env bash
# Build and run one color matrix unit test
#   usage: dv/unit/csc/run.sh TEST SEED [+dump=FILE]
# Every test shares one build, taken under a lock.
set -euo pipefail

test=$1
seed=$2
shift 2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/csc/tb_csc$coverage_suffix
mkdir -p "$build"

# Build under a lock, with the packages of the file list and the reference model
packages=$(grep -E '_pkg\.sv$' rtl/mdp_top.f | tr '\n' ' ')
echo "csc: building tb_csc"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique -O2 \
  -CFLAGS "-O2 -std=c++17 -I$root/dv/tb/model" \
  --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module tb_csc_top -o tb_csc -y rtl \
  $packages rtl/mdp_csc.sv dv/unit/csc/tb_csc_top.sv dv/unit/csc/tb_csc.cpp \
  "$root/dv/tb/model/mdp_model.cpp" "$root/dv/tb/model/mdp_pixel.cpp" "$root/dv/tb/model/mdp_port.cpp" \
  >"$build.build.log" 2>&1 || {
  tail -n 60 "$build.build.log"
  echo "FAIL: color matrix testbench did not build"
  exit 2
}

# Run from random initial state and require a verdict
echo "csc: running $test, seed $seed"
log=$(mktemp "$build.run.XXXXXX")
trap 'rm -f "$log"' EXIT
set +e
"$build/tb_csc" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" +test="$test" +seed="$seed" "$@" | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$log" || echo "FAIL: csc $test stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$log"; then
  echo "FAIL: csc $test ended without a verdict"
  exit 1
fi
