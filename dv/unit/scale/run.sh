#!/usr/bin/env bash
# Build and run one scaler unit test
#   usage: dv/unit/scale/run.sh COPIES TEST SEED [+dump=FILE]
# Each COPIES value has its own build, shared by its runs and taken under a lock.
set -euo pipefail

copies=$1
test=$2
seed=$3
shift 3
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/scale/copies$copies$coverage_suffix
mkdir -p "$build"

# Build under a lock, with the packages of the file list and the reference model
packages=$(grep -E '_pkg\.sv$' rtl/mdp_top.f | tr '\n' ' ')
echo "scale: building COPIES=$copies"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique -O2 \
  -CFLAGS "-O2 -std=c++17 -I$root/dv/tb/model" \
  --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module tb_scale_top \
  -GCOPIES="$copies" -o tb_scale -y rtl \
  $packages rtl/mdp_scale.sv dv/unit/scale/tb_scale_top.sv dv/unit/scale/tb_scale.cpp \
  "$root/dv/tb/model/mdp_model.cpp" "$root/dv/tb/model/mdp_pixel.cpp" "$root/dv/tb/model/mdp_port.cpp" \
  >"$build.build.log" 2>&1 || {
  tail -n 60 "$build.build.log"
  echo "FAIL: scaler testbench did not build"
  exit 2
}

# Run from random initial state and require a verdict
echo "scale: running $test, seed $seed"
log=$(mktemp "$build.run.XXXXXX")
trap 'rm -f "$log"' EXIT
set +e
"$build/tb_scale" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" \
  +test="$test" +seed="$seed" +copies="$copies" "$@" | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$log" || echo "FAIL: scale $test stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$log"; then
  echo "FAIL: scale $test ended without a verdict"
  exit 1
fi
