#!/usr/bin/env bash
# Usage: test_summary.sh TEST...
# A failing test listed in dv/known_failures.txt is reported as a known failure and does not
# fail the run; every such test is also in the README's known-issues list.
set -euo pipefail

known_file=dv/known_failures.txt
declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done < "$known_file"
fi

passed=0
failed=0
expected=0
for name in "$@"; do
  status=$(cat "build/$name/status" 2> /dev/null || echo missing)
  if [[ $status == pass ]]; then
    passed=$((passed + 1))
    [[ -n ${known[$name]:-} ]] && echo "passes now, still listed as known: $name"
  elif [[ -n ${known[$name]:-} ]]; then
    expected=$((expected + 1))
    echo "known failure: $name ($status): ${known[$name]}"
  else
    failed=$((failed + 1))
    echo "failed: $name ($status)"
  fi
done

mkdir -p build
echo "$expected known failures (dv/known_failures.txt)"
echo "$passed passed, $failed failed" | tee build/test_summary.txt
((passed > 0 && failed == 0))
