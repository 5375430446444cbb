#!/usr/bin/env bash
# Gate-level checks of the synthesized 3D router, run after make synth.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${SR_BUILD_DIR:-$root/build}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
netlist=$root/build/flow/sr_router_3d/results/asap7/sr_router_3d/base/1_2_yosys.v
work=$build/gate
jobs=${SR_JOBS:-$(nproc)}
build_jobs=${SR_GATE_BUILD_JOBS:-3}
mkdir -p "$work"
passed=0
failed=0

if [ ! -s "$netlist" ]; then
  echo "FAIL  no netlist at $netlist (run make synth first)"
  echo "0 passed, 2 failed"
  exit 1
fi

# The netlist is renamed so that it can sit beside the RTL routers of the mesh
sed -E 's/^module sr_router_3d\b/module sr_router_3d_gate/' "$netlist" > "$work/sr_router_3d_gate.v"
if ! grep -q "^module sr_router_3d_gate" "$work/sr_router_3d_gate.v"; then
  echo "FAIL  no module sr_router_3d in $netlist"
  echo "0 passed, 2 failed"
  exit 1
fi

# RESET FROM X IN ICARUS
if iverilog -g2012 -o "$work/gate_reset.vvp" -s tb_gate_reset \
    "$root/dv/gate/tb_gate_reset.sv" "$work/sr_router_3d_gate.v" \
    "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" > "$work/gate_reset_build.log" 2>&1 &&
  vvp -n "$work/gate_reset.vvp" > "$work/gate_reset.log" 2>&1 &&
  grep -q "^TEST PASS" "$work/gate_reset.log"; then
  echo "PASS  gate_reset"
  passed=$((passed + 1))
else
  echo "FAIL  gate_reset: see $work/gate_reset.log"
  tail -5 "$work/gate_reset_build.log" "$work/gate_reset.log" 2>/dev/null
  failed=$((failed + 1))
fi

# IDLE-MESH LATENCY WITH THE NETLIST AT THE MEASURED INTERIOR NODE
# Verilator takes no UDP flops, so the flow's flop models and our own models
# of the two flop cells they lack replace the sequential cell library.
# The flat netlist becomes a few very long C++ functions, so they are split
# into small ones and compiled in parallel to keep gcc's time near linear.
mesh=$work/mesh3d
rm -rf "$mesh"
build_start=$(date +%s)
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --top-module tb_mesh -Mdir "$mesh" -o sim \
    --verilate-jobs "$jobs" --build-jobs "$build_jobs" -CFLAGS -O1 \
    --output-split 20000 --output-split-cfuncs 2000 \
    +define+SR_GATE_NODE=21 -GNumDims=3 -GRadix=4 --hierarchical \
    -f "$root/rtl/sr_router.f" "$root/rtl/sr_router_3d.sv" "$root/rtl/sr_router_4d.sv" \
    "$root/dv/model/sr_ref_pkg.sv" "$root/dv/tb/sr_tb_pkg.sv" "$root/dv/tb/sr_tb_link.sv" \
    "$root/dv/gate/tb_mesh_gate.vlt" "$root/dv/tb/tb_mesh.sv" "$root/dv/tb/sr_tb_stall.sv" \
    "$work/sr_router_3d_gate.v" "$cells/dff.v" "$root/dv/gate/sr_gate_flops.v" \
    "$cells"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_*.v > "$work/mesh3d_build.log" 2>&1 &&
  echo "mesh3d built in $(($(date +%s) - build_start)) s" &&
  (cd "$work" && "$mesh/sim" +test=gate_mesh_latency_3d +verilator+rand+reset+2 \
    +report_dir="$work" +scenario=latency +seed=11 +cycles=20000 +verilator+seed+11 \
    > "$work/gate_mesh_latency_3d.log" 2>&1) &&
  grep -q "^TEST PASS gate_mesh_latency_3d" "$work/gate_mesh_latency_3d.log" &&
  ! grep -q -E "TEST FAIL|%Error" "$work/gate_mesh_latency_3d.log"; then
  echo "PASS  gate_mesh_latency_3d"
  passed=$((passed + 1))
else
  echo "FAIL  gate_mesh_latency_3d: see $work/gate_mesh_latency_3d.log"
  tail -5 "$work/mesh3d_build.log" "$work/gate_mesh_latency_3d.log" 2>/dev/null
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
