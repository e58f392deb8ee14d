#!/usr/bin/env bash
# Usage: gls.sh netlist DIR | gls.sh flatten DIR LIBERTY_FILES... | gls.sh image DIR TOP ARGS...
#        | gls.sh xstart DIR MODEL_FILES... | gls.sh report DIR
# Steps of make gls-B on DIR, which is build/gls/B. netlist renames the module of the flow's
# netlist and records its figures. flatten replaces each standard cell by the function of its
# Liberty view, for Verilator, and leaves the macros as instances. image builds the Verilator
# binary of TOP on the flat netlist into DIR/image-netlist. xstart runs dv/gls/tb_gls_xstart.sv
# on the netlist with the cell models in Icarus, and report prints the figures and fails unless
# the Verilator test and both X-start runs passed.
set -euo pipefail

step=$1
dir=$2
shift 2
base=$dir/synth/results/asap7/atr_top/base
reports=$dir/synth/reports/asap7/atr_top/base
logs=$dir/synth/logs/asap7/atr_top/base

# A missing file or figure fails like a bad one.
need() {
  [[ -s $1 ]] || { echo "missing: $1" >&2; exit 1; }
}

elapsed() {
  awk 'match($0, /Elapsed time: [^ ]+/) { t = substr($0, RSTART + 14, RLENGTH - 14) }
       match($0, /Peak memory: [^ ]+/) { m = substr($0, RSTART + 13, RLENGTH - 14) }
       END { if (t == "") exit 1; sub(/\[h:\]min:sec\./, "", t); print t, m }' "$1"
}

case $step in
  netlist)
    need "$base/1_2_yosys.v"
    need "$reports/synth_stat.txt"
    modules=$(grep -c '^module atr_top(' "$base/1_2_yosys.v" || true)
    [[ $modules == 1 ]] || { echo "expected one module atr_top in $base/1_2_yosys.v" >&2; exit 1; }
    sed 's/^module atr_top(/module atr_top_netlist(/' "$base/1_2_yosys.v" > "$dir/atr_top_netlist.v"
    cells=$(awk '/ cells$/ { print $1 }' "$reports/synth_stat.txt" | tail -n 1)
    [[ -n $cells ]] || { echo "missing: cell count in $reports/synth_stat.txt" >&2; exit 1; }
    macros=$(grep -cE '^ *fake(ram7|regfile)_[0-9]+x[0-9]+ ' "$dir/atr_top_netlist.v" || true)
    {
      echo "cells $cells"
      echo "macros $macros"
      for stem in 1_1_yosys_canonicalize 1_2_yosys; do
        need "$logs/$stem.log"
        read -r time peak <<< "$(elapsed "$logs/$stem.log")" ||
          { echo "missing: elapsed time in $logs/$stem.log" >&2; exit 1; }
        echo "$stem $time ${peak:-unknown}"
      done
    } > "$dir/netlist.txt"
    ;;

  flatten)
    # A cell without a function would flatten to nothing and leave its outputs undriven,
    # which the check finds.
    need "$dir/atr_top_netlist.v"
    script=""
    for lib in "$@"; do
      case $lib in
        */fake*) script+="read_liberty -lib $lib"$'\n' ;;
        *) script+="read_liberty -ignore_miss_func $lib"$'\n' ;;
      esac
    done
    script+="read_verilog $dir/atr_top_netlist.v
hierarchy -check -top atr_top_netlist
flatten
opt_clean -purge
select -assert-none t:*_ASAP7_75t_R
check -assert
write_verilog -noattr $dir/atr_top_netlist_flat.v"
    start=$SECONDS
    yosys -q -l "$dir/flatten.log" -p "$script" > /dev/null
    echo "flatten $((SECONDS - start)) s, $(du -m "$dir/atr_top_netlist_flat.v" | cut -f1) MB" \
      > "$dir/flatten.txt"
    ;;

  image)
    # The C++ of the netlist is compiled at GLS_OPT with GLS_JOBS jobs of its own and without
    # ccache, whose cache the objects of one netlist would fill for no later use. The generated
    # C++ and its objects are deleted once the binary is linked.
    top=$1
    shift
    out=$dir/image-netlist
    mkdir -p "$out"
    rm -rf "$out/status" "$out/time" "$out/obj"
    start=$SECONDS
    status=built
    if ! verilator "$@" --top-module "$top" -Mdir "$out/obj" -o "V$top" > "$out/build.log" 2>&1
    then
      status=build
    fi
    verilated=$SECONDS
    if [[ $status == built ]]; then
      python3 scripts/arrange_model.py "$out/obj" "V$top" >> "$out/build.log" 2>&1 || status=build
      du -sm "$out/obj" | awk '{ print "generated C++", $1, "MB" }' >> "$out/build.log"
      [[ $status == built ]] && CCACHE_DISABLE=1 make --no-print-directory -j "${GLS_JOBS:-4}" -C "$out/obj" \
        -f "V$top.mk" -f "$PWD/scripts/sim.mk" OPT_FAST="${GLS_OPT:--O0}" "V$top" \
        >> "$out/build.log" 2>&1 || status=build
      find "$out/obj" -type f ! -name "V$top" -delete
    fi
    echo $status > "$out/status"
    echo "$((verilated - start)) $((SECONDS - verilated))" > "$out/time"
    if [[ $status != built ]]; then
      echo "FAIL image netlist (build, see $out/build.log)"
    fi
    ;;

  xstart)
    out=$dir/xstart
    mkdir -p "$out"
    rm -f "$out/status" "$out/time"
    start=$SECONDS
    iverilog -g2012 -s tb_gls_xstart -o "$out/tb.vvp" dv/gls/tb_gls_xstart.sv \
      "$dir/atr_top_netlist.v" "$@" > "$out/compile.log" 2>&1 ||
      { echo build > "$out/status"; echo "FAIL xstart (build, see $out/compile.log)"; exit 0; }
    built=$SECONDS
    vvp -n "$out/tb.vvp" +CYCLES=500 > "$out/run.log" 2>&1 || true
    # With rst_ni unknown the run must fail, or the checks could not see an X. Outputs tied
    # to a constant in the netlist stay known and pass.
    vvp -n "$out/tb.vvp" +CYCLES=20 +RESET_X > "$out/reset_x.log" 2>&1 || true
    echo "$((built - start)) $((SECONDS - built))" > "$out/time"
    result() {
      grep -E '^[0-9]+ passed, [0-9]+ failed$' "$1" | tail -n 1 || true
    }
    read -r passed _ failed _ <<< "$(result "$out/run.log")"
    read -r passed_x _ failed_x _ <<< "$(result "$out/reset_x.log")"
    if [[ -z ${passed:-} || -z ${passed_x:-} ]]; then
      status=noline
    elif ((failed != 0 || passed == 0)); then
      status=fail
    elif ((failed_x == 0)); then
      status=blind
    else
      status=pass
    fi
    echo $status > "$out/status"
    if [[ $status == pass ]]; then
      echo "PASS xstart"
    else
      echo "FAIL xstart ($status, see $out/run.log and $out/reset_x.log)"
    fi
    ;;

  report)
    need "$dir/netlist.txt"
    cat "$dir/netlist.txt" "$dir/flatten.txt" 2> /dev/null || true
    status=0
    read -r verilate_time compile_time < "$dir/image-netlist/time" 2> /dev/null || true
    echo "netlist image: Verilator ${verilate_time:-?} s, C++ ${compile_time:-?} s"
    for run in host xstart; do
      result=$(cat "$dir/$run/status" 2> /dev/null || echo missing)
      read -r build_time run_time < "$dir/$run/time" 2> /dev/null || true
      echo "$run $result, build ${build_time:-?} s, run ${run_time:-?} s"
      [[ $result == pass ]] || status=1
    done
    exit $status
    ;;

  *)
    echo "unknown step $step" >&2
    exit 1
    ;;
esac
