#!/usr/bin/env bash
# Build and run the memory side testbench
#   usage: dv/unit/memory/run.sh +test=NAME +seed=N
# Every test shares one build, taken under a lock.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/memory/tb_memory$coverage_suffix
mkdir -p "$build"

# Build under a lock
echo "memory: building tb_memory"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique \
  --build-jobs 2 -j 2 -O2 "${cxx_options[@]}" \
  -Mdir "$build" --top-module tb_memory \
  rtl/mdp_lint.vlt -f dv/unit/memory/tb_memory.f dv/unit/memory/tb_memory.cpp \
  >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: tb_memory did not build"
  exit 2
}

# Run from random initial state
log=$(mktemp "$build.run.XXXXXX")
trap 'rm -f "$log"' EXIT
echo "memory: running tb_memory $*"
set +e
"$build/Vtb_memory" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+5 "$@" | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$log" || echo "FAIL: tb_memory stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$log"; then
  echo "FAIL: tb_memory ended without a verdict"
  exit 1
fi
