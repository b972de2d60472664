#!/bin/bash
# usage: scripts/run_test.sh NAME | --build-top | --build-lean
# BUILD/test/NAME/result gets one of pass, check, assertion, build, timeout or
# crash, then the reason. A top-level NAME of the form lean/TEST runs TEST on
# the build with SGL, PI and virtualization left out.
set -u
build=$(realpath -m "${BUILD:-build}")/test
seed=${SEED:-1}
flags=(--binary --assert --timing -Wall -Wno-fatal --x-assign unique --x-initial unique
  --build-jobs 1 rtl/lint_waivers.vlt -f rtl/ocn.f)
coverage=()
if [ -n "${COVERAGE:-}" ]; then
  flags+=(--coverage-line --coverage-user)
fi
# the top-level testbench is one large build, so it takes every core
top_jobs=${JOBS:-$(nproc)}

if [ "$1" = --build-top ] || [ "$1" = --build-lean ]; then
  top=top
  # rtl/ocn_lean.f sets the parameters and reads rtl/ocn.f itself
  [ "$1" = --build-lean ] && top=lean && flags=("${flags[@]/#rtl\/ocn.f/rtl/ocn_lean.f}")
  mkdir -p "$build/$top"
  verilator "${flags[@]}" --build-jobs "$top_jobs" -f dv/tb/tb.f --top-module "${TOP_TB:-tb_ocn}" \
    -Mdir "$build/$top/obj" -o tb >"$build/$top/build.log" 2>&1
  exit
fi

name=$1
out=$build/$name
mkdir -p "$out"
rm -f "$out/result" "$out/run.log" "$out/coverage.dat"
[ -n "${COVERAGE:-}" ] && coverage=("+verilator+coverage+file+$out/coverage.dat")

finish() {
  echo "$1" >"$out/result"
  if [ "${1%% *}" = pass ]; then
    echo "PASS $name"
  else
    echo "FAIL $name: $1"
  fi
  exit 0
}

# unit tests build their own binary, top-level tests share one
if [ -f "dv/unit/$name/tb.f" ]; then
  verilator "${flags[@]}" -f "dv/unit/$name/tb.f" --top-module "tb_$name" \
    -Mdir "$out/obj" -o tb >"$out/build.log" 2>&1 || finish "build error, see $out/build.log"
  binary=$out/obj/tb
  plusargs=()
else
  top=top
  [ "${name%%/*}" = lean ] && top=lean
  binary=$build/$top/obj/tb
  plusargs=("+TEST=${name#lean/}")
  [ -x "$binary" ] || finish "build error, see $build/$top/build.log"
fi

timeout "${TEST_TIMEOUT:-600}" "$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  "${plusargs[@]}" "${coverage[@]}" >"$out/run.log" 2>&1
status=$?

if [ $status -eq 0 ] && grep -qx 'TEST PASSED' "$out/run.log"; then
  finish pass
elif grep -q '^TEST FAILED' "$out/run.log"; then
  finish "check $(grep -m1 '^TEST FAILED' "$out/run.log")"
elif grep -q 'Assertion failed' "$out/run.log"; then
  finish "assertion $(grep -m1 'Assertion failed' "$out/run.log")"
elif [ $status -eq 124 ]; then
  finish "timeout after ${TEST_TIMEOUT:-600} s"
else
  finish "crash, exit $status without TEST PASSED, see $out/run.log"
fi
