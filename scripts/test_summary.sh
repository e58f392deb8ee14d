#!/usr/bin/env bash
# Usage: test_summary.sh TEST...
set -euo pipefail

passed=0
failed=0
for name in "$@"; do
  status=$(cat "build/$name/status" 2> /dev/null || echo missing)
  if [[ $status == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "failed: $name ($status)"
  fi
done

mkdir -p build
echo "$passed passed, $failed failed" | tee build/test_summary.txt
((passed > 0 && failed == 0))
