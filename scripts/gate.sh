#!/bin/bash
# usage: scripts/gate.sh [unit...]
# Runs the synthesized netlists of the units of the reduced build, each from
# make synth TOP=<unit> OCN_LIST=rtl/ocn_small.f. Each netlist is started
# from unknown state in Icarus, then the reduced build runs the top-level
# test GATE_TEST (top_enable unless set) in Verilator with the netlists of
# GATE_NETLISTS (these units unless set) in place of their RTL, against the
# reference model.
set -u
root=$(pwd)
list=${OCN_LIST:-rtl/ocn_small.f}
units=("$@")
[ ${#units[@]} -gt 0 ] ||
  units=($(awk '$1 ~ /^ocn_/ && ($2 == "#(" || $2 ~ /^u_/) {print $1}' rtl/top/ocn_top.sv))
netlists=(${GATE_NETLISTS:-${units[@]}})
test=${GATE_TEST:-top_enable}
build=$(realpath -m "${BUILD:-build}")
work=$build/gate
mkdir -p "$work"

netlist() {
  echo "$build/synth/$(basename "$list" .f)/$1/results/asap7/$1/base/1_2_yosys.v"
}

passed=0
failed=0
report() {
  if [ "$1" = pass ]; then
    echo "PASS gate $2"
    passed=$((passed + 1))
  else
    echo "FAIL gate $2"
    failed=$((failed + 1))
  fi
}
finish() {
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
  exit
}

libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" --no-print-directory \
  print-LIB_FILES | sed -n 's/^LIB_FILES[:=] *//p')
[ -n "$libs" ] || {
  report fail "cells: the flow gave no liberty files"
  finish
}

# Both simulators run the netlists with models of the platform's cells that
# Yosys writes from the functions in their liberty files, because Icarus did
# not finish compiling with the platform's own cell models. The RAM macros
# use the models in syn/models.
cells=$work/asap7_cells.v
for lib in $libs; do
  case $(basename "$lib") in
    fake*) ;;
    *) echo "read_liberty -ignore_miss_func $lib" ;;
  esac
done >"$work/cells.ys"
echo "write_verilog -noattr $cells" >>"$work/cells.ys"
yosys -q -l "$work/cells.log" "$work/cells.ys" >/dev/null 2>&1 || {
  report fail "cells: Yosys did not write the cell models, see $work/cells.log"
  finish
}

# harness from the ports of the unit's module
harness() {
  awk -v top="$1" '
    $1 == "module" && index($2, top "(") == 1 {found = 1; next}
    !found {next}
    $1 == "endmodule" {exit}
    $1 != "input" && $1 != "output" {next}
    {
      sub(/;$/, "", $NF)
      name = $NF
      range = NF == 3 ? $2 " " : ""
      width = 1
      if (NF == 3) {
        split(substr($2, 2, length($2) - 2), bounds, ":")
        width = bounds[1] - bounds[2] + 1
      }
      if (name == "i_clk" || name == "i_rst_n") {
        ports[++count] = name
        next
      }
      stem = substr(name, 3)
      if (sub(/_?valid$/, "", stem) && stem != "") stems[stem] = 1
      if ($1 == "input" && name ~ /valid$/) print "  wire " range name " = '\''0;"
      else if ($1 == "input" && name ~ /ready$/) print "  wire " range name " = {" width "{i_ready}};"
      else if ($1 == "input") print "  logic " range name ";"
      else {
        print "  wire " range name ";"
        outputs[++written] = name
      }
      ports[++count] = name
    }
    END {
      if (!found) exit 1
      for (i = 1; i <= written; i++) {
        name = outputs[i]
        payload = 0
        for (stem in stems) payload = payload || index(substr(name, 3), stem) == 1
        if (name ~ /(valid|ready)$/) handshake[name] = 1
        else if (payload) continue
        controls[++checked] = name
      }
      print "  localparam int CONTROLS = " checked + 0 ";"
      print ""
      print "  " top " u_dut ("
      for (i = 1; i <= count; i++) print "      ." ports[i] "(" ports[i] ")" (i < count ? "," : "")
      print "  );"
      print ""
      print "  initial o_unknown = 0;"
      print "  always @(negedge i_clk) begin"
      for (i = 1; i <= checked; i++) {
        name = controls[i]
        hold = (name in handshake) ? "i_hold && " name " !== '\''0" : "1'\''b0"
        print "    if ((" hold ") || (i_check && (^" name ") === 1'\''bx)) begin"
        print "      if (o_unknown < 20) $display(\"%0t: " name " is %b\", $time, " name ");"
        print "      o_unknown++;"
        print "    end"
      }
      print "  end"
    }
  ' "$2"
}

# reset check of each netlist in Icarus
for unit in "${units[@]}"; do
  out=$work/$unit
  mkdir -p "$out"
  if [ ! -f "$(netlist "$unit")" ]; then
    report fail "$unit: no netlist $(netlist "$unit") (run make synth TOP=$unit OCN_LIST=$list first)"
    continue
  fi

  {
    echo "module tb_gate_harness ("
    echo "    input logic i_clk,"
    echo "    input logic i_rst_n,"
    echo "    input logic i_ready,"
    echo "    input logic i_hold,"
    echo "    input logic i_check,"
    echo "    output int o_unknown"
    echo ");"
    harness "$unit" "$(netlist "$unit")" || echo "module $unit not found in $(netlist "$unit")" >&2
    echo "endmodule"
  } >"$out/harness.sv" 2>"$out/harness.log"

  # every flop and RAM word starts as X
  if [ ! -s "$out/harness.log" ] &&
    timeout "${GATE_TIMEOUT:-1800}" iverilog -g2012 -o "$out/reset.vvp" -s tb_gate_reset \
      dv/gate/tb_gate_reset.sv "$out/harness.sv" "$(netlist "$unit")" "$cells" syn/models/*.sv \
      >"$out/build.log" 2>&1 &&
    timeout "${GATE_TIMEOUT:-1800}" vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1 &&
    grep -qx 'TEST PASSED' "$out/reset.log"; then
    report pass "$unit: $(grep -c '^      \.' "$out/harness.sv") ports, $(sed -n \
      's/^  localparam int CONTROLS = \([0-9]*\);/\1/p' "$out/harness.sv") control outputs known"
  else
    report fail "$unit, see $out"
    grep -h -m 10 'is [01xz]*$\|TEST FAILED\|rror' "$out/harness.log" "$out/build.log" "$out/reset.log" 2>/dev/null
  fi
done

# top-level test on the reduced build with the netlists in place of their RTL
top=$work/top/test/small
mkdir -p "$top"
: >"$top/netlists.v"
for unit in "${netlists[@]}"; do
  [ -f "$(netlist "$unit")" ] || {
    report fail "small/$test: no netlist of $unit"
    finish
  }

  # parameters that ocn_top sets, which the netlist no longer has
  awk -v unit="$unit" -v parameters="$(awk -v unit="$unit" '
    $1 == unit && $2 == "#(" {inside = 1; next}
    inside && /^ *\) u_/ {inside = 0}
    inside && match($0, /\.[A-Z_0-9]+/) {printf "  parameter %s = 0;\\n", substr($0, RSTART + 1, RLENGTH - 1)}
  ' rtl/top/ocn_top.sv)" '
    {print}
    !done && $1 == "module" && index($2, unit "(") == 1 {head = 1}
    head && /\);$/ {printf "%s", parameters; head = 0; done = 1}
  ' "$(netlist "$unit")" >>"$top/netlists.v"
done

# The testbench's checks bound inside the units read RTL signals that the
# netlists do not have, so only those bound to ocn_top itself are kept.
{
  grep '^+define+' "$list"
  grep -v -e '^[-+]' -e '^[[:space:]]*$' rtl/ocn.f | grep -v -F "$(printf '/%s.sv\n' "${netlists[@]}")"
  for file in $(grep -v '^+' dv/tb/tb.f); do
    grep -qP '^bind (?!ocn_top )|\bu_\w+\.\w' "$file" || echo "$file"
  done
} >"$top/top.f"

free=$(awk '$1 == "MemAvailable:" {print int($2 / 1048576)}' /proc/meminfo)
echo "building small/$test with ${#netlists[@]} unit netlists, ${free} GB available, log $top/build.log"
if COVERAGE=0 bash scripts/run_test.sh --build-runtime &&
  verilator --cc --exe --build --build-jobs "${JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
    -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" -LDFLAGS "$build/test/runtime/libverilated.a" \
    --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --prefix Vtb \
    -CFLAGS -DVL_TIME_CONTEXT +incdir+dv/tb dv/tb/tb_main.cpp rtl/lint_waivers.vlt -f "$top/top.f" \
    "$top/netlists.v" "$cells" syn/models/*.sv --top-module tb_ocn -Mdir "$top/obj" -o tb \
    >"$top/build.log" 2>&1; then
  BUILD=$work/top COVERAGE=0 bash scripts/run_test.sh "small/$test" >/dev/null
  result=$(cat "$top/$test/result" 2>/dev/null)
  report "${result%% *}" "small/$test with the netlists of ${netlists[*]}: ${result:-no result}"
else
  report fail "small/$test: the netlist build failed, see $top/build.log"
fi
finish
