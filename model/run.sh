#!/usr/bin/env bash
# Build and check every Murphi model, then check that each design choice is needed.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/model"
mkdir -p "$out"
status=0

# COMPILE AND RUN
# run NAME SOURCE EXPECT: EXPECT is pass, or the text the failure report must contain
run() {
  local name=$1 source=$2 expect=$3
  local log="$out/$name.log"
  if ! rumur --threads 0 "$source" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1; then
    echo "FAIL $name: rumur could not generate the verifier (see $out/$name.gen.log)"
    status=1
    return
  fi
  if ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: gcc failed (see $out/$name.cc.log)"
    status=1
    return
  fi
  local start=$SECONDS rc=0
  timeout 600 "$out/$name" --color=never > "$log" 2>&1 || rc=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  if [ "$expect" = pass ]; then
    if [ $rc -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "PASS $name: $states, ${took}s"
    else
      echo "FAIL $name: exit $rc (see $log)"
      status=1
    fi
  else
    if [ $rc -ne 0 ] && [ $rc -ne 124 ] && grep -qE "$expect" "$log"; then
      echo "PASS $name: fails as expected with \"$expect\", ${took}s"
    else
      echo "FAIL $name: expected a failure with \"$expect\", exit $rc (see $log)"
      status=1
    fi
  fi
}

# mutant NAME SOURCE SED-EXPRESSION...: copy of SOURCE with the edits applied
mutant() {
  local name=$1 source=$2
  shift 2
  local args=()
  for expression in "$@"; do args+=(-e "$expression"); done
  sed "${args[@]}" "$source" > "$out/$name.m"
  if cmp -s "$source" "$out/$name.m"; then
    echo "FAIL $name: the edit matched nothing"
    status=1
    return 1
  fi
}

# budget NAME EVENTS DOORBELLS COMMANDS ERRORS RESETS: copy of the spill model with these budgets per run
spill="$root/model/spill.m"
budget() {
  mutant "$1" "$spill" "s/^\(  EVENT_BUDGET *: \)[0-9]*;/\1$2;/" \
    "s/^\(  DOORBELL_BUDGET *: \)[0-9]*;/\1$3;/" "s/^\(  COMMAND_BUDGET *: \)[0-9]*;/\1$4;/" \
    "s/^\(  ERROR_BUDGET *: \)[0-9]*;/\1$5;/" "s/^\(  RESET_BUDGET *: \)[0-9]*;/\1$6;/"
}

# MODELS AS CHECKED
for model in "$root"/model/*.m; do
  run "$(basename "$model" .m)" "$model" pass
done
budget spill_errors 2 2 0 2 0; run spill_errors "$out/spill_errors.m" pass
budget spill_churn 2 1 2 0 1; run spill_churn "$out/spill_churn.m" pass

# EACH CHOICE IS NEEDED
event="$root/model/event_lane.m"
grant="$root/model/grant_lane.m"
off() { echo "s/^\(  $1 *: \)true;/\1false;/"; }

mutant event_no_snoop "$event" "$(off PUBLISH_SNOOP)" &&
  run event_no_snoop "$out/event_no_snoop.m" "not left by the previous op|read early is not final"
mutant event_path_by_flow "$event" "$(off PATH_MATCH_BY_PATH)" &&
  run event_path_by_flow "$out/event_path_by_flow.m" "path counter not left by the previous op"
mutant event_no_epoch_stall "$event" "$(off EPOCH_STALL)" &&
  run event_no_epoch_stall "$out/event_no_epoch_stall.m" "window read early is not final"
mutant event_occupancy_only "$event" "$(off WB_CLAIM_AT_ISSUE)" \
  's/^\(  WB_ENTRIES *: \)2;/\11;/' 's/^\(  NOPS *: \)4;/\13;/' &&
  run event_occupancy_only "$out/event_occupancy_only.m" "path write buffer overflow"
mutant event_never_issues "$event" '0,/return n <= WB_ENTRIES;/s//return n < 1;/' &&
  run event_never_issues "$out/event_never_issues.m" "deadlock"

for choice in ATTN_ALIGNED DB_WAKES_IN_PIPELINE ACK_WAKES_IN_PIPELINE CANCEL_ON_ATTENTION \
              SERVER_SKIPS_PIPELINE SET_WINS ATTN_OP_HOLDS_FLOW; do
  name=grant_no_$(echo "$choice" | tr 'A-Z' 'a-z')
  mutant "$name" "$grant" "$(off "$choice")" &&
    run "$name" "$out/$name.m" 'invariant "no lost wakeup" failed'
done

# spill: each choice cleared on the smallest budgets that show its counterexample
spill_off() {
  local name=$1 choice=$2 expect=$3
  shift 3
  budget "${name}_budget" "$@" && mutant "$name" "$out/${name}_budget.m" "$(off "$choice")" &&
    run "$name" "$out/$name.m" "$expect"
}
spill_off spill_no_write_wait FETCH_WAITS_FOR_WRITE "older than the last write-back|authoritative" 2 0 0 0 0
spill_off spill_no_replay_order PARK_DURING_REPLAY "out of arrival order" 2 0 0 0 0
spill_off spill_held_first RESTORE_BEFORE_HELD "latest producer count" 1 1 0 0 0
spill_off spill_held_overwrite HELD_MERGE_LATEST "latest producer count" 1 2 0 0 0
spill_off spill_write_dropped WRITE_KEPT_UNTIL_OKAY "authoritative" 2 0 0 1 0
spill_off spill_fetch_not_cancelled FAILURE_CANCELS_FETCH "install of a flow that is not live" 2 0 0 2 0
spill_off spill_parked_kept FAILURE_DROPS_PARKED "parked event belongs" 1 0 0 2 0
spill_off spill_not_recorded RECORD_ON_EVICT "with work off chip" 1 1 0 0 0
spill_off spill_destroy_early DESTROY_WAITS_FOR_FETCH "neither applied nor counted|not live" 1 0 1 0 0
spill_off spill_create_early CREATE_WAITS_FOR_WRITE "authoritative|older than the last write-back" 2 0 2 0 0
spill_off spill_channels_kept RESET_CLEARS_CHANNELS "no write-back waits|no fetch waits" 1 0 0 0 1
spill_off spill_ports_in_sweep PORTS_WAIT_FOR_SWEEP "passed the ID table" 1 0 0 0 1
spill_off spill_no_id_table TABLE_GATES_FETCH "passed the ID table" 1 0 1 0 0
# install order: each choice cleared, and the earlier orders
install="$root/model/install.m"
mutant install_grant_early "$install" "$(off GRANT_WAITS_FOR_PUBLISH)" &&
  run install_grant_early "$out/install_grant_early.m" "decided on the previous flow's PARAM"
mutant install_no_fence "$install" "$(off SLOT_FENCE)" &&
  run install_no_fence "$out/install_no_fence.m" "read GRANTED before the grant lane restored it"
mutant install_replay_early "$install" "$(off SLOT_FENCE)" "$(off REPLAY_AFTER_INSTALL)" \
  "$(off DUE_AT_INSTALL)" &&
  run install_replay_early "$out/install_replay_early.m" "parked ACK read GRANTED"
mutant install_before_evict "$install" "$(off INSTALL_AFTER_EVICT)" &&
  run install_before_evict "$out/install_before_evict.m" "previous flow was decided on the installed flow's PARAM"
mutant install_old_order "$install" "$(off SLOT_FENCE)" "$(off GRANT_WAITS_FOR_PUBLISH)" \
  "$(off REPLAY_AFTER_INSTALL)" &&
  run install_old_order "$out/install_old_order.m" "PARAM|GRANTED"

budget spill_never_reads_budget 1 0 0 0 0 && mutant spill_never_reads "$out/spill_never_reads_budget.m" \
  's/^\(    fetches\[f\].state = F_WAIT\) & .*$/\1 \& false/' &&
  run spill_never_reads "$out/spill_never_reads.m" "deadlock"

exit $status
