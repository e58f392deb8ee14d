#!/usr/bin/env bash
# Compiles and runs every Murphi model in model/. A model that errs, fails to build or runs
# past five minutes fails the target.
set -euo pipefail

command -v rumur > /dev/null || { echo "model: rumur is not installed (Debian package rumur)"; exit 1; }
shopt -s nullglob
models=(model/*.m)
if ((${#models[@]} == 0)); then
  echo "model: no models in model/"
  exit 1
fi

mkdir -p build/model
passed=0
failed=0
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  out=build/model/$name
  if rumur --output "$out.c" "$model" > "$out.rumur.log" 2>&1 &&
    gcc -std=c11 -O2 -mcx16 -o "$out" "$out.c" -lpthread > "$out.gcc.log" 2>&1 &&
    timeout 300 "$out" > "$out.log" 2>&1 && grep -q "No error found" "$out.log"; then
    echo "PASS $name ($(grep -E 'states' "$out.log" | tail -n 1))"
    passed=$((passed + 1))
  else
    echo "FAIL $name, see $out.*log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
((failed == 0))
