# Shared setup of the synthesis and layout scripts
# Sourced with $tool set to the caller's name and $top to the module.

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "$tool: FLOW_HOME does not point to OpenROAD-flow-scripts"
  exit 2
fi
for program in yosys openroad sta python3; do
  command -v "$program" >/dev/null || { echo "$tool: $program not found on PATH"; exit 2; }
done

# Point the flow at the sources and the build folder $build
flow_setup() {
  results=$build/results/asap7/$top/base
  mkdir -p "$build"
  export TMPDIR=/tmp
  export MDP_ROOT=$root
  export MDP_TOP=$top
  export MDP_VARIANT=${MDP_VARIANT:-}
  export MDP_BUILD=$build
  export MDP_RESULTS=$results
  MDP_FILES=$(grep -v -E '^\s*(#|$)' rtl/mdp_top.f | sed "s|^|$root/|" | tr '\n' ' ')
  export MDP_FILES
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build"
        NUM_CORES="${NUM_CORES:-$default_cores}")
}

# Run flow targets, logged in NAME.log with run time and peak memory in NAME.time
flow_run() {
  local name=$1
  shift
  (cd "$build" && /usr/bin/time -v -o "$build/$name.time" "${flow[@]}" "$@" >"$build/$name.log" 2>&1)
}

flow_peak() {
  awk -F': ' '/Maximum resident/ {printf "%.1f GB", $2 / 1048576}' "$build/$1.time"
}

# Liberty files of the slow corner, for OpenSTA
flow_libs() {
  MDP_LIBS=$(cd "$build" && "${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
  export MDP_LIBS
  if [ -z "$MDP_LIBS" ]; then
    echo "$tool: the flow gave no Liberty files"
    exit 1
  fi
}
