#!/usr/bin/env bash
# Runs the OpenROAD flow on one build top; usage: run_flow.sh synth|pnr [top]
set -euo pipefail
step=${1:?synth or pnr}
top=${2:-sr_router_3d}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/flow/$top
mkdir -p "$work"
export DESIGN_NAME=$top TMPDIR=/tmp NUM_CORES=$(nproc)
cd "$work"

case $step in
  synth)
    make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$work" synth
    netlist=$work/results/asap7/$top/base/1_2_yosys.v
    test -s "$netlist" || { echo "no netlist at $netlist"; exit 1; }
    grep -E "cells$|Chip area" "$work/reports/asap7/$top/base/synth_stat.txt" | head -2
    lib_dir=$flow_home/platforms/asap7/lib/NLDM
    libs() {
      echo $lib_dir/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_$1_nldm_211120.lib.gz \
        $lib_dir/asap7sc7p5t_INVBUF_RVT_$1_nldm_220122.lib.gz \
        $lib_dir/asap7sc7p5t_SEQ_RVT_$1_nldm_220123.lib
    }
    export SR_WC_LIBS="$(libs SS)" SR_BC_LIBS="$(libs FF)"
    SR_NETLIST=$netlist SR_SDC=$root/syn/constraint.sdc \
      sta -no_splash -exit "$root/syn/report_timing.tcl" > "$work/timing.txt" 2>&1
    sed -n '/^SUMMARY/,$p' "$work/timing.txt"
    grep -q "^worst slack" "$work/timing.txt" || { echo "timing report incomplete"; exit 1; }
    ;;
  pnr)
    echo "make pnr: layout is not set up for this design yet"
    exit 1
    ;;
  *)
    echo "unknown step $step"
    exit 1
    ;;
esac
