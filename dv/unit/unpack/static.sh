#!/usr/bin/env bash
# Lint and elaborate the unpacker at both output widths
#   usage: dv/unit/unpack/static.sh
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=build/unpack/static
mkdir -p "$out"
export TMPDIR=/tmp
files=(rtl/mdp_pkg.sv rtl/mdp_fifo.sv rtl/mdp_ram_1p.sv rtl/mdp_unpack_rgb.sv rtl/mdp_unpack_align.sv
  rtl/mdp_csc_upsample.sv rtl/mdp_unpack_frame.sv rtl/mdp_unpack.sv)
status=0

for ppc in 2 8; do
  # Verilator and slang
  echo "static: lint with OUT_PPC $ppc"
  if ! verilator --lint-only -Wall rtl/mdp_lint.vlt "${files[@]}" --top-module mdp_unpack \
    -GOUT_PPC="$ppc" >"$out/lint$ppc.log" 2>&1; then
    grep -E '^%' "$out/lint$ppc.log" | head -20
    echo "static: Verilator lint failed with OUT_PPC $ppc"
    status=1
  fi
  if ! slang -q -Werror "${files[@]}" --top mdp_unpack -G OUT_PPC="$ppc" >"$out/slang$ppc.log" 2>&1; then
    head -20 "$out/slang$ppc.log"
    echo "static: slang failed with OUT_PPC $ppc"
    status=1
  fi

  # Yosys: no latch, loop or bad driver
  echo "static: elaborate with OUT_PPC $ppc"
  if ! yosys -q -l "$out/yosys$ppc.log" -p "
      read_slang -D SYNTHESIS --ignore-assertions -G OUT_PPC=$ppc --top mdp_unpack ${files[*]}
      hierarchy -check -top mdp_unpack
      write_rtlil $out/read$ppc.il
      proc
      check -assert -nolatches
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    " >/dev/null 2>&1; then
    grep -A6 -E '^(Warning|ERROR)|error:' "$out/yosys$ppc.log" | head -40
    echo "static: Yosys found a problem with OUT_PPC $ppc"
    status=1
  fi

  # Undriven variables appear as buffers of x after read_slang
  undriven=$(awk '
    /^ *cell \$buf / { in_buf = 1; x = 0; next }
    in_buf && /connect \\A/ && /[0-9]+'"'"'[01]*x/ { x = 1 }
    in_buf && /connect \\Y/ && x { print $3 }
    /^ *end$/ { in_buf = 0 }
  ' "$out/read$ppc.il")
  if [ -n "$undriven" ]; then
    echo "static: undriven nets with OUT_PPC $ppc: $undriven"
    status=1
  fi
done

if [ "$status" -eq 0 ]; then
  echo "PASS: unpacker lint and elaboration clean at both widths"
else
  echo "FAIL: unpacker static checks"
fi
exit "$status"
