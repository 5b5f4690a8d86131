#!/usr/bin/env bash
# Build the reference model and run one of its self-tests
#   usage: dv/tb/model/test/run.sh NAME
# NAME.cpp is a test in this folder. The model library is shared by every
# test, so it is built under a lock.
set -euo pipefail

name=$1
root=$(cd "$(dirname "$0")/../../../.." && pwd)
cd "$root"
build=build/model
mkdir -p "$build"
flags="-O2 -std=c++17 -Wall -Wextra -Werror"

# Build the model library and the test under one lock, since every test
# links the same library
echo "model: building $name"
(
  flock 9
  stale=0
  objects=()
  for source in dv/tb/model/*.cpp; do
    object=$build/$(basename "$source" .cpp).o
    if [ ! -f "$object" ] || [ "$source" -nt "$object" ] || [ dv/tb/model/mdp_model.h -nt "$object" ]; then
      g++ $flags -c "$source" -o "$object"
      stale=1
    fi
    objects+=("$object")
  done
  if [ "$stale" -eq 1 ] || [ ! -f "$build/libmdp_model.a" ]; then
    rm -f "$build/libmdp_model.a"
    ar rcs "$build/libmdp_model.a" "${objects[@]}"
  fi
  g++ $flags -Idv/tb/model -Isw/include "dv/tb/model/test/$name.cpp" "$build/libmdp_model.a" -o "$build/$name"
) 9>"$build/build.lock" || {
  echo "FAIL: $name did not build"
  exit 2
}
echo "model: running $name"
set +e
"$build/$name" | tee "$build/$name.log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  grep -q '^FAIL$' "$build/$name.log" || echo "FAIL: $name stopped with exit code $status"
  exit 1
fi
if ! grep -q '^PASS$' "$build/$name.log"; then
  echo "FAIL: $name ended without a verdict"
  exit 1
fi
