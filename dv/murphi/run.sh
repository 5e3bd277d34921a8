#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/model}
mkdir -p "$out"

for tool in rumur cc; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found"
    echo "model: 0 passed, 1 failed"
    exit 1
  fi
done

passed=0
failed=0

# check <name> <source> <expect: pass | fail> [message of the expected failure]
check() {
  local name=$1 source=$2 expect=$3 message=${4:-}
  local log=$out/$name.log
  if ! rumur "$source" -o "$out/$name.c" > "$out/$name.gen.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$out/$name.gen.log" 2>&1; then
    echo "$name: build failed"
    tail -5 "$out/$name.gen.log"
    failed=$((failed + 1))
    return
  fi
  local start=$SECONDS
  "$out/$name" > "$log" 2>&1
  local states
  states=$(grep -E '^\s+[0-9]+ states' "$log" | awk '{print $1}')
  if grep -q "No error found" "$log"; then
    result=pass
  elif grep -q "error(s) found" "$log"; then
    result=fail
  else
    result=crash
  fi
  if [ "$result" = fail ] && [ -n "$message" ] && ! grep -q "$message" "$log"; then
    result="fail for another property"
  fi
  if [ "$result" = "$expect" ]; then
    echo "$name: $result as expected, ${states:-?} states, $((SECONDS - start)) s"
    passed=$((passed + 1))
  else
    echo "$name: $result, expected $expect"
    grep -m3 -E "failed|not hit|rror" "$log"
    failed=$((failed + 1))
  fi
}

# variant <name> <source> <constant> <message>: one rule switched off
variant() {
  local name=$1 source=$2 constant=$3 message=$4
  sed "s/^  $constant: true;/  $constant: false;/" "$source" > "$out/$name.m"
  if ! grep -q "^  $constant: false;" "$out/$name.m"; then
    echo "$name: constant $constant not found"
    failed=$((failed + 1))
    return
  fi
  check "$name" "$out/$name.m" fail "$message"
}

msg=$root/dv/murphi/bank_msg.m
pipe=$root/dv/murphi/bank_pipe.m

check bank_msg "$msg" pass
check bank_pipe "$pipe" pass
variant bank_msg_sc_keeps_lr "$msg" SC_CLEARS_LOCAL_LR "SC outcome differs"
variant bank_pipe_no_rmw_cancel "$pipe" CANCEL_RMW_ON_WRITE "hold the acceptance order"
variant bank_pipe_draining_no_forward "$pipe" FORWARD_FROM_DRAINING "response data differs"
variant bank_pipe_correction_kept "$pipe" CORRECTION_DROP_ON_WRITE "hold the acceptance order"

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
