#!/usr/bin/env bash
# Synthesis and slow-corner timing of one top on ASAP7
set -euo pipefail

top=${1:-mdp_top}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not point to OpenROAD-flow-scripts"
  exit 2
fi
for tool in yosys openroad sta python3; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found on PATH"; exit 2; }
done

# ABC_AREA=1 maps for area, much faster than the default speed script
name=$top
if [ "${ABC_AREA:-0}" = 1 ]; then
  name=${top}_area
fi
build=$root/build/synth/$name
results=$build/results/asap7/$top/base
mkdir -p "$build"
export TMPDIR=/tmp
export MDP_ROOT=$root
export MDP_TOP=$top
export MDP_BUILD=$build
export MDP_RESULTS=$results
MDP_FILES=$(grep -v -E '^\s*(#|$)' rtl/mdp_top.f | sed "s|^|$root/|" | tr '\n' ' ')
export MDP_FILES
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build"
      NUM_CORES="${NUM_CORES:-4}")

# Start from a clean synthesis
echo "synth: $top in build/synth/$name, log in flow.log"
(cd "$build" && "${flow[@]}" clean_synth >/dev/null 2>&1) || true
start=$(date +%s)
if ! (cd "$build" && /usr/bin/time -v -o "$build/flow.time" "${flow[@]}" synth \
      >"$build/flow.log" 2>&1); then
  grep -E -i '(^|[^_])error' "$build/flow.log" | head -20 || true
  echo "synth: the flow failed, see build/synth/$name/flow.log"
  exit 1
fi
echo "synth: synthesis took $(($(date +%s) - start)) s," \
  "peak memory $(awk -F': ' '/Maximum resident/ {printf "%.1f GB", $2 / 1048576}' "$build/flow.time")"

# Time the netlist at the slow corner
MDP_LIBS=$(cd "$build" && "${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
export MDP_LIBS
if [ -z "$MDP_LIBS" ]; then
  echo "synth: the flow gave no Liberty files"
  exit 1
fi
start=$(date +%s)
if ! sta -no_splash -exit "$root/syn/timing.tcl" >"$build/timing.log" 2>&1 ||
  grep -q -E '^Error' "$build/timing.log" || ! grep -q '^timing: done' "$build/timing.log"; then
  tail -20 "$build/timing.log"
  echo "synth: timing failed, see build/synth/$name/timing.log"
  exit 1
fi
echo "synth: timing took $(($(date +%s) - start)) s"

# Summarize per unit
python3 "$root/syn/report.py" "$build"
