#!/usr/bin/env bash
# Usage: run_test.sh NAME TOP SEED TIMEOUT PLUSARGS IMAGE -- VERILATOR_ARGS...
# Writes build/NAME/status as one word: pass, build, timeout, crash, noline or fail, and
# build/NAME/time as the build and run wall times in seconds. With an IMAGE the binary comes
# from build/image-IMAGE, built once by build_image.sh. BUILD_DIR replaces build, and with
# COVERAGE=1 the run writes NAME/coverage.dat there.
set -euo pipefail

name=$1
top=$2
seed=$3
limit=$4
plusargs=$5
image=$6
shift 7

build=${BUILD_DIR:-build}
dir=$build/$name
mkdir -p "$dir"
rm -f "$dir/status" "$dir/time" "$dir/coverage.dat"

# Instrumented builds run slower, so the time limit doubles.
if [[ ${COVERAGE:-0} == 1 ]]; then
  plusargs+=" +verilator+coverage+file+$dir/coverage.dat"
  limit=$((limit * 2))
fi
start=$SECONDS
built=$start

finish() {
  echo "$((built - start)) $((SECONDS - built))" > "$dir/time"
  echo "$1" > "$dir/status"
  if [[ $1 == pass ]]; then
    echo "PASS $name"
  else
    echo "FAIL $name ($1, see $dir/$2)"
  fi
  exit 0
}

binary=$dir/obj/V$top
if [[ -n $image ]]; then
  binary=$build/image-$image/obj/V$top
  if [[ $(cat "$build/image-$image/status" 2> /dev/null) != built ]]; then
    cp "$build/image-$image/build.log" "$dir/build.log" 2> /dev/null || true
    finish build build.log
  fi
elif ! scripts/verilate.sh "$dir" "$top" "$@" > "$dir/build.log" 2>&1; then
  built=$SECONDS
  finish build build.log
fi
built=$SECONDS

rc=0
# shellcheck disable=SC2086
timeout --kill-after=10 "$limit" "$binary" +verilator+rand+reset+2 \
  "+verilator+seed+$seed" $plusargs < /dev/null > "$dir/run.log" 2>&1 || rc=$?

if ((rc == 124 || rc == 137)); then
  finish timeout run.log
elif ((rc > 128)); then
  finish crash run.log
fi

line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" | tail -n 1 || true)
if [[ -z $line ]]; then
  ((rc != 0)) && finish fail run.log
  finish noline run.log
fi

read -r passed _ failed _ <<< "$line"
if ((rc != 0 || failed != 0 || passed == 0)); then
  finish fail run.log
fi
finish pass run.log
