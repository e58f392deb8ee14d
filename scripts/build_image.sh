#!/usr/bin/env bash
# Usage: build_image.sh IMAGE TOP -- VERILATOR_ARGS...
# Builds one simulation binary shared by several tests; build/image-IMAGE/status says built,
# and build/image-IMAGE/time holds the build wall time in seconds. BUILD_DIR replaces build.
set -euo pipefail

image=$1
top=$2
shift 3

dir=${BUILD_DIR:-build}/image-$image
mkdir -p "$dir"
rm -f "$dir/status" "$dir/time"
if scripts/verilate.sh "$dir" "$top" "$@" > "$dir/build.log" 2>&1; then
  echo built > "$dir/status"
else
  echo "FAIL image $image (build, see $dir/build.log)"
  echo build > "$dir/status"
fi
echo "$SECONDS 0" > "$dir/time"
