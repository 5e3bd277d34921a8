#!/usr/bin/env bash
# Apply each mutant of the given units to a copy of the tree and run its test.
# usage: run.sh UNIT...   (no unit: every row)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=${MUTANT_BUILD:-$root/build/mutants}
limit=${MUTANT_TIMEOUT:-900}
mkdir -p "$work"
results=$work/results.tsv
printf 'id\tunit\tresult\n' > "$results"

wanted() { [ $# -eq 0 ] && return 0; local u; for u in "${units[@]}"; do [ "$u" = "$1" ] && return 0; done; return 1; }
units=("$@")
killed=0; equivalent=0; survived=0; waived=0; dropped=0

while IFS=$'\t' read -r id unit file line cls op old new test; do
  [ "$id" = id ] && continue
  [ ${#units[@]} -eq 0 ] || wanted "$unit" || continue
  copy=$work/$id
  rm -rf "$copy"; mkdir -p "$copy"
  (cd "$root" && tar cf - Makefile rtl dv syn) | (cd "$copy" && tar xf -)

  # Locate the line by its text: the recorded number first, then a unique match
  target=$copy/$file
  if [ "$(sed -n "${line}p" "$target")" != "$old" ]; then
    matches=$(grep -nxF -- "$old" "$target" | cut -d: -f1)
    if [ "$(wc -w <<<"$matches")" -ne 1 ]; then
      echo "$id: line gone"; printf '%s\t%s\tline-gone\n' "$id" "$unit" >> "$results"; dropped=$((dropped+1)); continue
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$target"

  # A suite target builds its testbench through the unit of the same name
  build_target=build-$test; run_target=run-$test
  if [[ $test == test-* ]]; then build_target=build-unit-${test#test-}; run_target=$test; fi
  if ! make -C "$copy" --no-print-directory BUILD="$copy/build" "$build_target" > "$copy/build.log" 2>&1; then
    echo "$id: does not build"; printf '%s\t%s\tno-build\n' "$id" "$unit" >> "$results"; dropped=$((dropped+1)); continue
  fi
  timeout "$limit" make -C "$copy" --no-print-directory BUILD="$copy/build" "$run_target" > "$copy/run.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    verdict=timeout
  elif [ $rc -ne 0 ]; then
    verdict=killed
  else
    verdict=survived
  fi
  if [ "$verdict" = survived ] && [ -f "$root/dv/mutants/equiv/$id.eqy" ]; then
    if bash "$root/dv/mutants/equiv.sh" "$id" "$copy/equiv"; then verdict=equivalent; fi
  fi
  if [ "$verdict" != killed ] && [ "$verdict" != equivalent ] && [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
    verdict=waived
  fi
  case $verdict in
    killed) killed=$((killed+1)) ;;
    equivalent) equivalent=$((equivalent+1)) ;;
    waived) waived=$((waived+1)) ;;
    *) survived=$((survived+1)) ;;
  esac
  echo "$id ($unit, $file:$line, $op): $verdict"
  printf '%s\t%s\t%s\n' "$id" "$unit" "$verdict" >> "$results"
  [ "$verdict" = killed ] && rm -rf "$copy"
done < "$table"

echo "mutants: $killed killed, $equivalent equivalent, $survived survived, $waived waived, $dropped dropped"
[ $survived -eq 0 ]
