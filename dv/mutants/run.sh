#!/usr/bin/env bash
# Apply each mutant of the given units to a copy of the tree and run its test.
# usage: run.sh UNIT...   (no unit: every row)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=${MUTANT_BUILD:-$root/build/mutants}
limit=${MUTANT_TIMEOUT:-900}
cores=$(nproc)
workers=$(( cores >= 4 ? cores / 2 : 1 ))
mkdir -p "$work"

# One row: prints "ID UNIT VERDICT SECONDS s" and leaves its logs in the copy
run_one() {
  local id=$1 unit file line cls op old new test start=$SECONDS
  IFS=$'\t' read -r _ unit file line cls op old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local copy=$work/$id
  rm -rf "$copy"; mkdir -p "$copy"
  (cd "$root" && tar cf - Makefile rtl dv syn) | (cd "$copy" && tar xf -)

  # Locate the line by its text: the recorded number first, then a unique match
  local target=$copy/$file
  if [ "$(sed -n "${line}p" "$target")" != "$old" ]; then
    local matches
    matches=$(grep -nxF -- "$old" "$target" | cut -d: -f1)
    if [ "$(wc -w <<<"$matches")" -ne 1 ]; then
      echo "$id $unit line-gone"; return
    fi
    line=$matches
  fi
  NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$target"

  # The test field is a make target, optionally followed by variables that narrow a suite
  # to the cases that kill the row (for example "test-core CASES=^muldiv")
  local test_vars=() rest
  read -r test rest <<<"$test"
  [ -n "$rest" ] && read -ra test_vars <<<"$rest"

  # A row with a proof runs the proof alone, and its test only if the proof fails
  local verdict=
  if [ -f "$root/dv/mutants/equiv/$id.eqy" ] || [ -f "$root/dv/mutants/equiv/$id.sby" ]; then
    if bash "$root/dv/mutants/equiv.sh" "$id" "$target" "$copy/equiv"; then verdict=equivalent; fi
  fi

  # A suite target builds its testbench through the unit of the same name
  if [ -z "$verdict" ]; then
    local build_target=build-$test run_target=run-$test
    if [[ $test == test-* ]]; then build_target=build-unit-${test#test-}; run_target=$test; fi
    local jobs=$(( cores / workers ))
    if ! make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=$jobs "$build_target" \
         > "$copy/build.log" 2>&1; then
      echo "$id $unit no-build"; return
    fi
    timeout "$limit" make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=$jobs "${test_vars[@]}" "$run_target" \
      > "$copy/run.log" 2>&1
    local rc=$?
    if [ $rc -eq 124 ]; then
      verdict=timeout
    elif [ $rc -ne 0 ]; then
      verdict=killed
    else
      verdict=survived
    fi
  fi
  if [ "$verdict" != killed ] && [ "$verdict" != equivalent ] && [ -f "$waivers" ] &&
     cut -f1 "$waivers" | grep -qx "$id"; then
    verdict=waived
  fi
  [ "$verdict" = killed ] && rm -rf "$copy"
  echo "$id $unit $verdict $((SECONDS - start)) s"
}
export -f run_one
export root table waivers work limit cores workers

# ROWS TO RUN
ids=$(awk -F'\t' -v list=" $* " 'NR > 1 && (list == "  " || index(list, " " $2 " ")) { print $1 }' "$table")
if [ -z "$ids" ]; then
  echo "mutants: no row for units: $*"
  exit 1
fi

xargs -P "$workers" -n 1 bash -c 'run_one "$0"' <<<"$ids" | tee "$work/results.txt"

verdicts=$(awk '{ print $3 }' "$work/results.txt")
count() { grep -cx "$1" <<<"$verdicts"; }
total=$(wc -w <<<"$ids"); reported=$(wc -l < "$work/results.txt")
echo "mutants: $(count killed) killed, $(count equivalent) equivalent, $(count survived) survived," \
  "$(count timeout) timed out, $(count waived) waived, $(( $(count no-build) + $(count line-gone) )) dropped"
[ "$reported" -eq "$total" ] && [ "$(count survived)" -eq 0 ] && [ "$(count timeout)" -eq 0 ]
