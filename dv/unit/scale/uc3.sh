#!/usr/bin/env bash
# Run the scaler's accuracy sweep and compare it with the double-precision model
#   usage: dv/unit/scale/uc3.sh TEST SEED
set -euo pipefail
exec bash "$(dirname "$0")/../lib/uc3.sh" scale "$1" "$2" 1
