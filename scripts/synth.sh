#!/bin/bash
# usage: scripts/synth.sh
set -u
root=$(pwd)
work=$(realpath -m "${BUILD:-build}")/synth
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$(nproc)")
export TMPDIR=/tmp
mkdir -p "$work"
cd "$work" || exit 1

echo "synthesis log: $work/synth.log"
if ! "${flow[@]}" synth >"$work/synth.log" 2>&1; then
  tail -n 30 "$work/synth.log"
  echo "FAIL synth: the flow stopped, see $work/synth.log"
  exit 1
fi

libs=$("${flow[@]}" --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES[:=] *//p')
results=$work/results/asap7/ocn_top/base
OCN_LIBS=$libs OCN_NETLIST=$results/1_2_yosys.v OCN_SDC=$root/syn/constraint.sdc \
  OCN_STAT=$work/reports/asap7/ocn_top/base/synth_stat.txt OCN_REPORT=$work/timing.rpt \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" 2>&1 | tee "$work/sta.log"
status=${PIPESTATUS[0]}
grep -q '^worst setup slack' "$work/sta.log" || status=1
[ "$status" -eq 0 ] || echo "FAIL synth: timing report incomplete, see $work/sta.log"
exit "$status"
