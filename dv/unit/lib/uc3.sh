#!/usr/bin/env bash
# Run a unit's accuracy test and compare its dump with the double-precision model
#   usage: dv/unit/lib/uc3.sh UNIT TEST SEED [run.sh arguments before TEST...]
set -euo pipefail

unit=$1
test=$2
seed=$3
shift 3
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
mkdir -p "build/unit/$unit"
dump=build/unit/$unit/$test.$seed.$$.dump
trap 'rm -f "$dump"' EXIT

# Dump the test's output, each beat also checked bit for bit against the reference model
bash "dv/unit/$unit/run.sh" "$@" "$test" "$seed" +dump="$dump"

echo "$unit: comparing with the double-precision model"
python3 "dv/unit/$unit/accuracy.py" --test "$test" "$dump"
