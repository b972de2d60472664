#!/bin/bash
# usage: scripts/pnr.sh [module]
# OCN_LIST names the build (rtl/ocn_small.f unless set).
set -u
root=$(pwd)
top=${1:-ocn_top}
list=${OCN_LIST:-rtl/ocn_small.f}
work=$(realpath -m "${BUILD:-build}")/pnr/$top
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-4}" OCN_TOP="$top" OCN_LIST="$list"
  PRE_CTS_TCL="$root/syn/pnr_repair.tcl" PRE_GLOBAL_ROUTE_TCL="$root/syn/pnr_repair.tcl"
  POST_FINAL_REPORT_TCL="$root/syn/pnr_report.tcl")
export TMPDIR=/tmp
mkdir -p "$work"
cd "$work" || exit 1

echo "layout of $top from $list, log: $work/flow.log"
if ! "${flow[@]}" >"$work/flow.log" 2>&1; then
  tail -n 30 "$work/flow.log"
  echo "FAIL pnr: the flow stopped, see $work/flow.log"
  exit 1
fi

reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
status=0
fail() {
  echo "FAIL pnr: $1"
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

[ "$status" -eq 0 ] && echo "PASS pnr $top"
exit "$status"
