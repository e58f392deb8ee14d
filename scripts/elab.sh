#!/usr/bin/env bash
# Usage: elab.sh TOP FILELIST LOG [NAME=VALUE...]
# Fails on any frontend error, a latch, a combinational loop, a multiply driven net, a net
# driven by an x constant, or a register with an initial value. The frontend drives an
# undriven variable with x, so the x check is what finds undriven nets.
set -euo pipefail

top=$1
filelist=$2
log=$3
shift 3

params=""
for p in "$@"; do
  params+=" -G $p"
done

mkdir -p "$(dirname "$log")"
netlist=${log%.log}.il
script="read_slang -D SYNTHESIS -f $filelist --top $top$params
hierarchy -check -top $top
proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
select -assert-none a:init
write_rtlil $netlist"

fail() {
  echo "elab $top: FAILED ($1), see $log"
  exit 1
}

if ! TMPDIR=/tmp yosys -q -l "$log" -p "$script" > /dev/null 2>&1; then
  grep -E 'Warning|ERROR' "$log" | head -n 20 || true
  fail yosys
fi

undriven=$(grep -E "^  connect .*[0-9]+'[01z]*x" "$netlist" || true)
if [[ -n $undriven ]]; then
  echo "$undriven" | head -n 20 | tee -a "$log"
  fail "undriven or x-driven nets"
fi
echo "elab $top: clean"
