#!/usr/bin/env bash
# Prove one surviving mutant equivalent with eqy: equiv.sh ID MUTATED_FILE WORKDIR
# The mutated file comes from run.sh, which has already located and changed the line.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1; mutated=$2; work=$3
file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$root/dv/mutants/mutants.tsv")
top=$(basename "$file" .v)
rm -rf "$work"; mkdir -p "$work"
cp "$root/$file" "$work/gold.v"
cp "$mutated" "$work/gate.v"
sed "s/@TOP@/$top/g; s#@INC@#$root/rtl/include#g; s#@RTL@#$root/rtl#g" \
  "$root/dv/mutants/equiv/$id.eqy" > "$work/$id.eqy"
cd "$work" && eqy -j "$(nproc)" -f "$id.eqy" > eqy.log 2>&1
