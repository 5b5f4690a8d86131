#!/usr/bin/env bash
# Run the color matrix's accuracy test and compare it with the double-precision model
#   usage: dv/unit/csc/uc3.sh TEST SEED
set -euo pipefail
exec bash "$(dirname "$0")/../lib/uc3.sh" csc "$1" "$2"
