#!/usr/bin/env bash
# Yosys elaboration check
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: dv/scripts/elab.sh TOP"
  exit 2
fi
top=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=build/elab/$top
sources="-f rtl/mdp_top.f"
label=$top
# ELAB_ASAP7=1 elaborates the RAM wrappers as synthesis maps them
if [ "${ELAB_ASAP7:-0}" = 1 ]; then
  out=build/elab/${top}_asap7
  label="$top with the ASAP7 macros"
  mkdir -p "$out"
  python3 syn/macro_models.py "$out/macro_models.sv" >/dev/null
  macros="syn/mdp_ram_macro_pkg.sv syn/mdp_ram_macro_1p.sv syn/mdp_ram_macro_1r1w.sv"
  sources="-D MDP_ASAP7 $macros $out/macro_models.sv $sources"
fi
mkdir -p "$out"
export TMPDIR=/tmp

# Read, elaborate and check
echo "elab: $label"
if ! yosys -q -l "$out/yosys.log" -p "
    read_slang -D SYNTHESIS --ignore-assertions $sources --top $top
    hierarchy -check -top $top
    write_rtlil $out/read.il
    proc
    check -assert -nolatches
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  " >/dev/null 2>&1; then
  grep -A6 -E '^(Warning|ERROR)|error:' "$out/yosys.log" | head -40
  echo "elab: $label failed"
  exit 1
fi

# Find variables that nothing drives
# read_slang ties an undriven variable to x through a buffer, which check
# does not report.
undriven=$(awk '
  /^ *cell \$buf / { in_buf = 1; x = 0; next }
  in_buf && /connect \\A/ && /[0-9]+'"'"'[01]*x/ { x = 1 }
  in_buf && /connect \\Y/ && x { print $3 }
  /^ *end$/ { in_buf = 0 }
' "$out/read.il")
if [ -n "$undriven" ]; then
  echo "elab: $label has undriven nets:"
  echo "$undriven" | sed 's/^/  /'
  exit 1
fi
echo "elab: $label clean"
