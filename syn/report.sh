#!/bin/bash
set -euo pipefail
step=$1
reports=$2/reports/asap7/$3/base
status=0

# A missing figure fails like a bad one.
figure() {
  local value
  value=$(awk -v key="$2" '$1 == key { print $NF }' "$1" 2>/dev/null || true)
  [ -n "$value" ] || echo "missing: $2 in $1" >&2
  echo "$value"
}

if [ "$step" = synth ]; then
  rpt=$reports/synth_timing.rpt
  echo "cells $(awk '/ cells$/ { print $1 }' "$reports/synth_stat.txt" | tail -1)"
  slack=$(awk '/^worst slack max/ { print $NF }' "$rpt" 2>/dev/null || true)
  if [ -z "$slack" ]; then
    echo "missing: worst slack in $rpt" >&2
    exit 1
  fi
  echo "worst setup slack at WC: $slack ps"
  sed -n '/^Startpoint/,/slack (/p' "$rpt"
  exit 0
fi

rpt=$reports/pnr_check.rpt
for key in cells unrouted_nets drc_violations setup_slack_WC hold_slack_WC setup_slack_BC hold_slack_BC; do
  value=$(figure "$rpt" $key)
  echo "$key $value"
  case $key in
    unrouted_nets | drc_violations) [ "${value:-1}" = 0 ] || status=1 ;;
    *_slack_*) awk -v v="${value:--1}" 'BEGIN { exit !(v >= 0) }' || status=1 ;;
  esac
done
[ $status = 0 ] && echo "pnr passed" || echo "pnr failed" >&2
exit $status
