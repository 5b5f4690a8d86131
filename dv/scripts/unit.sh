#!/usr/bin/env bash
# Unit testbench build and run
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: dv/scripts/unit.sh DIR TOP [plusargs...]  (testbench TOP in dv/unit/DIR)"
  exit 2
fi
dir=$1
top=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/$top$coverage_suffix
mkdir -p "$build"

# Build under a lock, since every run of one testbench shares its build
echo "unit: building $top"
flock "$build.lock" verilator "${coverage_build[@]}" --binary --timing --assert \
  --x-assign unique --x-initial unique \
  --build-jobs 2 -j 2 -Wno-fatal --timescale 1ps/1ps \
  -Mdir "$build" --top-module "$top" \
  -f rtl/mdp_top.f dv/unit/"$dir"/*.sv >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: $top did not build"
  exit 2
}

# Run from random initial state
seed=1
case " $* " in *" +verilator+seed+"*) seed= ;; esac
echo "unit: running $top $*"
# Runs of one testbench may go in parallel, so each keeps its own log
run_log=$(mktemp "$build.run.XXXXXX")
trap 'rm -f "$run_log"' EXIT
set +e
"$build/V$top" +verilator+rand+reset+2 "${coverage_run[@]}" ${seed:++verilator+seed+$seed} "$@" | tee "$run_log"
status=${PIPESTATUS[0]}
set -e

# Require a verdict
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$run_log" || echo "FAIL: $top stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$run_log"; then
  echo "FAIL: $top ended without a verdict"
  exit 1
fi
