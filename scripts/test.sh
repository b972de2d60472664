#!/bin/bash
# usage: scripts/test.sh
set -u
build=$(realpath -m "${BUILD:-build}")/test
known=dv/known_issues.txt
export BUILD SEED TEST_TIMEOUT TOP_TB

names() {
  grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$1" 2>/dev/null | awk '{print $1}'
}

# unit tests by the size of their sources, which sets their build time
units=()
for list in dv/unit/*/tb.f; do
  [ -f "$list" ] || continue
  size=$(grep -v '^[-+]' "$list" | xargs cat 2>/dev/null | wc -c)
  units+=("$size $(basename "$(dirname "$list")")")
done
mapfile -t units < <(printf '%s\n' "${units[@]}" | sort -nr | awk '{print $2}')
# top-level tests by their watchdog time, which follows their length, so the
# reduced and lean runs at the end of the list do not finish last
mapfile -t tops < <(grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' dv/tb/tests.list |
  awk '{print ($2 == "" ? "inf" : $2), NR, $1}' | sort -k1,1gr -k2,2n | awk '{print $3}')
tests=("${units[@]}" "${tops[@]}")

mkdir -p "$build"
touch "$build/start"
bash scripts/run_test.sh --build-runtime

# One queue of JOBS slots: the three top-level builds, the unit tests while
# they finish, then the top-level tests, which wait for their build.
builds=()
[ ${#tops[@]} -gt 0 ] && builds+=(--build-top)
for variant in small lean; do
  printf '%s\n' "${tops[@]}" | grep -q "^$variant/" && builds+=("--build-$variant")
done
printf '%s\n' "${builds[@]}" "${units[@]}" "${tops[@]}" | xargs -r -P "${JOBS:-2}" -I{} bash scripts/run_test.sh {}

# reference model on its own cases
out=$build/model_cases
mkdir -p "$out"
cases=(dv/cases/*.case)
if [ -f "${cases[0]}" ] && cc -std=c99 -O2 -Wall -o "$out/ocn_model_test" dv/model/*.c \
  >"$out/build.log" 2>&1 && "$out/ocn_model_test" "${cases[@]}" >"$out/run.log" 2>&1 &&
  grep -qx 'TEST PASSED' "$out/run.log"; then
  echo pass >"$out/result" && echo "PASS model_cases"
else
  echo "check, see $out" >"$out/result" && echo "FAIL model_cases: see $out"
fi
tests+=(model_cases)

# summary
passed=0
failed=0
listed_failing=()
listed_passing=()
for name in "${tests[@]}"; do
  result=$(cat "$build/$name/result" 2>/dev/null || echo missing)
  listed=0
  names "$known" | grep -qx "$name" && listed=1
  if [ "${result%% *}" = pass ]; then
    passed=$((passed + 1))
    [ $listed -eq 1 ] && listed_passing+=("$name")
  elif [ $listed -eq 1 ]; then
    listed_failing+=("$name")
  else
    failed=$((failed + 1))
  fi
done
echo "known issues: ${#listed_failing[@]} failing as listed${listed_failing[*]:+: ${listed_failing[*]}}"
if [ ${#listed_passing[@]} -gt 0 ]; then
  echo "listed as known issues but passed: ${listed_passing[*]}"
fi
# processor time of the builds and runs that this call made
for kind in build run; do
  find "$build" -name "$kind.time" -newer "$build/start" -exec cat {} + |
    awk -v kind="$kind" '{cpu += $4 + $7; count++} END {printf "%s processor time: %d s in %d %ss\n", kind, cpu, count, kind}'
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
