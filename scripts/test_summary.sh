#!/usr/bin/env bash
# Usage: test_summary.sh TEST...
# A test listed in dv/known_failures.txt is reported as a known failure and does not fail the
# run only when its status is fail and every failed check in its run.log matches the entry's
# pattern (see the format in that file). Every such test is also in the README's known-issues
# list.
set -euo pipefail

known_file=dv/known_failures.txt
declare -A known=() pattern=()
if [[ -f $known_file ]]; then
  while IFS=$'\t' read -r name check reason; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -z $check || -z $reason ]]; then
      echo "$known_file: entry $name needs a name, a pattern and a reason, separated by tabs"
      exit 1
    fi
    known[$name]=$reason
    pattern[$name]=$check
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
    continue
  fi

  # failed checks: FAIL lines and assertions, less the $stop and report lines behind them
  log=build/$name/run.log
  checks=$(grep -E '^FAIL |%Error|%Fatal' "$log" 2> /dev/null |
    grep -vE 'Verilog \$stop$|: test failed$' || true)
  count=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" 2> /dev/null | tail -n 1 | cut -d' ' -f3 ||
    true)
  unlisted=0
  if [[ -n ${known[$name]:-} ]]; then
    grep -qvE -- "${pattern[$name]}" <<< "$checks" || unlisted=$?
  fi
  # grep -v gives 1 when every line matched, 2 for a bad pattern
  if [[ $status == fail && -n $checks && $unlisted == 1 &&
        (-z $count || $count == "$(grep -c '^FAIL ' <<< "$checks" || true)") ]]; then
    expected=$((expected + 1))
    echo "known failure: $name: ${known[$name]}"
  elif [[ -n ${known[$name]:-} ]]; then
    failed=$((failed + 1))
    echo "failed: $name ($status), not as listed in $known_file"
  else
    failed=$((failed + 1))
    echo "failed: $name ($status)"
  fi
done

mkdir -p build
echo "$expected known failures ($known_file)"
echo "$passed passed, $failed failed" | tee build/test_summary.txt
((passed > 0 && failed == 0))
