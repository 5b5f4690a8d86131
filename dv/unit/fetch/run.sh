#!/usr/bin/env bash
# Build and run the address generator unit test
#   usage: dv/unit/fetch/run.sh SEED FRAMES
# Every run shares one build, taken under a lock.
set -euo pipefail

seed=$1
frames=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/fetch/tb_fetch_agen$coverage_suffix
mkdir -p "$build"

# Build under a lock
echo "fetch: building tb_fetch_agen"
flock "$build.lock" verilator "${coverage_build[@]}" --binary --timing --assert \
  --x-assign unique --x-initial unique -O2 \
  --build-jobs 2 -j 2 -Wno-fatal --timescale 1ns/1ps \
  -Mdir "$build" --top-module tb_fetch_agen -o tb_fetch_agen \
  rtl/mdp_pkg.sv rtl/mdp_fetch_agen.sv dv/unit/fetch/tb_fetch_agen.sv \
  >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: tb_fetch_agen did not build"
  exit 2
}

# Run from random initial state and require a verdict
log=$(mktemp "$build.run.XXXXXX")
trap 'rm -f "$log"' EXIT
echo "fetch: running seed $seed, $frames frames"
set +e
"$build/tb_fetch_agen" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" \
  +seed="$seed" +frames="$frames" | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL' "$log" || echo "FAIL: tb_fetch_agen stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS' "$log"; then
  echo "FAIL: tb_fetch_agen ended without a verdict"
  exit 1
fi
