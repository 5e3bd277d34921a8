#!/usr/bin/env bash
# Run the top-level cases of a table several at a time and report them in table order.
# usage: run_top.sh BUILD_DIR CASE_TABLE JOBS SEED
# Each table line is NAME|PLUSARGS|SPIKE|SPIKE_OPTIONS, where SPIKE gives the harts Spike runs,
# the harts compared (hex) and the Spike steps, or is empty for no commit comparison.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1; table=$(realpath -e "$2") || { echo "top: 0 passed, 1 failed (no case table $2)"; exit 1; }
jobs=$3; seed=$4
python=${PYTHON:-python3}
# COV_PREFIX, when set, names each case's coverage data file (prefix, case name, .dat)
cov_prefix=${COV_PREFIX:-}
cd "$build" || exit 1
rm -rf result
mkdir -p commit result

run_case() {
  local name=$1 args=$2 spike=$3 spike_options=$4 start=$SECONDS rc harts mask steps program
  local out=result/$name
  if [ -z "$args" ]; then
    echo "CASE $name: FAIL (no such test)" > "$out"; return
  fi
  [ -n "$spike" ] && args="$args +commit_log=commit/${name}_hart +vec_log=commit/${name}_vec \
    +state_log=commit/${name}_state.txt"
  [ -n "$cov_prefix" ] && args="$args +verilator+coverage+file+$cov_prefix$name.dat"
  # Every unreset register and memory starts from random values that the seed fixes.
  # shellcheck disable=SC2086  # plusargs are split on spaces
  ./obj/tb_cluster +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" $args \
    > "$name.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && [ -n "$spike" ]; then
    read -r harts mask steps <<< "$spike"
    program=$(sed -E 's/.*\+hex=([^ ]*).*/\1/' <<< "$args")
    # shellcheck disable=SC2086
    "$python" "$root/dv/tb/tri_spike.py" "${program%.hex}.elf" --harts "$harts" --hart-mask "$mask" \
      --steps "$steps" --rtl-prefix "commit/${name}_hart" --vec-prefix "commit/${name}_vec" \
      --state-log "commit/${name}_state.txt" --name "$name" $spike_options >> "$name.log" 2>&1 || rc=1
  fi
  {
    grep -E '^(LATENCY|BARRIER|BANDWIDTH|RATE|DMA abort|DMA window|ORDER|WORKLOAD|QUADS|HOLD)' "$name.log"
    # The testbench ends with exit code 0 whatever its result, so its own
    # summary line must show the pass.
    if [ $rc -eq 0 ] && grep -qE "^top: [1-9][0-9]* passed, 0 failed" "$name.log" && \
       ! grep -qE "^CASE [^ ]+: FAIL" "$name.log"; then
      echo "CASE $name: PASS ($((SECONDS - start)) s)"
    else
      echo "CASE $name: FAIL (exit $rc, log $build/$name.log)"
      grep -m3 ERROR "$name.log"
    fi
  } > "$out"
}
export -f run_case
export seed python root build cov_prefix

# CASES
names=()
while IFS='|' read -r name args spike spike_options; do
  names+=("$name")
  printf '%s\0%s\0%s\0%s\0' "$name" "$args" "$spike" "$spike_options"
done < "$table" > cases.args
if [ ${#names[@]} -eq 0 ]; then
  echo "top: 0 passed, 1 failed (no case in $table)"; exit 1
fi
xargs -0 -n 4 -P "$jobs" bash -c 'run_case "$@"' _ < cases.args

# REPORT
passed=0; failed=0
for name in "${names[@]}"; do
  if [ ! -f "result/$name" ]; then
    echo "CASE $name: FAIL (no result)"; failed=$((failed + 1)); continue
  fi
  cat "result/$name"
  if grep -q "^CASE $name: PASS" "result/$name"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done
echo "top: $passed passed, $failed failed"
[ $failed -eq 0 ]
