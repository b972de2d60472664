#!/bin/bash
# usage: scripts/mutant_run.sh [--all] | --one ID
# MUTANT_TABLE names another table, such as the deliberate test bugs, for --one.
# A mutant is killed only when its test fails by a check, the watchdog or an
# assertion. A build error or a crash is no kill. The watchdog of a mutant run
# is twice the simulated time of its test's passing run on the clean tree.
set -u
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
build=$(realpath -m "${BUILD:-build}")/mutants
reference=$(realpath -m "${BUILD:-build}")/test
export SEED TEST_TIMEOUT
export RUNTIME=$reference/runtime
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}

names() {
  grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$1" 2>/dev/null | awk '{print $1}'
}

# unit of an RTL file: its folder under rtl/, or its module name when at the top
unit_of() {
  local path=${1#rtl/}
  case $path in
    */*) echo "${path%%/*}" ;;
    *) path=${path%.sv} && echo "${path#ocn_}" ;;
  esac
}

if [ "${1:-}" = --one ]; then
  id=$2
  IFS=$'\t' read -r _ file line _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  [ -n "$test" ] || exit 0
  end=$(sed -n 's/^sim: end at time \([0-9]*\)$/\1/p' "$reference/$test/run.log" 2>/dev/null)
  if [ "$(cat "$reference/$test/result" 2>/dev/null)" != pass ] || [ -z "$end" ]; then
    echo "noreference $id ($test does not pass on the clean tree, see $reference/$test)"
    echo noreference >"$dir/status"
    exit 0
  fi
  mkdir -p "$dir/tree"
  tar -c --exclude=./.git --exclude=./build . | tar -x -C "$dir/tree"

  # the line must still read as the table says
  awk -v n="$line" -v old="$old" -v new="$new" '
    NR == n {
      text = $0
      sub(/^[ ]+/, "", text)
      sub(/[ ]+$/, "", text)
      if (text != old) exit 1
      match($0, /^[ ]*/)
      $0 = substr($0, 1, RLENGTH) new
      found = 1
    }
    { print }
    END { exit !found }
  ' "$file" >"$dir/mutated" || {
    echo "FAIL $id: line $line of $file no longer reads as the table says"
    echo gone >"$dir/status"
    exit 0
  }
  cp "$dir/mutated" "$dir/tree/$file"

  # a top-level test needs the mutated top built first
  case $test in
    lean/*) target=--build-lean ;;
    small/*) target=--build-small ;;
    *) target=--build-top ;;
  esac
  (cd "$dir/tree" && export COVERAGE=0 BUILD=$dir/build &&
    { [ -f "dv/unit/$test/tb.f" ] || bash scripts/run_test.sh "$target"; } &&
    SIM_LIMIT=$((2 * end)) bash scripts/run_test.sh "$test") >/dev/null
  result=$(cat "$dir/build/test/$test/result" 2>/dev/null || echo "crash, no result")

  # a survivor with an equivalence proof in dv/mutants runs it on the same copy
  if [ "${result%% *}" = pass ] && [ -f "dv/mutants/$id.eqy" ]; then
    cp "$dir/mutated" "$dir/tree/mutated.sv"
    (cd "$dir/tree" && eqy -f "dv/mutants/$id.eqy" -d "$dir/eqy") >"$dir/eqy.log" 2>&1 &&
      result="equivalent by eqy"
  fi
  cp "$dir/build/test/$test/"*.log "$dir/" 2>/dev/null
  rm -rf "$dir/tree" "$dir/build"
  case ${result%% *} in
    check | assertion) status=killed ;;
    equivalent) status=equivalent ;;
    build) status=nobuild ;;
    *) status=survived ;;
  esac
  echo "$status" >"$dir/status"
  echo "$status $id ($test: ${result%%, see *}, logs in $dir)"
  exit 0
fi

# rows to run
mapfile -t enabled < <(names dv/mutants/enabled.txt)
rows=()
while IFS=$'\t' read -r id file _ _ _ _ _; do
  [[ $id =~ ^m[0-9]+$ ]] || continue
  unit=$(unit_of "$file")
  if [ "${1:-}" = --all ] || printf '%s\n' "${enabled[@]}" | grep -qx "$unit"; then
    rows+=("$id")
  fi
done <"$table"
if [ ${#rows[@]} -eq 0 ]; then
  if [ ${#enabled[@]} -eq 0 ] && [ "${1:-}" != --all ]; then
    echo "mutants: no units enabled"
  else
    echo "mutants: no rows to run"
  fi
  echo "0 passed, 0 failed"
  exit 0
fi

mkdir -p "$build"
test_of() {
  awk -F'\t' -v id="$1" '$1 == id {print $7}' "$table"
}

# passing runs on the clean tree, taken from make test unless a source is newer
stale=()
for test in $(for id in "${rows[@]}"; do test_of "$id"; done | sort -u); do
  log=$reference/$test/run.log
  if [ "$(cat "$reference/$test/result" 2>/dev/null)" != pass ] ||
    [ -n "$(find rtl dv scripts -newer "$log" -print -quit 2>/dev/null)" ]; then
    stale+=("$test")
  fi
done
printf '%s\n' "${stale[@]}" | xargs -r -P "${JOBS:-2}" -I{} bash scripts/run_test.sh {} >/dev/null

# proofs first, then the longest runs
walltime() {
  sed -n 's/.*walltime \([0-9.]*\) s.*/\1/p' "$reference/$(test_of "$1")/run.log" 2>/dev/null | head -n 1
}
for id in "${rows[@]}"; do
  proof=0
  [ -f "dv/mutants/$id.eqy" ] && proof=1
  echo "$proof $(walltime "$id") $id"
done | sort -k1,1nr -k2,2gr | awk '{print $NF}' | xargs -P "${JOBS:-2}" -I{} bash "$0" --one {}

# summary
mapfile -t waived < <(names dv/mutants/waivers.txt)
passed=0
failed=0
if [ ${#waived[@]} -gt 2 ]; then
  echo "FAIL: ${#waived[@]} waived survivors, at most two are allowed"
  failed=$((failed + 1))
fi
for id in "${rows[@]}"; do
  test=$(awk -F'\t' -v id="$id" '$1 == id {print $7}' "$table")
  status=$(cat "$build/$id/status" 2>/dev/null || echo missing)
  if [ -z "$test" ]; then
    echo "FAIL $id: no test named"
    failed=$((failed + 1))
  elif [ "$status" = killed ]; then
    passed=$((passed + 1))
  elif [ "$status" = equivalent ]; then
    echo "equivalent survivor $id (dv/mutants/$id.eqy)"
    passed=$((passed + 1))
  elif [ "$status" = survived ] && printf '%s\n' "${waived[@]}" | grep -qx "$id"; then
    echo "waived survivor $id"
    passed=$((passed + 1))
  else
    [ "$status" = nobuild ] && echo "FAIL $id: does not build, remove the row"
    [ "$status" = noreference ] && echo "FAIL $id: $test fails on the clean tree"
    [ "$status" = survived ] && echo "FAIL $id: survived"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
