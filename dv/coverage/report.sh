#!/usr/bin/env bash
# Merge the coverage data of the test runs, apply the exclusions, and check the line and branch
# targets of the shipped RTL and the hit count of every cover point.
# usage: report.sh BUILD_DIR
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
data=$build/cov
out=$build/coverage
exclusions=$root/dv/coverage/exclusions.txt
known=$root/dv/known_failures.txt
line_target=90
branch_target=90
passed=0
failed=0
known_failed=0

# Same rule as dv/run_tests.sh: a line "coverage CASE reason" lists a known failure
is_known() { [ -f "$known" ] && awk -v c="$1" '!/^#/ && $1 == "coverage" && $2 == c { found = 1 }
  END { exit !found }' "$known"; }

# One check: name, 1 for pass, text
check() {
  if [ "$2" -eq 1 ]; then
    echo "CASE $1: PASS $3"
    passed=$((passed + 1))
  elif is_known "$1"; then
    echo "CASE $1: FAIL $3 (known failure)"
    known_failed=$((known_failed + 1))
  else
    echo "CASE $1: FAIL $3"
    failed=$((failed + 1))
  fi
}

finish() {
  echo "known failures (listed in dv/known_failures.txt, not counted below): $known_failed"
  echo "coverage: $passed passed, $failed failed"
  [ $failed -eq 0 ]
  exit
}

rm -rf "$out"
mkdir -p "$out"
cd "$root" || exit 1

# DATA FILES
# Every unit testbench, core test and top-level case of the CI list leaves one data file.
expected=()
for suite in $(cat dv/ci_units.txt); do
  case $suite in
    test-core) names=$(sed -nE 's/^CASE ([^ :]+): .*/\1/p' "$build/suite/test-core.log" 2> /dev/null) ;;
    test-*) names=$(cut -d'|' -f1 "$build/${suite#test-}/cases.txt" 2> /dev/null) ;;
    *) names=$suite ;;
  esac
  prefix=${suite#test-}
  [ "$prefix" = "$suite" ] && prefix=unit
  [ -n "$names" ] || expected+=("$data/${prefix}_(no case list)")
  for name in $names; do expected+=("$data/${prefix}_$name.dat"); done
done
missing=()
for file in "${expected[@]}"; do [ -f "$file" ] || missing+=("${file##*/}"); done
shopt -s nullglob
files=("$data"/*.dat)
if [ ${#missing[@]} -gt 0 ]; then
  check data_files 0 "${#missing[@]} missing in $data: ${missing[*]:0:10}"
else
  check data_files 1 "${#files[@]} files"
fi
[ ${#files[@]} -gt 0 ] || finish

# MERGE
if ! verilator_coverage --write "$out/all.dat" "${files[@]}" > "$out/merge.log" 2>&1; then
  check merge 0 "verilator_coverage --write failed: $(tail -1 "$out/merge.log")"
  finish
fi

# SHIPPED RTL AND COVER POINTS
# Line and branch points of rtl/ outside rtl/sim take their module, without the suffix of a
# parameter set, as page and instance path, so that the tool merges every instance, testbench
# and build of one source point. Excluded points go to excluded.txt.
# Cover properties and covergroup bins of dv/checkers go to covers.txt with their hits.
awk -v exfile="$exclusions" -v out="$out" -v q="'" '
  function fail(text) { print text > (out "/errors.txt"); errors++ }
  BEGIN {
    while ((getline entry < exfile) > 0) {
      if (entry ~ /^[ \t]*(#|$)/) continue
      if (split(entry, part, "`") != 3 || split(part[1], head, " ") != 2 || part[3] !~ /[a-z]/) {
        fail("exclusion not parsed: " entry); continue
      }
      n = split(head[1], loc, ":")
      key = loc[1] ":" loc[2] ":" head[2]
      ex_text[key] = part[2]; ex_used[key] = 0; ex_count++
    }
  }
  /^#/ { next }
  $0 !~ ("^C " q ".*" q " [0-9]+$") { fail("data line not parsed: " $0); next }
  {
    count = $NF
    body = substr($0, 4, length($0) - 5 - length(count))
    nf = split(body, field, "\001")
    delete v
    for (i = 2; i <= nf; i++) {
      split(field[i], kv, "\002"); v[kv[1]] = kv[2]
    }
    if (v["f"] ~ /^dv\/checkers\// && v["t"] == "user") { cover[v["o"]] += count; next }
    if (v["f"] ~ /^dv\/checkers\// && v["t"] == "covergroup") {
      name = v["h"]; gsub(/[^A-Za-z0-9_]+/, "_", name); cover[name] += count; next
    }
    if (v["f"] !~ /^rtl\// || v["f"] ~ /^rtl\/sim\//) next
    if (v["t"] != "line" && v["t"] != "branch") { fail("point type not expected: " $0); next }
    key = v["f"] ":" v["l"] ":" v["t"]
    if (!(key in ex_text)) key = v["f"] ":" v["l"] ":" v["t"] "-" v["o"]
    if (key in ex_text) {
      ex_used[key]++
      printf "%s %s %s %s\n", v["f"] ":" v["l"], v["t"], v["o"], count > (out "/excluded.txt")
      next
    }
    unit = v["page"]; sub(/^[^\/]*\//, "", unit); sub(/__.*/, "", unit)
    line = "C " q
    for (i = 2; i <= nf; i++) {
      if (field[i] ~ /^page\002/) line = line "\001page\002v_" v["t"] "/" unit
      else if (field[i] !~ /^h\002/) line = line "\001" field[i]
    }
    line = line "\001h\002" unit
    print line q " " count > (out "/rtl_points.dat")
  }
  END {
    for (key in ex_used) {
      split(key, loc, ":")
      cmd = "sed -n " loc[2] "p " loc[1]
      text = ""; cmd | getline text; close(cmd)
      if (index(text, ex_text[key]) == 0) fail("exclusion " key ": line reads \"" text "\"")
      else if (ex_used[key] == 0) fail("exclusion " key ": no such point in the data")
    }
    for (name in cover) printf "%s %d\n", name, cover[name] > (out "/covers.txt")
    exit (errors > 0)
  }
' "$out/all.dat"
if [ $? -ne 0 ] || [ -s "$out/errors.txt" ]; then
  check data_parse 0 "$(wc -l < "$out/errors.txt") errors, first: $(head -1 "$out/errors.txt")"
  finish
fi

if ! { printf '# SystemC::Coverage-3\n'; cat "$out/rtl_points.dat"; } > "$out/rtl_input.dat" ||
  ! verilator_coverage --write "$out/rtl.dat" "$out/rtl_input.dat" > "$out/rtl.log" 2>&1 ||
  ! verilator_coverage --report summary,hier "$out/rtl.dat" > "$out/summary.txt" 2>> "$out/rtl.log"; then
  check report 0 "verilator_coverage failed: $(tail -1 "$out/rtl.log")"
  finish
fi
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/rtl.dat" >> "$out/rtl.log" 2>&1
verilator_coverage --write-info "$out/rtl.info" "$out/rtl.dat" >> "$out/rtl.log" 2>&1

# PER UNIT
echo "unit                      lines                 branches"
awk '
  /^Design Unit Coverage Summary/ { units = 1; next }
  units && /^  [^ ]/ { name = $1; next }
  units && /^    (line|branch)/ {
    text = $0; sub(/^[^:]*: */, "", text); gsub(/\( */, "(", text); gsub(/\/ */, "/", text)
    figure[name, $1] = text
  }
  END {
    for (key in figure) { split(key, k, SUBSEP); seen[k[1]] = 1 }
    for (name in seen) printf "%-24s  %-20s  %s\n", name, figure[name, "line"], figure[name, "branch"]
  }
' "$out/summary.txt" | sort

# TOTALS
for kind in line branch; do
  target=${kind}_target
  figure=$(awk -v kind="$kind" '$1 == kind && $2 == ":" {
    sub(/^[^:]*: */, ""); gsub(/\( */, "("); gsub(/\/ */, "/"); print; exit }' "$out/summary.txt")
  percent=${figure%%%*}
  if ! [[ $percent =~ ^[0-9]+\.[0-9]+$ ]]; then
    check "${kind}_coverage" 0 "no $kind figure in the report"
  elif awk -v p="$percent" -v t="${!target}" 'BEGIN { exit !(p >= t) }'; then
    check "${kind}_coverage" 1 "$figure"
  else
    check "${kind}_coverage" 0 "$figure against ${!target}%"
  fi
done
# Every shipped file with procedural code must have points in the data
absent=()
with_points=$(tr '\001\002' '|=' < "$out/rtl_points.dat" | grep -o '|f=[^|]*' | sort -u)
for file in $(grep -E '^rtl/.*\.v$' rtl/tri_cluster.f | grep -v '^rtl/sim/'); do
  grep -q 'always' "$file" && ! grep -qxF "|f=$file" <<< "$with_points" && absent+=("$file")
done
if [ ${#absent[@]} -gt 0 ]; then
  check rtl_files 0 "${#absent[@]} files without points: ${absent[*]:0:8}"
else
  check rtl_files 1 "every shipped file with procedural code has points"
fi
touch "$out/excluded.txt"
echo "excluded points: $(wc -l < "$out/excluded.txt") (dv/coverage/exclusions.txt)"

# COVER POINTS
# Every cover property label of dv/checkers must be in the data, and so must every covergroup.
labels=$(grep -hoE '^[[:space:]]*c_[a-z0-9_]+[[:space:]]*:[[:space:]]*(cover|$)' dv/checkers/*.sv |
  sed -E 's/^[[:space:]]*(c_[a-z0-9_]+).*/\1/' | sort)
duplicates=$(uniq -d <<< "$labels")
[ -z "$duplicates" ] || check cover_labels 0 "labels used twice: $duplicates"
for label in $labels; do
  hits=$(awk -v n="$label" '$1 == n { print $2 }' "$out/covers.txt" 2> /dev/null)
  if [ -z "$hits" ]; then
    check "cover_${label#c_}" 0 "not in the data"
  elif [ "$hits" -gt 0 ]; then
    check "cover_${label#c_}" 1 "$hits hits"
  else
    check "cover_${label#c_}" 0 "0 hits"
  fi
done
for group in $(grep -hoE '^[[:space:]]*covergroup[[:space:]]+[a-z0-9_]+' dv/checkers/*.sv | awk '{print $2}'); do
  bins=$(awk -v g="$group" 'index($1, g "_") == 1' "$out/covers.txt" 2> /dev/null | sort)
  [ -n "$bins" ] || check "cover_$group" 0 "not in the data"
  while read -r name hits; do
    [ -n "$name" ] || continue
    if [ "$hits" -gt 0 ]; then check "cover_$name" 1 "$hits hits"; else check "cover_$name" 0 "0 hits"; fi
  done <<< "$bins"
done

finish
