#!/usr/bin/env bash
# Build and run each named testbench; failures listed in dv/known_failures.txt do not fail the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
known=$root/dv/known_failures.txt
build=${BUILD:-$root/build}
passed=0; failed=0; known_failed=0

is_known() { [ -f "$known" ] && grep -v '^#' "$known" | awk '{print $1" "$2}' | grep -qxF "$1 $2"; }

# Every run writes its coverage data afresh
rm -rf "$build/cov"

if [ $# -eq 0 ]; then
  echo "no testbench is listed in dv/ci_units.txt"
  echo "test: 0 passed, 1 failed"
  exit 1
fi

# An entry NAME runs the testbench dv/unit/NAME; an entry test-NAME runs that
# make target, which builds and runs a whole suite. Entries run several at a time, in the
# order given, so the longest should come first; each leaves its exit code in a file. A suite
# spreads its own cases over the cores and a unit testbench builds on one, so the cores stay
# busy until the last entry ends.
cores=${JOBS:-$(nproc)}
workers=${TEST_WORKERS:-$cores}
mkdir -p "$build/suite"
run_entry() {
  local unit=$1 rc start=$SECONDS
  if [[ $unit == test-* ]]; then
    make -C "$root" --no-print-directory JOBS="$cores" "$unit" > "$build/suite/$unit.log" 2>&1
    rc=$?
  else
    mkdir -p "$build/unit/$unit"
    if ! make -C "$root" --no-print-directory JOBS=1 "build-unit-$unit" \
         > "$build/unit/$unit/make.log" 2>&1; then
      echo build > "$build/suite/$unit.rc"; return
    fi
    make -C "$root" --no-print-directory "run-unit-$unit" > /dev/null 2>&1
    rc=$?
  fi
  echo $rc > "$build/suite/$unit.rc"
  times > "$build/suite/$unit.cpu"
  echo "$unit: $((SECONDS - start)) s, CPU user and system $(tail -1 "$build/suite/$unit.cpu")" >&2
}
export -f run_entry
export root build cores
rm -f "$build"/suite/*.rc
printf '%s\n' "$@" | xargs -r -P "$workers" -n 1 bash -c 'run_entry "$0"'

for unit in "$@"; do
  rc=$(cat "$build/suite/$unit.rc" 2>/dev/null || echo missing)
  if [ "$rc" = build ]; then
    echo "$unit: build failed"; tail -20 "$build/unit/$unit/make.log"; failed=$((failed+1)); continue
  fi
  if [ "$rc" = missing ]; then
    echo "$unit: no result"; failed=$((failed+1)); continue
  fi
  if [[ $unit == test-* ]]; then log=$build/suite/$unit.log; else log=$build/unit/$unit/run.log; fi
  closing=$(grep -E '^[A-Za-z_-]+: [0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  name=${unit#test-}
  if [ -z "$closing" ]; then
    echo "$unit: no closing line (exit $rc)"; tail -5 "$log"; failed=$((failed+1)); continue
  fi
  p=$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<<"$closing")
  f=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$closing")
  kf=0; uf=0
  while read -r case_name; do
    [ -n "$case_name" ] || continue
    if is_known "$name" "$case_name"; then kf=$((kf+1)); else uf=$((uf+1)); echo "$unit: FAIL $case_name"; fi
  done < <(grep -E '^(CASE [^ ]+: FAIL|FAIL [^ ]+)' "$log" | sed -E 's/^CASE ([^ ]+): FAIL.*/\1/; s/^FAIL ([^ ]+).*/\1/')
  # A failure count without named cases, or a bad exit without failures, counts as unexpected
  if [ "$f" -gt $((kf+uf)) ]; then uf=$((f - kf)); fi
  if [ $rc -ne 0 ] && [ "$f" -eq 0 ]; then uf=$((uf+1)); echo "$unit: exit $rc"; fi
  passed=$((passed+p)); failed=$((failed+uf)); known_failed=$((known_failed+kf))
  echo "$closing"
done

echo "known failures (listed in README, not counted below): $known_failed"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
