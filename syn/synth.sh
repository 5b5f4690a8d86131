#!/usr/bin/env bash
# Synthesis and slow-corner timing of one top on ASAP7
set -euo pipefail

tool=synth
top=${1:-mdp_top}
default_cores=4
source "$(dirname "$0")/flow_setup.sh"

# ABC_AREA=1 maps for area, much faster than the default speed script
name=$top${MDP_VARIANT:+_$MDP_VARIANT}
if [ "${ABC_AREA:-0}" = 1 ]; then
  name=${name}_area
fi
build=$root/build/synth/$name
flow_setup

# Start from a clean synthesis
echo "synth: $top in build/synth/$name, log in flow.log"
(cd "$build" && "${flow[@]}" clean_synth >/dev/null 2>&1) || true
start=$(date +%s)
if ! flow_run flow synth; then
  grep -E -i '(^|[^_])error' "$build/flow.log" | head -20 || true
  echo "synth: the flow failed, see build/synth/$name/flow.log"
  exit 1
fi
echo "synth: synthesis took $(($(date +%s) - start)) s, peak memory $(flow_peak flow)"

# Time the netlist at the slow corner
flow_libs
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
