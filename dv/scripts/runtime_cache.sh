#!/usr/bin/env bash
# Verilator runtime objects shared between builds
#   usage: runtime_cache.sh COMPILER ARGUMENTS...  (as make's OBJCACHE)
# Every testbench build compiles the runtime files of the Verilator kit, most
# of them with the same flags. The first build with a set of flags keeps its
# objects in build/verilated (or MDP_RUNTIME_CACHE), and later builds copy them.
set -euo pipefail

# Compile every other file as asked
source_file=${!#}
kit=$(dirname "$source_file")
if [[ $source_file != /*.cpp || ! -f $kit/verilated.mk ]]; then
  exec "$@"
fi

# Find the object, and the flags apart from the object and the source
object=
flags=()
previous=
for argument in "${@:1:$#-1}"; do
  if [ "$argument" = -o ]; then
    :
  elif [ "$previous" = -o ]; then
    object=$argument
  else
    flags+=("$argument")
  fi
  previous=$argument
done
if [ -z "$object" ]; then
  exec "$@"
fi
depend=${object%.o}.d

# Key the objects by the flags with the repository's folder left out, the
# compiler and the files of the kit
root=$(cd "$(dirname "$0")/../.." && pwd)
cache=${MDP_RUNTIME_CACHE:-$root/build/verilated}
compiler=$(command -v "$1")
key=$(
  {
    printf '%s\n' "${flags[@]//$root/@}"
    ls -l --time-style=+%s "$compiler" "$(readlink -f "$compiler")"
    "$1" -dumpfullversion -dumpmachine
    ls -lR --time-style=+%s "$kit"
  } | sha1sum | cut -c1-16
)
entry=$cache/$key/$(basename "$source_file" .cpp)
mkdir -p "$cache/$key"

# Compile once under a lock, so that parallel builds wait for the first
exec 9>"$entry.lock"
flock 9
if [ -f "$entry.o" ] && [ -f "$entry.d" ]; then
  cp "$entry.o" "$object"
  cp "$entry.d" "$depend"
  exit 0
fi
"$@"

# Keep the object only when it read nothing but the kit's headers
[ -f "$depend" ] || exit 0
outside=$(tr -s ' \\' '\n\n' <"$depend" | sed '1d;/^$/d' | awk -v kit="$kit/" 'index($0, kit) != 1')
if [ -z "$outside" ]; then
  cp "$object" "$entry.o.new"
  cp "$depend" "$entry.d"
  mv -f "$entry.o.new" "$entry.o"
fi
