#!/bin/bash
# usage: scripts/check.sh lint|elab FILE_LIST...
set -u
mode=$1
shift
build=$(realpath -m "${BUILD:-build}")/$mode
mkdir -p "$build"

# source files of a file list, following nested -f
sources() {
  local arg value
  while read -r arg value _; do
    case $arg in
      -f) sources "$value" ;;
      -* | +* | '#'* | //* | '') ;;
      *) echo "$arg" ;;
    esac
  done <"$1"
}

# ocn_top once it exists, until then every module of the list on its own
tops() {
  local files
  files=$(sources "$1")
  if grep -q '^module ocn_top\b' $files; then
    echo ocn_top
  else
    sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $files
  fi
}

lint() {
  local list=$1 name=$2 log=$3 top ok=0
  local tops_list vlist=$list
  tops_list=$(tops "$list")

  # Verilator refuses a -G that no top has, so the overrides wait for ocn_top
  if [ "$tops_list" != ocn_top ] && grep -q '^-G' "$list"; then
    vlist=$build/$name.f
    grep -v '^-G' "$list" >"$vlist"
    echo "$name: no ocn_top yet, parameter overrides left out for Verilator" >>"$log"
  fi

  for top in $tops_list; do
    verilator --lint-only -Wall rtl/lint_waivers.vlt -f "$vlist" --top-module "$top" >>"$log" 2>&1 || ok=1
  done
  slang -q -Werror -f "$list" $(printf -- '--top %s ' $tops_list) >>"$log" 2>&1 || ok=1
  return $ok
}

elab() {
  local list=$1 name=$2 log=$3 top ok=0
  for top in $(tops "$list"); do
    rm -f "$build/$name.$top.il"
    yosys -q -l "$log" -p "read_slang -D SYNTHESIS -f $list --top $top; \
      hierarchy -check -top $top; proc; flatten; \
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr; \
      check -assert; opt_clean; write_rtlil $build/$name.$top.il" >/dev/null 2>&1 || {
      ok=1
      continue
    }

    # read_slang ties undriven bits to x, so look for constant x drivers
    if grep -E "^  connect [^ ]+ .*[0-9]+'[01xz]*x" "$build/$name.$top.il" >>"$log" 2>&1; then
      echo "$name: undriven bits in $top (driven with x above)" >>"$log"
      ok=1
    fi
  done
  return $ok
}

# the lists are checked side by side, then reported in order
for list in "$@"; do
  name=$(basename "$list" .f)
  : >"$build/$name.log"
  ($mode "$list" "$name" "$build/$name.log" && echo pass || echo fail) >"$build/$name.status" &
done
wait

passed=0
failed=0
for list in "$@"; do
  name=$(basename "$list" .f)
  log=$build/$name.log
  if [ "$(cat "$build/$name.status")" = pass ]; then
    echo "PASS $mode $name"
    passed=$((passed + 1))
  else
    echo "FAIL $mode $name (log $log)"
    grep -E -A3 '%Warning|%Error|error:|warning:|ERROR|Warning|undriven' "$log" | head -60
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
