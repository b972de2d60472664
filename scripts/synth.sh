#!/bin/bash
# usage: scripts/synth.sh [module]
# OCN_LIST names the build (rtl/ocn.f unless set), and a build other than the
# default gets its own folder.
set -u
root=$(pwd)
top=${1:-ocn_top}
list=${OCN_LIST:-rtl/ocn.f}
work=$(realpath -m "${BUILD:-build}")/synth/$top
[ "$list" != rtl/ocn.f ] && work=$(realpath -m "${BUILD:-build}")/synth/$(basename "$list" .f)/$top
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-$(nproc)}" OCN_TOP="$top" OCN_LIST="$list")
export TMPDIR=/tmp
export OCN_RESET_UNTIMED=1
mkdir -p "$work"
cd "$work" || exit 1

echo "synthesis log: $work/synth.log"
if ! "${flow[@]}" synth >"$work/synth.log" 2>&1; then
  tail -n 30 "$work/synth.log"
  echo "FAIL synth: the flow stopped, see $work/synth.log"
  exit 1
fi

value() {
  "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1[:=] *//p"
}
results=$work/results/asap7/$top/base

# units are the instances in the top module of the elaborated design
if ! units=$(top=$top awk '$1 == "module" && $2 == "\\" ENVIRON["top"] {found = 1; next}
  found && $0 == "end" {exit}
  found && $1 == "cell" && $2 !~ /^\$/ {print substr($3, 2)}
  END {exit !found}' "$results/1_1_yosys_canonicalize.rtlil"); then
  echo "FAIL synth: module $top not found in $results/1_1_yosys_canonicalize.rtlil"
  exit 1
fi

OCN_TOP=$top OCN_UNITS="$units" OCN_LIBS=$(value LIB_FILES) OCN_LEFS="$(value TECH_LEF) $(value SC_LEF) $(value ADDITIONAL_LEFS)" \
  OCN_NETLIST=$results/1_2_yosys.v OCN_SDC=$root/syn/constraint.sdc OCN_REPORT=$work/timing.rpt \
  openroad -no_init -no_splash -exit "$root/syn/sta.tcl" 2>&1 | tee "$work/sta.log"
status=${PIPESTATUS[0]}
for line in '^cells ' '^area ' '^macros ' '^resized worst setup slack' '^worst setup slack'; do
  grep -q "$line" "$work/sta.log" || status=1
done
for unit in $units; do
  awk -v line="unit $unit " 'index($0, line) == 1 {found = 1} END {exit !found}' "$work/sta.log" || status=1
done
if [ "$status" -ne 0 ]; then
  echo "FAIL synth: timing report incomplete, see $work/sta.log"
  exit 1
fi

slack=$(sed -n 's/^resized worst setup slack \([-0-9.]*\) ps$/\1/p' "$work/sta.log")
failing=$(sed -n 's/^failing endpoints \([0-9]*\)$/\1/p' "$work/sta.log")
if [ -z "$slack" ] || [ -z "$failing" ]; then
  echo "FAIL synth: no resized slack or failing endpoint count in $work/sta.log"
  exit 1
fi
if ! awk -v slack="$slack" 'BEGIN { exit !(slack >= 0) }' || [ "$failing" -ne 0 ]; then
  echo "FAIL synth: negative setup slack, $failing failing endpoints, see $work/timing.rpt"
  exit 1
fi
echo "PASS synth $top"
