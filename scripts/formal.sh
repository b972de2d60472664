#!/bin/bash
# usage: scripts/formal.sh [NAME...]
# Runs dv/formal/NAME.sby, or every proof there (not those under open/, which
# have not closed), each in BUILD/formal/NAME
# under FORMAL_TIMEOUT seconds. Only a PASS from sby counts. A mode bmc proof
# passes as bounded to its depth, a mode prove proof must close unbounded, and
# a mode cover run must reach every cover statement.
set -u
build=$(realpath -m "${BUILD:-build}")/formal
limit=${FORMAL_TIMEOUT:-600}
jobs=${JOBS:-2}
export TMPDIR=${TMPDIR:-/tmp}

command -v sby >/dev/null && command -v yosys >/dev/null || {
  echo "FAIL formal: sby or yosys not found"
  echo "0 passed, 1 failed"
  exit 1
}

if [ $# -gt 0 ]; then
  proofs=("$@")
else
  proofs=()
  for file in dv/formal/*.sby; do
    [ -f "$file" ] && proofs+=("$(basename "$file" .sby)")
  done
fi
[ ${#proofs[@]} -gt 0 ] || {
  echo "FAIL formal: no proofs in dv/formal"
  echo "0 passed, 1 failed"
  exit 1
}

run_one() {
  local name=$1 dir=$build/$1 sby_file=dv/formal/$1.sby start rc status
  rm -rf "$dir" "$build/$name.result"
  mkdir -p "$(dirname "$dir")"
  start=$(date +%s)
  if [ ! -f "$sby_file" ]; then
    echo "error, no $sby_file" >"$build/$name.result"
    return
  fi
  timeout "$limit" sby -f -d "$dir" "$sby_file" >"$build/$name.log" 2>&1
  rc=$?
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  [ $rc -eq 124 ] && status=TIMEOUT
  echo "${status:-ERROR} $(($(date +%s) - start))" >"$build/$name.result"
}
export -f run_one
export build limit

printf '%s\n' "${proofs[@]}" | xargs -r -P "$jobs" -I{} bash -c 'run_one {}'

# summary
passed=0
failed=0
for name in "${proofs[@]}"; do
  read -r status seconds _ <"$build/$name.result" 2>/dev/null || status=ERROR
  mode=$(awk '$1 == "mode" {print $2; exit}' "dv/formal/$name.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2; exit}' "dv/formal/$name.sby" 2>/dev/null)
  kind=unbounded
  [ "$mode" = bmc ] && kind="bounded, depth ${depth:-20}"
  [ "$mode" = cover ] && kind="every cover reached within ${depth:-20} steps"
  if [ "$status" = PASS ] && [ "$mode" = prove -o "$mode" = bmc -o "$mode" = cover ]; then
    passed=$((passed + 1))
    echo "PASS $name ($kind, ${seconds}s)"
  else
    failed=$((failed + 1))
    echo "FAIL $name: ${status:-ERROR} after ${seconds:-?}s, see $build/$name.log"
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
