#!/usr/bin/env bash
# Lint the fetch and the pixel buffer alone
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
files=(rtl/mdp_pkg.sv rtl/mdp_fifo.sv rtl/mdp_ram_1p.sv
  rtl/mdp_fetch_agen.sv rtl/mdp_fetch_ret.sv rtl/mdp_fetch.sv
  rtl/mdp_pbuf_pass.sv rtl/mdp_pbuf_ring.sv rtl/mdp_pbuf_stage.sv rtl/mdp_pbuf_ram.sv rtl/mdp_pbuf.sv)
status=0
for top in mdp_fetch mdp_pbuf; do
  echo "memory: lint $top"
  verilator --lint-only -Wall rtl/mdp_lint.vlt "${files[@]}" --top-module "$top" || status=1
  slang -q -Werror "${files[@]}" --top "$top" || status=1
done
if [ "$status" -ne 0 ]; then
  echo "FAIL: lint"
  exit 1
fi
echo "PASS: lint"
