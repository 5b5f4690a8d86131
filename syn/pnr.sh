#!/usr/bin/env bash
# Layout of one unit on ASAP7
set -euo pipefail

# The body is one function, so that bash has read all of it before a long
# run starts and an edit of this file cannot change a run in progress.
main() {
  if [ $# -eq 0 ]; then
    plan
    return
  fi
  tool=pnr
  top=$1
  default_cores=3
  source "$(dirname "$0")/flow_setup.sh"

  # A variant (MDP_VARIANT) of a module with its own parameters in
  # syn/config.mk gets a build folder of its own
  name=$top${MDP_VARIANT:+_$MDP_VARIANT}
  build=$root/build/pnr/$name
  flow_setup

  # Time the reset inputs, which the repair step buffers, and refer the port
  # delays to the unit's own clock tree
  export MDP_TIME_RESETS=1
  export MDP_LAYOUT=1

  # Start from a clean build
  echo "pnr: $name in build/pnr/$name, one log per step"
  (cd "$build" && "${flow[@]}" clean_all >/dev/null 2>&1) || true
  rm -f "$build"/*.time "$build/run.rpt"
  total=$(date +%s)
  for step in synth floorplan place cts route finish; do
    start=$(date +%s)
    echo "pnr: $step"
    if ! flow_run "$step" "$step"; then
      grep -E -i '(^|[^_])error' "$build/$step.log" | head -20 || true
      echo "pnr: $step failed, see build/pnr/$name/$step.log"
      exit 1
    fi
    seconds=$(($(date +%s) - start))
    echo "pnr: $step took $seconds s, peak memory $(flow_peak "$step")"
    echo "step $step $seconds $(awk -F': ' '/Maximum resident/ {print $2}' "$build/$step.time")" \
      >>"$build/run.rpt"
  done
  echo "pnr: layout took $(($(date +%s) - total)) s"

  # Time the routed design at both corners
  echo "pnr: timing at WC and BC"
  if ! (cd "$build" && "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_timing.tcl" \
        RUN_LOG_NAME_STEM=pnr_timing >"$build/timing.log" 2>&1) ||
    grep -q -E '^(Error|\[ERROR)' "$build/timing.log" || ! grep -q '^pnr_timing: done' "$build/timing.log"; then
    tail -20 "$build/timing.log"
    echo "pnr: timing failed, see build/pnr/$name/timing.log"
    exit 1
  fi

  # Summarize
  python3 "$root/syn/pnr_report.py" "$build"
}

# Lay out every entry of the layout plan, one after another, and judge them all
plan() {
  local root module variant status=0 count=0 failed=()
  root=$(cd "$(dirname "$0")/.." && pwd)
  export NUM_CORES=${NUM_CORES:-$(nproc)}
  echo "pnr: the layout plan, syn/pnr_plan.txt, on $NUM_CORES cores"
  while read -r module variant; do
    count=$((count + 1))
    if ! MDP_VARIANT=$variant "$root/syn/pnr.sh" "$module" </dev/null; then
      failed+=("$module${variant:+ ($variant)}")
      status=1
    fi
  done < <(grep -v -E '^\s*(#|!|$)' "$root/syn/pnr_plan.txt")

  # Judge every planned layout again, so that a missing report also fails
  echo "pnr: summary of the $count layouts of the plan"
  python3 "$root/syn/pnr_report.py" --plan "$root/syn/pnr_plan.txt" || status=1
  if [ ${#failed[@]} -gt 0 ]; then
    echo "pnr: failed: ${failed[*]}"
  fi
  return $status
}

# The call and the exit share one line, so that bash reads nothing more of
# this file once the run has started
main "$@"; exit
