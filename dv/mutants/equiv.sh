#!/usr/bin/env bash
# Prove one surviving mutant equivalent: equiv.sh ID MUTATED_FILE WORKDIR
# The mutated file comes from run.sh, which has already located and changed the line.
# A row with an .eqy file is proved by eqy. A row with an .sby file differs
# only in a reset value or in a value that the logic around the module ignores, which eqy cannot
# take because its partitions start from an undefined state and end at the module's ports, so it
# is proved by SymbiYosys on a miter that starts in reset. The miter takes either the renamed
# module (gate.v) or the mutated file under its own name (mutated.v).
# equiv.sh --fingerprint ID prints a hash of every file the proof reads: the row's file, the
# include folder, the proof's own files and the RTL files they name.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)

if [ "${1:-}" = --fingerprint ]; then
  id=$2
  file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$root/dv/mutants/mutants.tsv")
  cd "$root"
  proof_files=$(ls dv/mutants/equiv/"$id".* dv/mutants/equiv/"${id}"_* 2>/dev/null || true)
  named=$(grep -ohE '@PROOFS@/[A-Za-z0-9_.]+' $proof_files | sed 's#@PROOFS@#dv/mutants/equiv#' | sort -u || true)
  rtl=$(grep -ohE '(@RTL@|rtl)/[A-Za-z0-9_/]+\.vh?' $proof_files $named | sed 's#@RTL@#rtl#' | sort -u || true)
  for f in "$file" rtl/include/* $proof_files $named $rtl; do echo "$f"; done | sort -u |
    while read -r f; do echo "$f $(sha256sum < "$f" | cut -c1-64)"; done | sha256sum | cut -c1-16
  exit
fi
id=$1; mutated=$2; work=$3
file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$root/dv/mutants/mutants.tsv")
top=$(basename "$file" .v)
proofs=$root/dv/mutants/equiv
rm -rf "$work"; mkdir -p "$work"
cp "$root/$file" "$work/gold.v"

if [ -f "$proofs/$id.eqy" ]; then
  cp "$mutated" "$work/gate.v"
  sed "s/@TOP@/$top/g; s#@INC@#$root/rtl/include#g; s#@RTL@#$root/rtl#g" \
    "$proofs/$id.eqy" > "$work/$id.eqy"
  cd "$work" && eqy -j "${EQUIV_JOBS:-$(nproc)}" -f "$id.eqy" > eqy.log 2>&1
elif [ -f "$proofs/$id.sby" ]; then
  sed "s/^module $top\b/module ${top}_mutant/" "$mutated" > "$work/gate.v"
  grep -q "^module ${top}_mutant" "$work/gate.v" || { echo "$id: module $top not found"; exit 1; }
  cp "$mutated" "$work/mutated.v"
  if [ -f "$proofs/${id}_miter.sv" ]; then cp "$proofs/${id}_miter.sv" "$work/miter.sv"; fi
  sed "s#@INC@#$root/rtl/include#g; s#@RTL@#$root/rtl#g; s#@PROOFS@#$proofs#g" \
    "$proofs/$id.sby" > "$work/$id.sby"
  cd "$work" && sby -f "$id.sby" > sby.log 2>&1
  [ "$(awk '{ print $1 }' "$id/status")" = PASS ]
else
  echo "$id: no proof"; exit 1
fi
