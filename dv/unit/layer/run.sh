#!/usr/bin/env bash
# Build and run a layer testbench
#   usage: dv/unit/layer/run.sh TOP [plusargs...]
# TOP.f beside this script lists the files. Every run of TOP shares one
# build, so the build is taken under a lock.
set -euo pipefail

top=$1
shift
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/layer/$top$coverage_suffix
mkdir -p "$build"

# Build under a lock, without C++ optimization. The testbench's initial block
# becomes one coroutine of some 300,000 lines, which gcc takes minutes to
# optimize, and every run takes seconds.
echo "layer: building $top"
flock "$build.lock" verilator "${coverage_build[@]}" --binary --timing --assert \
  --x-assign unique --x-initial unique \
  --build-jobs 2 -j 2 -Wno-fatal -MAKEFLAGS OPT_FAST=-O0 \
  -Mdir "$build" --top-module "$top" \
  rtl/mdp_lint.vlt -f "dv/unit/layer/$top.f" >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: $top did not build"
  exit 2
}

# Run from random initial state
log=$(mktemp "$build.run.XXXXXX")
trap 'rm -f "$log"' EXIT
echo "layer: running $top $*"
set +e
"$build/V$top" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+7 "$@" | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$log" || echo "FAIL: $top stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$log"; then
  echo "FAIL: $top ended without a verdict"
  exit 1
fi
