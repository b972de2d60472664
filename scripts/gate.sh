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

# Both simulators run one flat netlist of Yosys's simple gates and flops,
# which Yosys builds from the synthesized netlist and the functions in the
# platform's liberty files. The RAM macros stay as instances of the models in
# syn/models. Icarus did not finish compiling the hierarchical netlist with
# the platform's cell models.
echo "gate: $netlist"
echo "gate: flattened by Yosys, ASAP7 cells replaced by their liberty functions, into $gates"
{
  for lib in $libs; do
    case $(basename "$lib") in
      fake*) echo "read_liberty -lib $lib" ;;
      *) echo "read_liberty -ignore_miss_func $lib" ;;
    esac
  done
  echo "read_verilog $netlist"
  echo "hierarchy -check -top ocn_top"
  echo "setattr -mod -unset keep_hierarchy"
  echo "flatten -noscopeinfo"
  echo "opt_clean"
  echo "tee -o $work/gates_stat.txt stat"
  echo "write_verilog -noattr $gates.tmp"
} >"$work/gates.ys"
rm -f "$gates"
yosys -q -l "$work/gates.log" "$work/gates.ys" >/dev/null 2>&1 || {
  echo "FAIL gate: Yosys did not write the flat netlist, see $work/gates.log"
  exit 1
}

# a cell that is neither a simple gate, a flop nor a RAM macro has no model
others=$(awk '$1 ~ /^[0-9]+$/ && NF == 2 && ($2 ~ /^\$/ || $2 ~ /_ASAP7_/) &&
  $2 !~ /^\$_(NOT|AND|OR|XOR|MUX|DFF_P)_$/ {print $2}' "$work/gates_stat.txt")
if [ -n "$others" ]; then
  echo "FAIL gate: cells without a model in the flat netlist: $others"
  exit 1
fi
awk '$1 ~ /^[0-9]+$/ && NF == 2 && ($2 ~ /^\$/ || $2 ~ /^fake/ || $2 == "cells") {printf "gate: %s %s\n", $1, $2}' \
  "$work/gates_stat.txt" | sort -u

# the testbench sets these parameters, which the netlist no longer has
awk '!done && /^module ocn_top\(/ {head = 1}
  {print}
  head && /\);$/ {print "  parameter SGL_EN = 1;\n  parameter PI_EN = 1;\n  parameter VIRT_EN = 1;"; head = 0; done = 1}' \
  "$gates.tmp" >"$gates" && rm -f "$gates.tmp"
models=(syn/models/*.sv)

# Icarus from unknown state: every flop and RAM word starts as X
iverilog -g2012 -o "$work/reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.sv "$gates" "${models[@]}" \
  >"$work/reset_build.log" 2>&1 &&
  vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1
if grep -qx 'TEST PASSED' "$work/reset.log"; then
  echo "PASS gate reset from unknown state (Icarus, flat netlist)"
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
  echo "PASS gate $test (Verilator, flat netlist against the reference model)"
else
  echo "FAIL gate $test, see $work/$test.log"
  status=1
fi
exit "$status"
