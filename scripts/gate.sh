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
gates=$work/ocn_top_gates.v
mkdir -p "$work"
status=0

if [ ! -f "$netlist" ]; then
  echo "FAIL gate: no netlist $netlist (run make synth OCN_LIST=$list first)"
  exit 1
fi
defines=$(grep '^+define+' "$list")
libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" --no-print-directory \
  print-LIB_FILES | sed -n 's/^LIB_FILES[:=] *//p')
[ -n "$libs" ] || {
  echo "FAIL gate: the flow gave no liberty files"
  exit 1
}

# Both simulators run the synthesized netlist with models of the platform's
# cells that Yosys writes from the functions in their liberty files, because
# Icarus did not finish compiling the netlist with the platform's own cell
# models. Flattening the netlist into Yosys's simple gates took more than
# 16 GB. The RAM macros use the models in syn/models.
cells=$work/asap7_cells.v
gates=$work/ocn_top_netlist.v
echo "gate: $netlist"
echo "gate: ASAP7 cells replaced by models written by Yosys from their liberty functions ($cells)"
for lib in $libs; do
  case $(basename "$lib") in
    fake*) ;;
    *) echo "read_liberty -ignore_miss_func $lib" ;;
  esac
done >"$work/cells.ys"
echo "write_verilog -noattr $cells" >>"$work/cells.ys"
yosys -q -l "$work/cells.log" "$work/cells.ys" >/dev/null 2>&1 || {
  echo "FAIL gate: Yosys did not write the cell models, see $work/cells.log"
  exit 1
}

# the testbench sets these parameters, which the netlist no longer has
awk '!done && /^module ocn_top[ (]/ {head = 1}
  {print}
  head && /\);$/ {print "  parameter SGL_EN = 1;\n  parameter PI_EN = 1;\n  parameter VIRT_EN = 1;"; head = 0; done = 1}' \
  "$netlist" >"$gates"
models=("$cells" syn/models/*.sv)

# Icarus from unknown state: every flop and RAM word starts as X
iverilog -g2012 -o "$work/reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.sv "$gates" "${models[@]}" \
  >"$work/reset_build.log" 2>&1 &&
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

# unoptimized C++, because the netlist compiles to far more code than the test runs
verilator --cc --exe --build --build-jobs "${JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
  -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" -LDFLAGS "$runtime/libverilated.a" \
  --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --prefix Vtb \
  -CFLAGS -DVL_TIME_CONTEXT $defines $(grep '_pkg\.sv$' rtl/ocn.f) dv/tb/tb_main.cpp "$gates" "${models[@]}" \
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
