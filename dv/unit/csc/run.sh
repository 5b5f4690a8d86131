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
source "$root/dv/unit/lib/cpp_bench.sh"
build=build/unit/csc/tb_csc$coverage_suffix
mkdir -p "$build"

# Build under a lock, with the packages of the file list and the reference model
echo "csc: building tb_csc"
cpp_bench_build "$build" tb_csc_top tb_csc "color matrix" \
  rtl/mdp_csc.sv dv/unit/csc/tb_csc_top.sv dv/unit/lib/tb_beat_out.sv dv/unit/csc/tb_csc.cpp

# Run from random initial state and require a verdict
echo "csc: running $test, seed $seed"
cpp_bench_run "csc $test" "$build" tb_csc "$seed" +test="$test" +seed="$seed" "$@"
