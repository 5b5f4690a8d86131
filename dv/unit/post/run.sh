#!/usr/bin/env bash
# Build and run one post-processing unit test
#   usage: dv/unit/post/run.sh TEST SEED
# The build is shared by all runs and taken under a lock.
set -euo pipefail

test=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/blendpost/post$coverage_suffix
mkdir -p "$build"

# Build under a lock
echo "post: building"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique -O2 "${cxx_options[@]}" \
  --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module tb_post_top -o tb_post \
  rtl/mdp_pkg.sv rtl/mdp_fifo.sv rtl/mdp_ram_1p.sv rtl/mdp_post_matrix.sv \
  rtl/mdp_post_gamma.sv rtl/mdp_post.sv dv/unit/post/tb_post_top.sv \
  dv/unit/post/tb_post.cpp >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: post-processing testbench did not build"
  exit 2
}

# Run from random initial state
echo "post: running $test, seed $seed"
exec "$build/tb_post" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" +test="$test" +seed="$seed"
