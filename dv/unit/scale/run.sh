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
source "$root/dv/unit/lib/cpp_bench.sh"
build=build/unit/scale/copies$copies$coverage_suffix
mkdir -p "$build"

# Build under a lock, with the packages of the file list and the reference model
echo "scale: building COPIES=$copies"
cpp_bench_build "$build" tb_scale_top tb_scale scaler -GCOPIES="$copies" \
  rtl/mdp_scale.sv dv/unit/scale/tb_scale_top.sv dv/unit/lib/tb_beat_out.sv dv/unit/scale/tb_scale.cpp

# Run from random initial state and require a verdict
echo "scale: running $test, seed $seed"
cpp_bench_run "scale $test" "$build" tb_scale "$seed" +test="$test" +seed="$seed" +copies="$copies" "$@"
