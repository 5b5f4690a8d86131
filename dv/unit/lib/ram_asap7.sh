#!/usr/bin/env bash
# RAM wrappers with the ASAP7 macro tiling, against the array model
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: dv/unit/lib/ram_asap7.sh WORDS WIDTH [plusargs...]"
  exit 2
fi
words=$1
width=$2
shift 2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source "$root/dv/scripts/coverage.sh"
build=build/unit/ram_asap7_${words}x$width$coverage_suffix
mkdir -p "$build"

# Build with the macro models in place of the platform's macros
echo "ram_asap7: building ${words}x$width"
python3 syn/macro_models.py "$build/macro_models.sv" >/dev/null
verilator "${coverage_build[@]}" --binary --timing --assert --x-assign unique --x-initial unique \
  --build-jobs 2 -j 2 -Wno-fatal --timescale 1ps/1ps -DMDP_ASAP7 \
  -GWORDS="$words" -GWIDTH="$width" -Mdir "$build/obj" --top-module tb_mdp_ram \
  syn/mdp_ram_macro_pkg.sv syn/mdp_ram_macro_1p.sv syn/mdp_ram_macro_1r1w.sv \
  "$build/macro_models.sv" rtl/mdp_ram_1p.sv rtl/mdp_ram_1r1w.sv \
  dv/unit/lib/tb_mdp_ram.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "FAIL: ram_asap7 ${words}x$width did not build"
  exit 2
}

# Require macros in both wrappers, so the test never checks flops by mistake
for wrapper in u_ram_1p u_ram_1r1w; do
  if ! grep -q -E "${wrapper}__DOT__g_macros__DOT__.*u_macro" "$build"/obj/*.h; then
    echo "FAIL: ram_asap7 ${words}x$width has no macro in $wrapper"
    exit 1
  fi
done

echo "ram_asap7: running ${words}x$width $*"
run_log="$build/run.log"
set +e
"$build/obj/Vtb_mdp_ram" +verilator+rand+reset+2 "${coverage_run[@]}" "$@" | tee "$run_log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ] || ! grep -q '^PASS' "$run_log"; then
  grep -q '^FAIL' "$run_log" || echo "FAIL: ram_asap7 ${words}x$width ended without a pass"
  exit 1
fi
