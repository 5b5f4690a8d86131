# C++ unit testbench build and run, sourced by a unit's run script from the
# repository root with $root set

source "$root/dv/scripts/coverage.sh"

# Build a Verilated top with its C++ testbench and the reference model, under a lock
#   cpp_bench_build BUILD TOP BINARY WHAT [verilator arguments and sources...]
cpp_bench_build() {
  local build=$1 top=$2 binary=$3 what=$4
  shift 4
  local packages
  packages=$(grep -E '_pkg\.sv$' rtl/mdp_top.f | tr '\n' ' ')
  # shellcheck disable=SC2086
  flock "$build.lock" verilator "${coverage_build[@]}" --cc --exe --build --assert \
    --x-assign unique --x-initial unique -O2 \
    -CFLAGS "-std=c++17 -I$root/dv/tb/model" "${cxx_options[@]}" \
    --build-jobs 2 -Wno-fatal -Mdir "$build" --top-module "$top" -o "$binary" -y rtl \
    $packages "$@" \
    "$root/dv/tb/model/mdp_model.cpp" "$root/dv/tb/model/mdp_pixel.cpp" "$root/dv/tb/model/mdp_port.cpp" \
    >"$build.build.log" 2>&1 || {
    tail -n 60 "$build.build.log"
    echo "FAIL: $what testbench did not build"
    exit 2
  }
}

# Run a testbench from random initial state and require a verdict
#   cpp_bench_run NAME BUILD BINARY SEED [plusargs...]
cpp_bench_run() {
  local name=$1 build=$2 binary=$3 seed=$4
  shift 4
  local status
  run_log=$(mktemp "$build.run.XXXXXX")
  trap 'rm -f "$run_log"' EXIT
  set +e
  "$build/$binary" +verilator+rand+reset+2 "${coverage_run[@]}" +verilator+seed+"$seed" "$@" | tee "$run_log"
  status=${PIPESTATUS[0]}
  set -e
  if [ "$status" -ne 0 ]; then
    grep -q '^FAIL' "$run_log" || echo "FAIL: $name stopped with exit code $status"
    exit 1
  fi
  if ! grep -q '^PASS' "$run_log"; then
    echo "FAIL: $name ended without a verdict"
    exit 1
  fi
}
