#!/usr/bin/env bash
# Gate-level simulation of a synthesized unit
set -euo pipefail

top=${1:-mdp_vp}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
if [ "$top" != mdp_vp ]; then
  echo "gls: only mdp_vp has a gate-level testbench"
  exit 2
fi
if [ -z "${FLOW_HOME:-}" ]; then
  echo "gls: FLOW_HOME does not point to OpenROAD-flow-scripts"
  exit 2
fi
for program in verilator iverilog vvp python3; do
  command -v "$program" >/dev/null || { echo "gls: $program not found on PATH"; exit 2; }
done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/asap7sc7p5t_*_RVT_*.v)
if [ ${#cell_models[@]} -ne 5 ]; then
  echo "gls: expected five ASAP7 RVT cell model files in $cells"
  exit 2
fi

# Synthesize again when a source is newer than the netlist
# GLS_NETLIST=layout takes the netlist that the layout's synthesis step wrote
# instead (build/pnr/<top>), so that the gate-level run and the layout check
# one netlist. It is not rebuilt here, and a source newer than it stops the run.
sources=(rtl/*.sv rtl/mdp_top.f syn/*.sv syn/config.mk syn/mdp_top.sdc)
if [ "${GLS_NETLIST:-}" = layout ]; then
  netlist=$root/build/pnr/$top/results/asap7/$top/base/1_2_yosys.v
  if [ ! -f "$netlist" ]; then
    echo "gls: no layout netlist; run make pnr TOP=$top first"
    exit 2
  fi
  if [ -n "$(find "${sources[@]}" -newer "$netlist" | head -1)" ]; then
    echo "gls: a source is newer than the layout netlist; run make pnr TOP=$top again"
    exit 2
  fi
else
  netlist=$root/build/synth/$top/results/asap7/$top/base/1_2_yosys.v
  if [ ! -f "$netlist" ] || [ -n "$(find "${sources[@]}" -newer "$netlist" | head -1)" ]; then
    echo "gls: synthesizing $top"
    ABC_AREA=0 NUM_CORES=${NUM_CORES:-2} syn/synth.sh "$top" >/dev/null ||
      { echo "gls: synthesis failed, see build/synth/$top"; exit 1; }
  fi
fi
echo "gls: netlist ${netlist#"$root"/}"
build=$root/build/gls/$top
mkdir -p "$build"
python3 syn/macro_models.py "$build/macro_models.sv" >/dev/null

# Build the unit testbench around the netlist
echo "gls: building the Verilator testbench"
if ! verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/10ps -CFLAGS "-O1 -std=c++17" \
    --top-module tb_vp --Mdir "$build/obj" -o Vtb_vp \
    rtl/mdp_pkg.sv "${cell_models[@]}" "$build/macro_models.sv" "$netlist" \
    dv/unit/vp/tb_vp.sv dv/unit/vp/tb_vp.cpp >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "gls: the testbench build failed, see build/gls/$top/build.log"
  exit 1
fi

# Run every unit test of the port on the netlist, two at a time
awk '$1 ~ /^vp_/ && $2 == "dv/unit/vp/run.sh" {$2 = ""; print}' dv/tests.txt >"$build/tests.txt"
if [ ! -s "$build/tests.txt" ]; then
  echo "gls: no vp_ test found in dv/tests.txt"
  exit 1
fi
echo "gls: running $(wc -l <"$build/tests.txt") tests"
export build top
status=0
xargs -P "${GLS_JOBS:-2}" -L 1 bash -c '
  if "$build/obj/Vtb_vp" "${@:2}" +verilator+rand+reset+2 >"$build/$1.log" 2>&1; then
    echo "gls: $1 passed"
  else
    echo "gls: $1 FAILED, see build/gls/$top/$1.log"
  fi' run <"$build/tests.txt" | tee "$build/results.txt"
passed=$(grep -c ' passed$' "$build/results.txt" || true)
failed=$(grep -c ' FAILED' "$build/results.txt" || true)
if [ "$passed" -ne "$(wc -l <"$build/tests.txt")" ]; then
  status=1
fi
echo "gls: $passed passed, $failed failed on the netlist"

# Leave reset from an unknown state in Icarus, whose cell models carry X
echo "gls: building the Icarus reset check"
if ! iverilog -g2012 -o "$build/reset.vvp" -s tb_vp_reset rtl/mdp_pkg.sv "${cell_models[@]}" \
    "$build/macro_models.sv" "$netlist" dv/gls/tb_vp_reset.sv >"$build/reset_build.log" 2>&1; then
  tail -20 "$build/reset_build.log"
  echo "gls: the reset check build failed, see build/gls/$top/reset_build.log"
  exit 1
fi
vvp -n "$build/reset.vvp" | tee "$build/reset.log" | grep '^gls:' || true
if ! grep -q '^gls: reset check passed' "$build/reset.log"; then
  status=1
fi
exit $status
