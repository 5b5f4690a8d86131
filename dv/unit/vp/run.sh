#!/usr/bin/env bash
# Build the video port testbench once and run one of its tests
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
source "$root/dv/scripts/coverage.sh"
build="$root/build/vp$coverage_suffix"
mkdir -p "$build"

# Serialize builds of parallel test runs
(
  flock 9
  cd "$root"
  verilator "${coverage_build[@]}" --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -O3 -CFLAGS -std=c++17 "${cxx_options[@]}" \
    --top-module tb_vp --Mdir "$build/obj" -o Vtb_vp \
    rtl/mdp_pkg.sv rtl/mdp_sync.sv rtl/mdp_reset_sync.sv rtl/mdp_pulse_sync.sv rtl/mdp_word_sync.sv \
    rtl/mdp_afifo.sv rtl/mdp_ram_1p.sv rtl/mdp_vp_timing.sv rtl/mdp_vp_output.sv \
    rtl/mdp_vp_writer.sv rtl/mdp_vp.sv dv/unit/vp/tb_vp.sv dv/unit/vp/tb_vp.cpp \
    >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
) 9>"$build/.lock"

exec "$build/obj/Vtb_vp" "$@" +verilator+rand+reset+2 "${coverage_run[@]}"
