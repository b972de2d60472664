#!/bin/bash
# usage: scripts/coverage.sh
# Merges the coverage data that make test leaves with each test, reports line
# and branch coverage of rtl/ per unit with the exclusions of
# dv/coverage_exclusions.txt, and checks the cover points named in
# doc/test_plan.rst. Fails below TARGET percent, on missing or stale data and
# on a listed cover point that was not hit.
set -u
build=$(realpath -m "${BUILD:-build}")/test
out=$(realpath -m "${BUILD:-build}")/coverage
exclusions=dv/coverage_exclusions.txt
plan=doc/test_plan.rst
known=dv/known_issues.txt
target=${TARGET:-90}
problems=()
notes=()

names() {
  grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$1" 2>/dev/null | awk '{print $1}'
}

mkdir -p "$out"
command -v verilator_coverage >/dev/null || problems+=("verilator_coverage not found")

# every test of make test must have passed after the last change of its sources
mapfile -t tests < <(
  for list in dv/unit/*/tb.f; do [ -f "$list" ] && basename "$(dirname "$list")"; done
  names dv/tb/tests.list
)
[ ${#tests[@]} -gt 0 ] || problems+=("no tests found")
# the sources of a unit test are its folder and its file list, those of a
# top-level test the RTL, the testbench and the model
top_sources=(rtl dv/tb dv/model)
files=()
for name in "${tests[@]}"; do
  data=$build/$name/coverage.dat
  if [ -f "dv/unit/$name/tb.f" ]; then
    mapfile -t sources < <(grep -v -e '^[-+]' -e '^[[:space:]]*$' "dv/unit/$name/tb.f")
    sources+=("dv/unit/$name")
  else
    sources=("${top_sources[@]}")
  fi
  result=$(cat "$build/$name/result" 2>/dev/null || echo missing)
  if [ "${result%% *}" != pass ]; then
    if names "$known" | grep -qx "$name"; then
      notes+=("$name is a known issue and did not pass, its data is not counted")
    else
      problems+=("$name did not pass: $result")
    fi
    continue
  fi
  if [ ! -s "$data" ]; then
    problems+=("$name left no coverage data, run make test first")
  elif [ -n "$(find "${sources[@]}" -newer "$data" -print -quit)" ]; then
    problems+=("coverage data of $name is older than $(find "${sources[@]}" -newer "$data" -print -quit), run make test first")
  else
    files+=("$data")
  fi
done

rm -f "$out/merged.dat" "$out/uncovered.txt" "$out/cover_points.txt"
if [ ${#files[@]} -gt 0 ]; then
  verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1 ||
    problems+=("verilator_coverage could not merge, see $out/merge.log")
fi
[ -s "$out/merged.dat" ] || problems+=("no merged coverage data")

# cover points of the test plan, each written as ``cov_<name>``
listed=$(grep -o '``cov_[a-z0-9_]*``' "$plan" 2>/dev/null | tr -d '`' | sort -u | xargs)
[ -n "$listed" ] || problems+=("no cover points found in $plan")

# points not yet reached, each with its reason, reported without failing
misses=dv/coverage_misses.txt
known_misses=$(grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$misses" 2>/dev/null | awk '{print $1}' | xargs)
while read -r name reason; do
  [ -z "$name" ] || [ "${name:0:1}" = '#' ] && continue
  [ -n "$reason" ] || problems+=("$misses: $name has no reason")
  grep -qF "\`\`$name\`\`" "$plan" || problems+=("$misses: $name is not in $plan")
done <"$misses"

trim() {
  sed 's/^[[:space:]]*//; s/[[:space:]]*$//' <<<"$1"
}

# excluded source lines, one "entry file line" each
# A line that opens an `ifdef or `ifndef block excludes the block up to its `endif.
: >"$out/excluded.txt"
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
      }' "$file" >>"$out/excluded.txt"
  done
done <"$exclusions"

# report per unit, and every unit with a module must report
status=1
if [ -s "$out/merged.dat" ]; then
  expected=$(ls rtl/*/*.sv | grep -v '_pkg.sv$' | cut -d/ -f2 | sort -u | xargs)
  awk -v target="$target" -v expected="$expected" -v entries="$entry" -v listed="$listed" -v known_misses="$known_misses" \
    -v uncovered="$out/uncovered.txt" -v points="$out/cover_points.txt" '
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
      type = point["t"]
      if (type == "user") {
        if (!(point["o"] in cover)) cover[point["o"]] = 0
        cover[point["o"]] += count
        next
      }
      if (point["f"] !~ /^rtl\//) next
      if (type != "line" && type != "branch") next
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
      for (i = 1; i <= entries; i++)
        if (!(i in used)) { print "exclusion " i " matches no coverage point"; bad++ }

      # listed cover points
      split(known_misses, miss_list, " ")
      for (i in miss_list) known_miss[miss_list[i]] = 1
      wanted_points = split(listed, names_listed, " ")
      for (i = 1; i <= wanted_points; i++) {
        name = names_listed[i]
        if (!(name in cover)) {
          print "cover point not found: " name
          missed++
        } else if (cover[name] == 0 && (name in known_miss)) {
          print "cover point not hit, as listed in dv/coverage_misses.txt: " name
        } else if (cover[name] == 0) {
          print "cover point not hit: " name
          missed++
        } else {
          if (name in known_miss) print "listed in dv/coverage_misses.txt but hit: " name
          covered_points++
        }
        print name, (name in cover) ? cover[name] : "absent" >points
        is_listed[name] = 1
      }
      for (name in cover)
        if (!(name in is_listed) && name ~ /^cov_/) print "cover point not in the test plan: " name
      printf "cover points: %d of %d hit\n", covered_points, wanted_points
      if (bad || missed) exit 2
      exit !(percent["rtl", "line"] >= target && percent["rtl", "branch"] >= target)
    }' "$out/excluded.txt" "$out/merged.dat"
  status=$?
fi

for note in "${notes[@]}"; do
  echo "coverage: $note"
done
for problem in "${problems[@]}"; do
  echo "coverage: $problem"
done
if [ $status -eq 0 ] && [ ${#problems[@]} -eq 0 ]; then
  echo "target of $target% of lines and of branches and every cover point: met"
  echo "1 passed, 0 failed"
else
  echo "target of $target% of lines and of branches and every cover point: missed"
  echo "uncovered points are listed in $out/uncovered.txt"
  echo "0 passed, 1 failed"
  exit 1
fi
