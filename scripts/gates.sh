#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/gates.sh test UNIT NETLIST TEST SEED
       scripts/gates.sh reset UNIT NETLIST

Runs the netlist of one unit of make pnr in the simulators, from the repository root.

test builds tb_top with the unit's RTL replaced by its netlist, with the build and run options
that dv/tests.list gives TEST, and runs it with SEED. The cells are modelled by their Liberty
functions, flattened by Yosys, because Verilator cannot read the PDK's primitive tables. The run
passes only if it exits with status 0 and prints a line that is exactly "TEST PASSED".

reset runs the unit's reset testbench dv/gates/tb_gates_reset_UNIT.sv on the netlist in Icarus
Verilog, with the PDK's own Verilog models of the cells. Every register starts unknown.

A unit needs dv/gates/tb_gates_reset_UNIT.sv for reset and a wrapper dv/gates/TOP.sv with the
ports of its RTL module for test. Environment: BUILD_DIR (default ./build), FLOW_HOME (the
OpenROAD flow with the ASAP7 platform), VERILATOR_JOBS (default 4).
USAGE
  exit 2
}

build_dir=${BUILD_DIR:-$(pwd)/build}
gates_dir=$build_dir/gates
jobs=${VERILATOR_JOBS:-4}
[[ -n ${FLOW_HOME:-} ]] || { echo "error: FLOW_HOME is not set"; exit 1; }
platform=$FLOW_HOME/platforms/asap7
liberty=(AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib)

unit_top() {
  sed -n "s/^SYN_$1 := \([a-z_0-9]*\).*/\1/p" Makefile
}

passed() {
  [[ $1 -eq 0 ]] && grep -qx 'TEST PASSED' "$2"
}

case ${1:-} in
  test)
    [[ $# -eq 5 ]] || usage
    unit=$2 netlist=$3 name=$4 seed=$5
    top=$(unit_top "$unit")
    [[ -f dv/gates/$top.sv ]] || { echo "error: no wrapper dv/gates/$top.sv for $unit"; exit 1; }
    [[ -f $netlist ]] || { echo "error: no netlist $netlist"; exit 1; }
    entry=$(sed -e 's/#.*//' dv/tests.list | awk -F'|' -v OFS='|' -v name="$name" '
      { gsub(/^[ \t]+|[ \t]+$/, "", $1) } $1 == name { print; exit }')
    [[ -n $entry ]] || { echo "error: $name is not in dv/tests.list"; exit 1; }
    IFS='|' read -r _ file_list tb_top options run_options _ <<<"$entry"
    file_list=$(echo $file_list) tb_top=$(echo $tb_top)
    [[ $file_list == dv/tb/tb.f ]] || { echo "error: $name does not run tb_top"; exit 1; }

    dir=$gates_dir/$unit.$name
    rm -rf "$dir"
    mkdir -p "$dir"

    # cell functions from Liberty, flattened into one module
    reads=""
    for file in "${liberty[@]}"; do
      reads+="read_liberty -ignore_miss_func $platform/lib/NLDM/asap7sc7p5t_$file; "
    done
    yosys -q -l "$dir/yosys.log" -p "$reads read_verilog $netlist; hierarchy -top $top;
      rename $top ${top}_gates; flatten; opt_clean; write_verilog -noattr $dir/${top}_gates.v" \
      >/dev/null

    # the RTL file list with the unit's file replaced
    while read -r line; do
      if [[ $line == '-f rtl/cm_l2.f' ]]; then
        grep -v "^rtl/$top.sv\$" rtl/cm_l2.f
        echo "dv/gates/$top.sv"
        echo "$dir/${top}_gates.v"
      else
        echo "$line"
      fi
    done <dv/tb/tb.f >"$dir/tb.f"

    # shellcheck disable=SC2086
    scripts/sim.sh slot verilator --cc --exe --main --timing --assert -Wno-fatal --x-initial unique \
      --x-assign unique -f "$dir/tb.f" --top-module "$tb_top" -Mdir "$dir/obj" $options \
      >"$dir/build.log" 2>&1 || { tail -20 "$dir/build.log"; exit 1; }
    make -s -C "$dir/obj" -f "V$tb_top.mk" -j "$jobs" "V$tb_top" >>"$dir/build.log" 2>&1 ||
      { tail -20 "$dir/build.log"; exit 1; }

    status=0
    # shellcheck disable=SC2086
    "$dir/obj/V$tb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
      $run_options >"$dir/run.$seed.log" 2>&1 || status=$?
    tail -5 "$dir/run.$seed.log"
    if passed $status "$dir/run.$seed.log"; then
      echo "PASS gates $unit $name seed $seed"
    else
      echo "FAIL gates $unit $name seed $seed (log $dir/run.$seed.log)"
      exit 1
    fi
    ;;

  reset)
    [[ $# -eq 3 ]] || usage
    unit=$2 netlist=$3
    bench=dv/gates/tb_gates_reset_$unit.sv
    [[ -f $bench ]] || { echo "error: no reset testbench $bench"; exit 1; }
    [[ -f $netlist ]] || { echo "error: no netlist $netlist"; exit 1; }
    dir=$gates_dir/$unit.reset
    mkdir -p "$dir"
    rm -f "$dir/sim.vvp"

    # The cell models use specify constructs that Icarus does not support and skips with a
    # warning, so those warnings are dropped from the log.
    iverilog -g2012 -o "$dir/sim.vvp" -s "tb_gates_reset_$unit" "$platform"/verilog/stdcell/*RVT*.v \
      "$platform/verilog/stdcell/empty.v" "$netlist" "$bench" 2>&1 |
      grep -v 'sorry: ifnone with an edge-sensitive path' >"$dir/build.log" || true
    [[ -f $dir/sim.vvp ]] || { cat "$dir/build.log"; exit 1; }
    status=0
    vvp -n "$dir/sim.vvp" >"$dir/run.log" 2>&1 || status=$?
    tail -5 "$dir/run.log"
    if passed $status "$dir/run.log"; then
      echo "PASS gates reset $unit"
    else
      echo "FAIL gates reset $unit (log $dir/run.log)"
      exit 1
    fi
    ;;

  *)
    usage
    ;;
esac
