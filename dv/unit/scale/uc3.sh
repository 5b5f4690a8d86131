#!/usr/bin/env bash
# Run the scaler's accuracy sweep and compare it with the double-precision model
#   usage: dv/unit/scale/uc3.sh TEST SEED
set -euo pipefail

test=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
mkdir -p build/unit/scale
dump=build/unit/scale/$test.$seed.$$.dump
trap 'rm -f "$dump"' EXIT

# Dump the frames, each also checked bit for bit against the reference model
bash dv/unit/scale/run.sh 1 "$test" "$seed" +dump="$dump"

echo "scale: comparing with the double-precision model"
python3 dv/unit/scale/accuracy.py "$dump"
