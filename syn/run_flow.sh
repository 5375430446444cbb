#!/usr/bin/env bash
# Runs the OpenROAD flow; usage: run_flow.sh synth [top] or run_flow.sh pnr "unit ..."
set -euo pipefail
step=${1:?synth or pnr}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp

case $step in
  synth)
    top=${2:-sr_router_3d}
    work=$root/build/flow/$top
    mkdir -p "$work"
    export DESIGN_NAME=$top NUM_CORES=${SR_SYNTH_CORES:-$(nproc)}
    cd "$work"

    # Yosys has died with signal 11 on the 4D build under the default 8 MB stack and
    # once under an unlimited one, which also moves the mmap layout, so take 16 GB
    ulimit -s 16777216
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
    # One layout per unit wrapper, each in its own folder under SR_PNR_DIR
    units=${2:?units to lay out}
    base=${SR_PNR_DIR:-$root/build/pnr}
    status=0
    for unit in $units; do
      unit_work=$base/$unit
      mkdir -p "$unit_work"
      start=$(date +%s)
      if (cd "$unit_work" && DESIGN_NAME=sr_pnr_$unit NUM_CORES=${SR_PNR_CORES:-2} \
          make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
          WORK_HOME="$unit_work" > "$unit_work/flow.log" 2>&1); then
        result=done
      else
        result=failed
        status=1
      fi
      echo "$unit $result $(( $(date +%s) - start )) s" | tee "$unit_work/run_time.txt"
    done
    exit $status
    ;;
  *)
    echo "unknown step $step"
    exit 1
    ;;
esac
