#!/bin/bash
# usage: scripts/coverage.sh
# Line and branch coverage of rtl/ over every test of make test, with the
# exclusions of dv/coverage_exclusions.txt. Fails below TARGET percent.
set -u
export BUILD
BUILD=$(realpath -m "${BUILD:-build}")/coverage
export COVERAGE=1
build=$BUILD/test
exclusions=dv/coverage_exclusions.txt
target=${TARGET:-90}
problems=()

bash scripts/test.sh

# every test must pass and leave its data file
mapfile -t tests < <(
  for list in dv/unit/*/tb.f; do basename "$(dirname "$list")"; done
  grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' dv/tb/tests.list | awk '{print $1}'
)
files=()
for name in "${tests[@]}"; do
  result=$(cat "$build/$name/result" 2>/dev/null || echo missing)
  [ "${result%% *}" = pass ] || problems+=("$name did not pass: $result")
  if [ -s "$build/$name/coverage.dat" ]; then
    files+=("$build/$name/coverage.dat")
  else
    problems+=("$name left no coverage data")
  fi
done

rm -f "$BUILD/merged.dat" "$BUILD/uncovered.txt"
if [ ${#files[@]} -gt 0 ]; then
  verilator_coverage --write "$BUILD/merged.dat" "${files[@]}" >"$BUILD/merge.log" 2>&1 ||
    problems+=("verilator_coverage could not merge, see $BUILD/merge.log")
fi
[ -s "$BUILD/merged.dat" ] || problems+=("no merged coverage data")

trim() {
  sed 's/^[[:space:]]*//; s/[[:space:]]*$//' <<<"$1"
}

# excluded source lines, one "entry file line" each
# A line that opens an `ifdef or `ifndef block excludes the block up to its `endif.
: >"$BUILD/excluded.txt"
entry=0
while IFS='|' read -r pattern text reason; do
  pattern=$(trim "$pattern")
  [ -z "$pattern" ] || [ "${pattern:0:1}" = '#' ] && continue
  entry=$((entry + 1))
  text=$(trim "$text")
  [ -n "$(trim "$reason")" ] || problems+=("exclusion $entry has no reason")
  for file in $pattern; do
    [ -f "$file" ] || { problems+=("exclusion $entry names no file: $pattern"); continue; }
    awk -v entry="$entry" -v file="$file" -v text="$text" '
      depth > 0 {
        print entry, file, FNR
        if ($1 ~ /^`if/) depth++
        if ($1 ~ /^`endif/) depth--
        next
      }
      index($0, text) {
        print entry, file, FNR
        if ($1 ~ /^`ifn?def/) depth = 1
      }' "$file" >>"$BUILD/excluded.txt"
  done
done <"$exclusions"

# report per unit, and every unit with a module must report
expected=$(ls rtl/*/*.sv | grep -v '_pkg.sv$' | cut -d/ -f2 | sort -u | xargs)
awk -v target="$target" -v expected="$expected" -v entries="$entry" -v uncovered="$BUILD/uncovered.txt" '
  FILENAME ~ /excluded.txt$/ {
    excluded[$2 ":" $3] = $1
    next
  }
  /^# SystemC::Coverage-3$/ { next }
  !/^C .* [0-9]+$/ {
    print "unparsed line " FNR ": " $0
    bad++
    next
  }
  {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, fields, "\001")
    delete point
    for (i = 1; i <= n; i++) {
      split(fields[i], pair, "\002")
      point[pair[1]] = pair[2]
    }
    if (point["f"] !~ /^rtl\//) next
    type = point["t"]
    if (type != "line" && type != "branch" && type != "user") next
    id = point["f"] ":" point["l"] ":" point["n"] ":" type ":" point["o"]
    if (!(id in hits)) {
      hits[id] = 0
      split(point["f"], path, "/")
      unit[id] = path[2]
      where[id] = point["f"] ":" point["l"]
      kind[id] = type
      what[id] = point["o"]
    }
    if (count > hits[id]) hits[id] = count
  }
  END {
    for (id in hits) {
      if (where[id] in excluded) {
        used[excluded[where[id]]] = 1
        skipped++
        continue
      }
      if (kind[id] == "user") {
        users++
        if (hits[id] > 0) users_hit++
        else print "cover point not hit: " where[id] " " what[id]
        continue
      }
      units[unit[id]] = 1
      total[unit[id], kind[id]]++
      total["rtl", kind[id]]++
      if (hits[id] > 0) {
        hit[unit[id], kind[id]]++
        hit["rtl", kind[id]]++
      } else {
        print unit[id], where[id], kind[id], what[id] >uncovered
      }
    }
    printf "%-12s %19s %19s\n", "unit", "lines", "branches"
    for (name in units) names[++rows] = name
    for (i = 1; i <= rows; i++)
      for (j = i + 1; j <= rows; j++)
        if (names[j] < names[i]) { swap = names[i]; names[i] = names[j]; names[j] = swap }
    names[++rows] = "rtl"
    for (i = 1; i <= rows; i++) {
      name = names[i]
      line = sprintf("%-12s", name)
      for (k = 1; k <= 2; k++) {
        type = k == 1 ? "line" : "branch"
        covered = hit[name, type] + 0
        all = total[name, type] + 0
        percent[name, type] = all ? 100 * covered / all : 0
        line = line sprintf(" %11s %5.1f%%", covered "/" all, percent[name, type])
      }
      print line
    }
    split(expected, wanted, " ")
    for (i in wanted)
      if (!(wanted[i] in units)) { print "no coverage points from rtl/" wanted[i]; bad++ }
    printf "excluded: %d points\n", skipped
    printf "cover points: %d of %d hit\n", users_hit, users
    for (i = 1; i <= entries; i++)
      if (!(i in used)) { print "exclusion " i " matches no coverage point"; bad++ }
    if (bad) exit 2
    exit !(percent["rtl", "line"] >= target && percent["rtl", "branch"] >= target)
  }' "$BUILD/excluded.txt" "$BUILD/merged.dat"
status=$?

for problem in "${problems[@]}"; do
  echo "coverage: $problem"
done
if [ $status -eq 0 ] && [ ${#problems[@]} -eq 0 ]; then
  echo "target of $target% of lines and of branches: met"
else
  echo "target of $target% of lines and of branches: missed"
  exit 1
fi
