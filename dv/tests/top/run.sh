#!/usr/bin/env bash
# Build the top-level testbench once and run one of its tests
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: dv/tests/top/run.sh TEST [+seed=N] [+name=value...] | --build-only"
  exit 2
fi
root=$(cd "$(dirname "$0")/../../.." && pwd)
source "$root/dv/scripts/coverage.sh"
build="$root/build/harness$coverage_suffix"
binary="$build/obj/Vmdp_top"
mkdir -p "$build"
cd "$root"

# Sources of the build
filelist=${HARNESS_FILELIST:-rtl/mdp_top.f}
rtl_files=$(grep -v '^\s*#' "$filelist" | sed '/^\s*$/d')
# Cover points of the test plan, bound into the design
[ -z "$coverage_suffix" ] || rtl_files="$rtl_files $(ls dv/coverage/*.sv)"

# Count lines and branches of these files alone in the coverage build
# The first three are only built into this testbench, and the unit tests reach
# every line and branch of the files not listed on their own. Counting every
# file made the top-level tests about 1.7 times slower.
top_counted="rtl/mdp_top.sv rtl/mdp_layer.sv rtl/mdp_layer_gearbox.sv"
top_counted+=" rtl/mdp_pulse_sync.sv rtl/mdp_wb_ctrl.sv rtl/mdp_fetch_ret.sv"
coverage_config=()
[ -z "$coverage_suffix" ] || coverage_config=("$build/coverage_off.vlt")
cpp_files="dv/tb/model/mdp_model.cpp dv/tb/model/mdp_pixel.cpp dv/tb/model/mdp_port.cpp
  $(ls dv/tb/harness/*.cpp) $(ls dv/tests/top/*.cpp)"

# Compile the coverage build's constructors without optimization, since gcc
# takes tens of minutes over their point registration at -O2 and they run once
cxx_opt=-O2
slow_opt=-O1
if [ -n "$coverage_suffix" ]; then
  cxx_opt=
  slow_opt=-O0
fi

# Rebuild under a lock when any source, the list of sources, this script or
# the coverage configuration changed since the binary was built
# Each generated file is compiled on its own (--output-groups 0), since the
# default grouping left one group compiling alone for most of the build.
(
  flock 9

  # Write the list of sources aside to compare it with the built one, since
  # another HARNESS_FILELIST can name other files that are all older than the
  # binary
  printf '%s\n' "$filelist" $rtl_files >"$build/sources.txt.new"

  # Write the coverage configuration aside to compare it with the built one
  if [ -n "$coverage_suffix" ]; then
    {
      echo '`verilator_config'
      for file in $rtl_files; do
        case " $top_counted " in
          *" $file "*) ;;
          *) [[ $file != rtl/* ]] || echo "coverage_off -file \"*$file\"" ;;
        esac
      done
    } >"$build/coverage_off.vlt.new"
  fi

  # Check the binary against its inputs
  stale=0
  if [ ! -x "$binary" ]; then
    stale=1
  elif [ -n "$(find rtl sw/include dv/tb dv/tests/top ${coverage_suffix:+dv/coverage} -newer "$binary" \
    \( -name '*.sv' -o -name '*.f' -o -name '*.cpp' -o -name '*.h' \) -not -path '*/test/*' | head -n1)" ]; then
    stale=1
  elif [ dv/tests/top/run.sh -nt "$binary" ] || [ dv/scripts/coverage.sh -nt "$binary" ]; then
    stale=1
  elif ! cmp -s "$build/sources.txt.new" "$build/sources.txt"; then
    stale=1
  elif [ -n "$(find "$filelist" $rtl_files -newer "$binary" | head -n1)" ]; then
    stale=1
  elif [ -n "$coverage_suffix" ] && ! cmp -s "$build/coverage_off.vlt.new" "$build/coverage_off.vlt"; then
    stale=1
  elif [ -n "$coverage_suffix" ] && [ "$build/coverage_off.vlt" -nt "$binary" ]; then
    stale=1
  fi

  if [ "$stale" -eq 1 ]; then
    echo "harness: building mdp_top"
    [ -z "$coverage_suffix" ] || mv -f "$build/coverage_off.vlt.new" "$build/coverage_off.vlt"
    rm -f "$build/sources.txt"
    # shellcheck disable=SC2086
    verilator "${coverage_build[@]}" --cc --exe --build --assert --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs "${HARNESS_JOBS:-2}" --output-groups 0 \
      -CFLAGS "$cxx_opt -std=c++17 -I$root/dv/tb/model -I$root/dv/tb/harness -I$root/sw/include" \
      -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$slow_opt OPT_GLOBAL=-O2" \
      --top-module mdp_top --Mdir "$build/obj" -o Vmdp_top -y rtl \
      "${coverage_config[@]}" $rtl_files $cpp_files >"$build/build.log" 2>&1 || {
      tail -n 60 "$build/build.log"
      echo "FAIL: the top-level testbench did not build"
      exit 2
    }
    # Mark the binary as built from these inputs, since Verilator and make
    # leave it untouched when only this script changed
    touch "$binary"
    mv -f "$build/sources.txt.new" "$build/sources.txt"
  fi
  rm -f "$build/coverage_off.vlt.new" "$build/sources.txt.new"
) 9>"$build/.lock"

# Stop after the build when asked
if [ "$1" = "--build-only" ]; then
  echo "harness: up to date"
  exit 0
fi

# Run from random initial state and require a verdict
log="$build/$1.$$.log"
set +e
"$binary" "$@" +verilator+rand+reset+2 "${coverage_run[@]}" | tee "$log"
status=${PIPESTATUS[0]}
set -e
verdict=$(grep -E '^(PASS|FAIL)' "$log" | tail -n1 || true)
rm -f "$log"
if [ "$status" -ne 0 ]; then
  [ -n "$verdict" ] || echo "FAIL: $1 stopped with exit code $status"
  exit 1
fi
if [ "${verdict%% *}" != "PASS" ]; then
  echo "FAIL: $1 ended without a verdict"
  exit 1
fi
