#!/bin/bash
# usage: scripts/pnr.sh [layout]
# Without a layout, every layout of syn/pnr_units.txt runs, PNR_JOBS at a time
# (1 unless set), and the run fails when any of them fails or leaves no
# result. A layout is a name of that list, or any module, which is then laid
# out with its default parameters. OCN_LIST names the build (rtl/ocn_small.f
# unless set).
set -u
root=$(pwd)
list=${OCN_LIST:-rtl/ocn_small.f}
units=$root/syn/pnr_units.txt
build=$(realpath -m "${BUILD:-build}")/pnr
export TMPDIR=/tmp

entries() {
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e '/^-/d' "$units"
}

# all layouts of the list
if [ $# -eq 0 ]; then
  mkdir -p "$build"
  names=$(entries | awk '{print $1}')
  [ -n "$names" ] || {
    echo "FAIL pnr: no layouts in $units"
    exit 1
  }
  echo "layouts of $list, ${PNR_JOBS:-1} at a time: $(echo $names)"
  for name in $names; do
    rm -f "$build/$name/result"
  done
  printf '%s\n' $names | xargs -P "${PNR_JOBS:-1}" -I{} sh -c \
    'bash scripts/pnr.sh {} >"$0/{}.out" 2>&1; tail -n 1 "$0/{}.out"' "$build"
  passed=0
  failed=0

  # every unit of ocn_top is laid out, or listed with the reason it is not
  for unit in $(awk '$1 ~ /^ocn_/ && ($2 == "#(" || $2 ~ /^u_/) {print $1}' rtl/top/ocn_top.sv); do
    reason=$(awk -v unit="$unit" '$1 == "-" && $2 == unit {$1 = $2 = ""; print substr($0, 3)}' "$units")
    if [ -n "$reason" ]; then
      echo "FAIL pnr $unit: not laid out, $reason"
      failed=$((failed + 1))
    elif ! entries | awk -v unit="$unit" '$2 == unit {found = 1} END {exit !found}'; then
      echo "FAIL pnr $unit: neither laid out nor listed in $units"
      failed=$((failed + 1))
    fi
  done

  for name in $names; do
    if [ "$(head -n 1 "$build/$name/result" 2>/dev/null)" = pass ]; then
      passed=$((passed + 1))
    else
      echo "FAIL pnr $name, see $build/$name.out"
      failed=$((failed + 1))
    fi
  done
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

# one layout
name=$1
read -r _ top params <<<"$(entries | awk -v name="$name" '$1 == name')"
[ -n "${top:-}" ] || top=$name
work=$build/$name
top_params=""
for param in ${params:-}; do
  top_params="$top_params ${param%%=*} ${param#*=}"
done
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-4}" OCN_TOP="$top" OCN_LIST="$list" VERILOG_TOP_PARAMS="$top_params"
  PRE_CTS_TCL="$root/syn/pnr_repair.tcl" PRE_GLOBAL_ROUTE_TCL="$root/syn/pnr_repair.tcl"
  POST_FINAL_REPORT_TCL="$root/syn/pnr_report.tcl")
mkdir -p "$work"
cd "$work" || exit 1
echo fail >"$work/result"

echo "layout $name of $top${params:+ ($params)} from $list, log: $work/flow.log"
if ! "${flow[@]}" >"$work/flow.log" 2>&1; then
  tail -n 30 "$work/flow.log"
  echo "FAIL pnr $name: the flow stopped, see $work/flow.log"
  exit 1
fi

reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
status=0
fail() {
  echo "FAIL pnr $name: $1"
  status=1
}

# routing
signoff=$reports/6_ocn_signoff.rpt
nets=$(sed -n 's/^signal nets \([0-9]*\) unrouted \([0-9]*\)$/\1 \2/p' "$signoff" 2>/dev/null)
if [ -z "$nets" ]; then
  fail "no net count in $signoff"
else
  read -r total unrouted <<<"$nets"
  echo "signal nets $total, unrouted $unrouted"
  [ "$unrouted" -eq 0 ] || fail "$unrouted nets not routed"
fi

drc=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" 2>/dev/null | tail -n 1 | grep -o '[0-9]*$')
if [ -z "$drc" ] || [ ! -f "$reports/5_route_drc.rpt" ]; then
  fail "no router violation count in $logs/5_2_route.log or no $reports/5_route_drc.rpt"
else
  listed=$(grep -c 'violation type' "$reports/5_route_drc.rpt")
  echo "router DRC violations $drc ($listed in 5_route_drc.rpt)"
  [ "$drc" -eq 0 ] && [ "$listed" -eq 0 ] || fail "router DRC violations"
fi

# slack per corner
for corner in WC BC; do
  for check in setup hold; do
    slack=$(sed -n "s/^corner $corner worst $check slack \([-0-9.]*\) ps$/\1/p" "$signoff" 2>/dev/null)
    if [ -z "$slack" ]; then
      fail "no $check slack for corner $corner in $signoff"
      continue
    fi
    echo "corner $corner worst $check slack $slack ps"
    awk -v slack="$slack" 'BEGIN { exit !(slack >= 0) }' || fail "negative $check slack at corner $corner"
  done
done

[ "$status" -eq 0 ] || exit 1
echo pass >"$work/result"
echo "PASS pnr $name"
