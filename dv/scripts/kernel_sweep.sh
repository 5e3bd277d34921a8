#!/usr/bin/env bash
# Run the kernel case at several code placements and seeds and report the warm rate of each.
# usage: kernel_sweep.sh BUILD_DIR RUN_TABLE JOBS
# Each table line is NAME|PLACEMENT|SEED|PLUSARGS. The program of a run is the +hex of its
# plusargs, and its symbol table sits beside it with the suffix .sym.
set -uo pipefail
build=$1; table=$2; jobs=$3
cd "$build" || exit 1
rm -rf sweep
mkdir -p sweep

run_one() {
  local name=$1 placement=$2 seed=$3 args=$4 log=sweep/$1.log program main
  # shellcheck disable=SC2086  # plusargs are split on spaces
  ./obj/tb_cluster +verilator+seed+"$seed" +seed="$seed" $args > "$log" 2>&1
  echo "exit $?" >> "$log"
  program=$(sed -E 's/.*\+hex=([^ ]*)\.hex.*/\1/' <<< "$args")
  main=$(awk '$3 == "main" { print $1 }' "$program.sym")
  printf '%s|%s|%s|%s\n' "$name" "$placement" "$seed" "${main:-none}" > "sweep/$name.run"
}
export -f run_one

# RUNS
names=()
while IFS='|' read -r name placement seed args; do
  names+=("$name")
  printf '%s\0%s\0%s\0%s\0' "$name" "$placement" "$seed" "$args"
done < "$table" > sweep/runs.args
xargs -0 -n 4 -P "$jobs" bash -c 'run_one "$@"' _ < sweep/runs.args

# REPORT
# The rate is worked out again from the span, because the testbench rounds it to 0.1%.
printf '%-9s %-4s %-10s %-10s %-8s %-16s %s\n' placement seed main "warm span" rate outputs case
runs=0; broken=0; below=0; low_span=0; high_span=0; worst=""; total_macs=0; goal=0
for name in "${names[@]}"; do
  runs=$((runs + 1))
  log=sweep/$name.log
  IFS='|' read -r _ placement seed main < "sweep/$name.run" 2> /dev/null || {
    echo "$name: no result"; broken=$((broken + 1)); continue; }
  read -r macs span target < <(sed -nE \
    's/^RATE warm kernel: ([0-9]+) MACs over ([0-9]+) cycles.*\(target ([0-9]+)%\).*/\1 \2 \3/p' \
    "$log")
  read -r checked mismatches < <(sed -nE \
    's/.*checked ([0-9]+) words against the model, ([0-9]+) mismatches.*/\1 \2/p' "$log")
  if grep -q "^exit 0$" "$log" && grep -qE "^top: [1-9][0-9]* passed, 0 failed" "$log" && \
     ! grep -qE "^CASE [^ ]+: FAIL" "$log"; then
    result=pass
  else
    result=fail
  fi
  if [ -z "${span:-}" ] || [ -z "${checked:-}" ]; then
    printf '%-9s %-4s %-10s %s\n' "$placement" "$seed" "$main" \
      "no rate or no output check, log $build/$log"
    grep -m1 -E '%Error|ERROR' "$log"
    broken=$((broken + 1)); continue
  fi
  total_macs=$macs; goal=$target
  rate=$(awk -v m="$macs" -v s="$span" 'BEGIN { printf "%.2f", 100 * m / (64 * s) }')
  if [ "$mismatches" -eq 0 ] && [ "$checked" -gt 0 ]; then
    outputs="match ($checked)"
  else
    outputs="$mismatches of $checked differ"; broken=$((broken + 1))
  fi
  printf '%-9s %-4s %-10s %-10s %-8s %-16s %s\n' "$placement" "$seed" "$main" "$span" "$rate%" \
    "$outputs" "$result"
  awk -v r="$rate" -v t="$target" 'BEGIN { exit !(r < t) }' && below=$((below + 1))
  if [ "$low_span" -eq 0 ] || [ "$span" -lt "$low_span" ]; then low_span=$span; fi
  if [ "$span" -gt "$high_span" ]; then
    high_span=$span; worst="placement $placement, seed $seed"
  fi
  unset span checked
done

if [ "$high_span" -gt 0 ]; then
  minimum=$(awk -v m="$total_macs" -v s="$high_span" 'BEGIN { printf "%.2f", 100 * m / (64 * s) }')
  echo "kernel-sweep: $runs runs, warm span $low_span to $high_span cycles, minimum rate" \
       "$minimum% ($worst), $below below the $goal% target, $broken without a result or" \
       "with outputs that differ"
else
  echo "kernel-sweep: $runs runs, none with a result"
fi
[ "$broken" -eq 0 ] && [ "$below" -eq 0 ] && [ "$high_span" -gt 0 ]
