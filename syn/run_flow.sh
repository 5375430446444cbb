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
    netlist=$work/results/asap7/$top/base/1_synth.v
    test -s "$netlist" || { echo "no netlist at $netlist"; exit 1; }
    grep -A60 "Number of cells" "$work/reports/asap7/$top/base/synth_stat.txt" | head -5 || true
    SR_NETLIST=$netlist SR_SDC=$root/syn/constraint.sdc \
      SR_LIB_DIR=$work/objects/asap7/$top/base/lib \
      sta -no_splash -exit "$root/syn/report_timing.tcl" | tee "$work/timing.txt"
    grep -q "worst slack" "$work/timing.txt" || { echo "timing report incomplete"; exit 1; }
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
