#!/bin/bash
# usage: scripts/gate.sh [test]
# Runs the synthesized netlist of the reduced build, from make synth
# OCN_LIST=rtl/ocn_small.f: the reset from unknown state in Icarus, and the
# top-level test (top_prp_page unless named) in Verilator against the
# reference model. GATE_NETLIST overrides the netlist.
set -u
root=$(pwd)
test=${1:-top_prp_page}
list=${OCN_LIST:-rtl/ocn_small.f}
build=$(realpath -m "${BUILD:-build}")
work=$build/gate
netlist=${GATE_NETLIST:-$build/synth/$(basename "$list" .f)/ocn_top/results/asap7/ocn_top/base/1_2_yosys.v}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$work"
status=0

if [ ! -f "$netlist" ]; then
  echo "FAIL gate: no netlist $netlist (run make synth OCN_LIST=$list first)"
  exit 1
fi
defines=$(grep '^+define+' "$list")

# the platform's combinational cells, with flop models in place of its
# sequential cells
models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v "$cells/dff.v" dv/gate/asap7_dffhq.v
  "$cells/empty.v" syn/models/*.sv)

# Icarus from unknown state, without timing checks, which need more memory
# than the machine has at this size
iverilog -g2012 -gno-specify -o "$work/reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.sv "$netlist" \
  "${models[@]}" >"$work/reset_build.log" 2>&1 &&
  vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1
if grep -qx 'TEST PASSED' "$work/reset.log"; then
  echo "PASS gate reset from unknown state (Icarus)"
else
  echo "FAIL gate reset from unknown state, see $work/reset.log and $work/reset_build.log"
  grep -m 20 'after reset\|TEST FAILED\|error' "$work/reset.log" "$work/reset_build.log"
  status=1
fi

# Verilator with the testbench and the reference model
runtime=$build/test/runtime
bash scripts/run_test.sh --build-runtime || {
  echo "FAIL gate: Verilator run-time library did not build"
  exit 1
}
verilator --cc --exe --build --build-jobs "${JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" -LDFLAGS "$runtime/libverilated.a" \
  --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --prefix Vtb \
  -CFLAGS -DVL_TIME_CONTEXT $defines rtl/pkg/ocn_pkg.sv dv/tb/tb_main.cpp "$netlist" "${models[@]}" \
  -f dv/tb/tb.f --top-module tb_ocn -Mdir "$work/obj" -o tb >"$work/build.log" 2>&1 || {
  echo "FAIL gate: the netlist testbench did not build, see $work/build.log"
  exit 1
}
timeout "${TEST_TIMEOUT:-3600}" "$work/obj/tb" +verilator+rand+reset+2 +verilator+seed+1 "+TEST=$test" \
  >"$work/$test.log" 2>&1
if grep -qx 'TEST PASSED' "$work/$test.log"; then
  echo "PASS gate $test (Verilator, netlist against the reference model)"
else
  echo "FAIL gate $test, see $work/$test.log"
  status=1
fi
exit "$status"
