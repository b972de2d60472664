#!/bin/bash
# usage: scripts/run_test.sh NAME | --build-top | --build-lean | --build-small | --build-runtime
# BUILD/test/NAME/result gets one of pass, check, assertion, build, timeout or
# crash, then the reason. A top-level NAME of the form lean/TEST runs TEST on
# the build with SGL, PI and virtualization left out, and small/TEST on the
# reduced sizes of rtl/ocn_small.f. SIM_LIMIT, or else the second column of
# dv/tb/tests.list, ends the run as failed at that simulated time. Builds
# count line, branch and cover points, and each run leaves
# BUILD/test/NAME/coverage.dat, unless COVERAGE is 0.
set -u
build=$(realpath -m "${BUILD:-build}")/test
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}

# the Verilator run-time library is compiled once and shared by every build
coverage_on=1
[ "${COVERAGE:-1}" = 0 ] && coverage_on=0
runtime=${RUNTIME:-$build/runtime}
[ $coverage_on = 1 ] && runtime=$runtime-coverage
runtime=$(realpath -m "$runtime")

options=(--timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique --prefix Vtb
  -CFLAGS -DVL_TIME_CONTEXT)
library=(verilated verilated_dpi verilated_threads verilated_timing verilated_random verilated_probdist)
coverage=()
if [ $coverage_on = 1 ]; then
  options+=(--coverage-line --coverage-user dv/tb/tb_coverage.vlt)
  library+=(verilated_cov verilated_covergroup)
fi

# Compiled objects are kept by ccache, so mutant copies, which differ from the
# clean tree in one line, recompile only the files that line changes.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
fi
TIMEFORMAT='%R s wall, %U s user, %S s system'

build_runtime() {
  mkdir -p "$runtime"
  (
    flock 9
    [ -f "$runtime/libverilated.a" ] && exit 0
    echo 'module tb_runtime; initial #1 $finish; endmodule' >"$runtime/tb_runtime.sv"
    verilator --cc "${options[@]}" "$runtime/tb_runtime.sv" -Mdir "$runtime/obj" \
      >"$runtime/build.log" 2>&1 || exit 1
    make -C "$runtime/obj" -f Vtb.mk -j "$jobs" VM_GLOBAL_FAST="${library[*]}" VM_GLOBAL_SLOW= \
      $(printf '%s.o ' "${library[@]}") >>"$runtime/build.log" 2>&1 &&
      (cd "$runtime/obj" && ar rcs ../libverilated.a $(printf '%s.o ' "${library[@]}"))
  ) 9>"$runtime.lock"
}

if [ "$1" = --build-runtime ]; then
  build_runtime
  exit
fi

# C++ at -O1 for the model, unoptimized for code run once
flags=(--cc --exe --build --build-jobs 1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
  -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" -LDFLAGS "$runtime/libverilated.a"
  "${options[@]}" dv/tb/tb_main.cpp rtl/lint_waivers.vlt -f rtl/ocn.f)

case $1 in
  --build-top | --build-lean | --build-small)
  top=${1#--build-}
  # rtl/ocn_lean.f and rtl/ocn_small.f set their parameters or sizes and read rtl/ocn.f
  [ "$top" != top ] && flags=("${flags[@]/#rtl\/ocn.f/rtl/ocn_$top.f}")
  mkdir -p "$build/$top"
  exec 9>"$build/$top.lock"
  flock 9
  build_runtime || {
    echo "Verilator run-time library did not build, see $runtime/build.log" >"$build/$top/build.log"
    exit 1
  }
  rm -f "$build/$top/obj/tb"
  { time verilator "${flags[@]}" --build-jobs "$jobs" --output-groups 8 -f dv/tb/tb.f \
    --top-module "${TOP_TB:-tb_ocn}" -Mdir "$build/$top/obj" -o tb >"$build/$top/build.log" 2>&1; } \
    2>"$build/$top/build.time"
  exit
  ;;
esac

name=$1
out=$build/$name
mkdir -p "$out"
rm -f "$out/result" "$out/run.log" "$out/run.time" "$out/coverage.dat"
[ $coverage_on = 1 ] && coverage=("+verilator+coverage+file+$out/coverage.dat")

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
  build_runtime || finish "build error, see $runtime/build.log"
  # Most unit benches run for under a second, so their C++ is not optimized,
  # which halves the build. A bench that runs longer sets OPT_FAST in its tb.f.
  layout=(--output-groups 2 -MAKEFLAGS "OPT_FAST=-O0")
  { time verilator "${flags[@]}" "${layout[@]}" -f "dv/unit/$name/tb.f" --top-module "tb_$name" \
    -Mdir "$out/obj" -o tb >"$out/build.log" 2>&1; } 2>"$out/build.time" ||
    finish "build error, see $out/build.log"
  binary=$out/obj/tb
  plusargs=()
else
  top=top
  case $name in
    lean/* | small/*) top=${name%%/*} ;;
  esac
  binary=$build/$top/obj/tb
  plusargs=("+TEST=${name#*/}")
  flock -s "$build/$top.lock" true
  [ -x "$binary" ] || finish "build error, see $build/$top/build.log"
fi

limit=${SIM_LIMIT:-$(awk -v name="$name" '$1 == name {print $2}' dv/tb/tests.list)}
[ -n "$limit" ] && plusargs+=("+SIM_LIMIT=$limit")

{ time timeout "${TEST_TIMEOUT:-1800}" "$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  "${plusargs[@]}" "${coverage[@]}" >"$out/run.log" 2>&1; } 2>"$out/run.time"
status=$?

if [ $status -eq 0 ] && grep -qx 'TEST PASSED' "$out/run.log"; then
  finish pass
elif grep -q '^TEST FAILED' "$out/run.log"; then
  finish "check $(grep -m1 '^TEST FAILED' "$out/run.log")"
elif grep -q 'Assertion failed' "$out/run.log"; then
  finish "assertion $(grep -m1 'Assertion failed' "$out/run.log")"
elif [ $status -eq 124 ]; then
  finish "timeout after ${TEST_TIMEOUT:-1800} s"
else
  finish "crash, exit $status without TEST PASSED, see $out/run.log"
fi
