#!/usr/bin/env bash
# Check that no input of mdp_fetch reaches an output without a register
# The reset gates AR and R handshakes at once, and RREADY passes the buffer's
# registered ready through, so those two paths are expected.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
build=build/unit/fetch
mkdir -p "$build"
export TMPDIR=/tmp

echo "paths: elaborating mdp_fetch"
if ! yosys -q -l "$build/io_paths.log" -p "
    read_slang -D SYNTHESIS --ignore-assertions -f rtl/mdp_top.f --top mdp_fetch
    synth -flatten -top mdp_fetch -run :fine
    opt -fast
    write_json $build/mdp_fetch.json" >/dev/null 2>&1; then
  tail -20 "$build/io_paths.log"
  echo "FAIL: mdp_fetch did not elaborate"
  exit 1
fi

echo "paths: tracing inputs to outputs"
python3 dv/unit/fetch/io_paths.py "$build/mdp_fetch.json" mdp_fetch \
  --allow o_arvalid=i_rst_n --allow o_rready=i_rst_n,i_stage_ready
