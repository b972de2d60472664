#!/bin/bash
# usage: scripts/gate.sh [unit...]
# Starts the synthesized netlist of each unit of the reduced build from
# unknown state in Icarus and checks that its valid and ready outputs are low
# in reset and known after it. Each netlist comes from make synth TOP=<unit>
# OCN_LIST=rtl/ocn_small.f. These are unit netlists: the whole reduced build
# did not compile in Icarus within the memory of the machine.
set -u
root=$(pwd)
list=${OCN_LIST:-rtl/ocn_small.f}
units=("$@")
[ ${#units[@]} -gt 0 ] || units=(ocn_rst_err ocn_be_if ocn_buf_axi ocn_host_wr ocn_fetch_arb ocn_sqe_fetch ocn_intr ocn_fw_if)
build=$(realpath -m "${BUILD:-build}")
work=$build/gate
mkdir -p "$work"

libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" --no-print-directory \
  print-LIB_FILES | sed -n 's/^LIB_FILES[:=] *//p')
[ -n "$libs" ] || {
  echo "FAIL gate: the flow gave no liberty files"
  echo "0 passed, ${#units[@]} failed"
  exit 1
}

# Icarus runs the netlists with models of the platform's cells that Yosys
# writes from the functions in their liberty files, because it did not finish
# compiling with the platform's own cell models. The RAM macros use the
# models in syn/models.
cells=$work/asap7_cells.v
for lib in $libs; do
  case $(basename "$lib") in
    fake*) ;;
    *) echo "read_liberty -ignore_miss_func $lib" ;;
  esac
done >"$work/cells.ys"
echo "write_verilog -noattr $cells" >>"$work/cells.ys"
yosys -q -l "$work/cells.log" "$work/cells.ys" >/dev/null 2>&1 || {
  echo "FAIL gate: Yosys did not write the cell models, see $work/cells.log"
  echo "0 passed, ${#units[@]} failed"
  exit 1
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
      if ($1 == "input" && name ~ /valid$/) print "  wire " range name " = '\''0;"
      else if ($1 == "input" && name ~ /ready$/) print "  wire " range name " = {" width "{i_ready}};"
      else if ($1 == "input") print "  logic " range name ";"
      else {
        print "  wire " range name ";"
        if (name ~ /(valid|ready)$/) controls[++checked] = name
      }
      ports[++count] = name
    }
    END {
      if (!found) exit 1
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
        print "    if ((i_hold && " name " !== '\''0) || (i_check && (^" name ") === 1'\''bx)) begin"
        print "      if (o_unknown < 20) $display(\"%0t: " name " is %b\", $time, " name ");"
        print "      o_unknown++;"
        print "    end"
      }
      print "  end"
    }
  ' "$2"
}

passed=0
failed=0
for unit in "${units[@]}"; do
  out=$work/$unit
  netlist=$build/synth/$(basename "$list" .f)/$unit/results/asap7/$unit/base/1_2_yosys.v
  mkdir -p "$out"
  if [ ! -f "$netlist" ]; then
    echo "FAIL gate $unit: no netlist $netlist (run make synth TOP=$unit OCN_LIST=$list first)"
    failed=$((failed + 1))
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
    harness "$unit" "$netlist" || echo "module $unit not found in $netlist" >&2
    echo "endmodule"
  } >"$out/harness.sv" 2>"$out/harness.log"

  # every flop and RAM word starts as X
  if [ ! -s "$out/harness.log" ] &&
    iverilog -g2012 -o "$out/reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.sv "$out/harness.sv" \
      "$netlist" "$cells" syn/models/*.sv >"$out/build.log" 2>&1 &&
    timeout "${GATE_TIMEOUT:-1800}" vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1 &&
    grep -qx 'TEST PASSED' "$out/reset.log"; then
    echo "PASS gate $unit ($(grep -c '^      \.' "$out/harness.sv") ports," \
      "$(sed -n 's/^  localparam int CONTROLS = \([0-9]*\);/\1/p' "$out/harness.sv") valid and ready outputs)"
    passed=$((passed + 1))
  else
    echo "FAIL gate $unit, see $out"
    grep -h -m 10 'is [01xz]*$\|TEST FAILED\|rror' "$out/harness.log" "$out/build.log" "$out/reset.log" 2>/dev/null
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
