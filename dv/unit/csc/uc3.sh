#!/usr/bin/env bash
# Run the color matrix's accuracy test and compare it with the double-precision model
#   usage: dv/unit/csc/uc3.sh TEST SEED
set -euo pipefail

test=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
mkdir -p build/unit/csc
dump=build/unit/csc/$test.$seed.$$.dump
trap 'rm -f "$dump"' EXIT

# Dump the pixels, each also checked bit for bit against the reference model
bash dv/unit/csc/run.sh "$test" "$seed" +dump="$dump"

echo "csc: comparing with the double-precision model"
python3 dv/unit/csc/accuracy.py "$dump"
