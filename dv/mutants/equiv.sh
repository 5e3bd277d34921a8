#!/usr/bin/env bash
# Prove one surviving mutant equivalent with eqy: equiv.sh ID WORKDIR
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1; work=$2
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
file=$(cut -f3 <<<"$row"); line=$(cut -f4 <<<"$row"); new=$(cut -f8 <<<"$row")
top=$(basename "$file" .v)
rm -rf "$work"; mkdir -p "$work"
cp "$root/$file" "$work/gold.v"
cp "$root/$file" "$work/gate.v"
NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$work/gate.v"
sed "s/@TOP@/$top/g; s#@INC@#$root/rtl/include#g; s#@RTL@#$root/rtl#g" \
  "$root/dv/mutants/equiv/$id.eqy" > "$work/$id.eqy"
cd "$work" && eqy -j "$(nproc)" -f "$id.eqy" > eqy.log 2>&1
