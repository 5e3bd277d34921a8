#!/usr/bin/env bash
# Apply each mutant of the given units to a copy of the tree and run its test.
# usage: run.sh UNIT...           (no unit: every row), rows of the first unit start first;
#                                 MUTANT_IDS="ID..." runs only those rows of the units
#        run.sh --equiv [ID...]   rerun the equivalence proofs and rewrite their status file
# A row with a proof in dv/mutants/equiv is not rerun by the first form, which reports the
# committed result of make mutants-equiv, and fails when the files the proof reads have
# changed since. A waived row is not run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
narrow=$root/dv/mutants/cases.tsv
status=$root/dv/mutants/equiv/status.tsv
work=${MUTANT_BUILD:-$root/build/mutants}
limit=${MUTANT_TIMEOUT:-900}
cores=${JOBS:-$(nproc)}
workers=${MUTANT_WORKERS:-$cores}
jobs=$(( cores / workers > 0 ? cores / workers : 1 ))
# Mutant copies share the compiled objects of unchanged files through ccache
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
mkdir -p "$work"

has_proof() { [ -f "$root/dv/mutants/equiv/$1.eqy" ] || [ -f "$root/dv/mutants/equiv/$1.sby" ]; }
is_waived() { [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$1"; }

# Copy the tree and change the row's line; prints the copy's mutated file, or fails when the
# line is gone
make_copy() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 copy=$work/$1
  rm -rf "$copy"; mkdir -p "$copy"
  (cd "$root" && tar cf - Makefile rtl dv syn) | (cd "$copy" && tar xf -)

  # Locate the line by its text: the recorded number first, then a unique match
  local target=$copy/$file
  if [ "$(sed -n "${line}p" "$target")" != "$old" ]; then
    local matches
    matches=$(grep -nxF -- "$old" "$target" | cut -d: -f1)
    [ "$(wc -w <<<"$matches")" -eq 1 ] || return 1
    line=$matches
  fi
  NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$target"
  echo "$target"
}

line_present() {
  local file=$1 line=$2 old=$3
  [ "$(sed -n "${line}p" "$root/$file")" = "$old" ] || [ "$(grep -cxF -- "$old" "$root/$file")" -eq 1 ]
}

# One row: prints "ID UNIT VERDICT SECONDS s" and leaves its logs in the copy
run_one() {
  local id=$1 unit file line cls op old new test start=$SECONDS
  IFS=$'\t' read -r _ unit file line cls op old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")

  # Proved rows report the committed proof, which stays valid while its files are unchanged
  if has_proof "$id"; then
    local recorded result now
    read -r _ recorded result _ < <(awk -F'\t' -v id="$id" '$1 == id' "$status" 2>/dev/null)
    now=$(bash "$root/dv/mutants/equiv.sh" --fingerprint "$id")
    if ! line_present "$file" "$line" "$old"; then
      echo "$id $unit line-gone 0 s"
    elif [ -z "${recorded:-}" ]; then
      echo "$id $unit proof-missing 0 s (no result in dv/mutants/equiv/status.tsv, run make mutants-equiv)"
    elif [ "$recorded" != "$now" ]; then
      echo "$id $unit proof-stale 0 s (files of the proof changed since it ran, run make mutants-equiv)"
    elif [ "$result" = PASS ]; then
      echo "$id $unit equivalent-not-rerun 0 s"
    else
      echo "$id $unit proof-failed 0 s (committed result $result)"
    fi
    return
  fi

  if is_waived "$id"; then
    if line_present "$file" "$line" "$old"; then echo "$id $unit waived-not-run 0 s"
    else echo "$id $unit line-gone 0 s"; fi
    return
  fi

  local copy=$work/$id target
  if ! target=$(make_copy "$id" "$file" "$line" "$old" "$new"); then
    echo "$id $unit line-gone $((SECONDS - start)) s"; return
  fi

  # The test field is a make target, optionally followed by variables that narrow a suite
  # to the cases that kill the row (for example "test-core CASES=^muldiv"); cases.tsv may
  # narrow a row further
  local test_vars=() rest extra
  read -r test rest <<<"$test"
  [ -n "$rest" ] && read -ra test_vars <<<"$rest"
  extra=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$narrow" 2>/dev/null)
  [ -n "$extra" ] && test_vars+=("$extra")

  # A suite target builds its testbench through the unit of the same name. The copies keep the
  # test builds' flags, coverage included, so ccache serves every file the mutant leaves alone.
  # test-core builds the testbench configurations its cases use, and the time limit covers
  # only the run. The build gets the row's variables too, so a row can give its unit another
  # file list (UNIT_F_<unit>)
  local build_cmd=("build-$test" "${test_vars[@]}") run_cmd=("run-$test") verdict
  if [[ $test == test-* ]]; then build_cmd=("build-unit-${test#test-}" "${test_vars[@]}"); run_cmd=("$test"); fi
  if [ "$test" = test-core ]; then
    build_cmd=(test-core "${test_vars[@]}" CORE_FLAGS=--build-only)
    run_cmd=(test-core CORE_FLAGS=--no-build)
  fi
  if ! make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=$jobs "${build_cmd[@]}" \
       > "$copy/build.log" 2>&1; then
    echo "$id $unit no-build $((SECONDS - start)) s"; return
  fi
  timeout "$limit" make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=$jobs \
    "${test_vars[@]}" "${run_cmd[@]}" > "$copy/run.log" 2>&1
  local rc=$?
  # A selection that names no case fails the suite without running anything, which is no kill
  if [ $rc -eq 124 ]; then
    verdict=timeout
  elif grep -q "no test matches" "$copy/run.log"; then
    verdict=no-test
  elif [ $rc -ne 0 ]; then
    verdict=killed
  else
    verdict=survived
  fi
  # A killed row keeps only its test log
  if [ "$verdict" = killed ]; then mv "$copy/run.log" "$work/$id.run.log"; rm -rf "$copy"; fi
  echo "$id $unit $verdict $((SECONDS - start)) s"
}

# One proof: prints "ID FINGERPRINT RESULT SECONDS", the fingerprint being that of the files
# it read, and records the line in the status file at once, so an interrupted run keeps the
# proofs that ended
prove_one() {
  local id=$1 unit file line cls op old new test start=$SECONDS target result=FAIL row
  IFS=$'\t' read -r _ unit file line cls op old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if target=$(make_copy "$id" "$file" "$line" "$old" "$new"); then
    if bash "$root/dv/mutants/equiv.sh" "$id" "$target" "$work/$id/equiv"; then result=PASS; fi
  else
    result=line-gone
  fi
  [ $result = PASS ] && rm -rf "$work/$id"
  row=$(printf '%s\t%s\t%s\t%s' "$id" "$(bash "$root/dv/mutants/equiv.sh" --fingerprint "$id")" \
        "$result" "$((SECONDS - start))")
  (
    flock 9
    {
      echo "# id	fingerprint	result	seconds (written by make mutants-equiv)"
      { grep -v '^#' "$status" 2>/dev/null; echo "$row"; } |
        awk -F'\t' '{ row[$1] = $0 } END { for (id in row) print row[id] }' | sort
    } > "$status.new"
    mv "$status.new" "$status"
  ) 9> "$work/status.lock"
  echo "$row"
}
export -f run_one prove_one make_copy line_present has_proof is_waived
export root table waivers narrow status work limit jobs

# EQUIVALENCE PROOFS
if [ "${1:-}" = --equiv ]; then
  shift
  ids=${*:-$(awk -F'\t' 'NR > 1 { print $1 }' "$table" | while read -r id; do
    if has_proof "$id"; then echo "$id"; fi; done)}
  # The longest proofs of the last run first, each eqy run on one core
  ids=$(for id in $ids; do
          seconds=$(awk -F'\t' -v id="$id" '$1 == id { print $4 }' "$status" 2>/dev/null)
          echo "${seconds:-0} $id"
        done | sort -rn | awk '{ print $2 }')
  export EQUIV_JOBS=${EQUIV_JOBS:-1}
  xargs -r -P "$workers" -n 1 bash -c 'prove_one "$0"' <<<"$ids" | tee "$work/equiv.txt"
  proved=$(awk -F'\t' '$3 == "PASS"' "$work/equiv.txt" | wc -l)
  echo "mutants-equiv: $proved proved, $(( $(wc -w <<<"$ids") - proved )) not proved"
  [ "$proved" -eq "$(wc -w <<<"$ids")" ]
  exit
fi

# ROWS TO RUN
# In the order of the units given, so the costly units go first
ids=$(for unit in ${*:-$(awk -F'\t' 'NR > 1 { print $2 }' "$table" | awk '!seen[$0]++')}; do
  awk -F'\t' -v unit="$unit" 'NR > 1 && $2 == unit { print $1 }' "$table"; done)
# MUTANT_IDS narrows the rows of those units to the given ones
if [ -n "${MUTANT_IDS:-}" ]; then
  ids=$(grep -xF -f <(tr ' ' '\n' <<<"$MUTANT_IDS") <<<"$ids" || true)
fi
if [ -z "$ids" ]; then
  echo "mutants: no row for units: $* ${MUTANT_IDS:+(rows $MUTANT_IDS)}"
  exit 1
fi

xargs -r -P "$workers" -n 1 bash -c 'run_one "$0"' <<<"$ids" | tee "$work/results.txt"

verdicts=$(awk '{ print $3 }' "$work/results.txt")
count() { grep -cx "$1" <<<"$verdicts"; }
total=$(wc -w <<<"$ids"); reported=$(wc -l < "$work/results.txt")
unproved=$(( $(count proof-missing) + $(count proof-stale) + $(count proof-failed) ))
echo "mutants: $(count killed) killed, $(count equivalent-not-rerun) equivalent by committed proof" \
  "(not rerun), $(count survived) survived, $(count timeout) timed out, $(count waived-not-run)" \
  "waived (not run), $unproved without a valid proof," \
  "$(( $(count no-build) + $(count line-gone) )) dropped, $(count no-test) without their test"
[ "$reported" -eq "$total" ] && [ "$(count survived)" -eq 0 ] && [ "$(count timeout)" -eq 0 ] &&
  [ "$unproved" -eq 0 ] && [ "$(count no-test)" -eq 0 ]
