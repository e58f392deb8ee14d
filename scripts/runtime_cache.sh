#!/usr/bin/env bash
# Usage: runtime_cache.sh COMPILER ARGS...
# Stands in for OBJCACHE on the Verilator runtime objects (verilated.o and the like). They come
# out the same for every test built with the same flags, so the first build of a flag set
# compiles them into RUNTIME_CACHE and later builds copy them from there.
set -euo pipefail

output=""
source=""
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  case ${args[i]} in
    -o) output=${args[i + 1]} ;;
    *.cpp) source=${args[i]} ;;
  esac
done
if [[ -z ${RUNTIME_CACHE:-} || -z $output || -z $source ]]; then
  exec "$@"
fi

key=$({
  printf '%s\n' "$@"
  stat -c '%n %s %Y' "$source"
} | md5sum | cut -c1-16)
mkdir -p "$RUNTIME_CACHE"
cached=$RUNTIME_CACHE/$key.o

# One build compiles a flag set while the others wait for it
exec 9> "$cached.lock"
flock 9
if [[ -s $cached ]]; then
  cp "$cached" "$output"
else
  "$@"
  cp "$output" "$cached.tmp"
  mv "$cached.tmp" "$cached"
fi
