#!/usr/bin/env bash
# Build and run one blender unit test
#   usage: dv/unit/blend/run.sh OUTPUT TEST SEED
# OUTPUT is the blender's OUTPUT_INDEX. Each index has its own build, shared
# by all its runs and taken under a lock.
set -euo pipefail

output=$1
test=$2
seed=$3
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/blendpost/blend$output$coverage_suffix
mkdir -p "$build"

# Build under a lock
echo "blend: building OUTPUT_INDEX=$output"
flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
  --x-assign unique --x-initial unique -O2 "${cxx_options[@]}" \
  --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module tb_blend_top \
  -GOUTPUT_INDEX="$output" -o tb_blend \
  rtl/mdp_pkg.sv rtl/mdp_fifo.sv rtl/mdp_blend_walk.sv rtl/mdp_blend_source.sv \
  rtl/mdp_blend_stage.sv rtl/mdp_blend.sv dv/unit/blend/tb_blend_top.sv \
  dv/unit/blend/tb_blend.cpp >"$build.build.log" 2>&1 || {
  cat "$build.build.log"
  echo "FAIL: blender testbench did not build"
  exit 2
}

# Run from random initial state
echo "blend: running $test, seed $seed"
exec "$build/tb_blend" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" \
  +test="$test" +seed="$seed" +output="$output"
