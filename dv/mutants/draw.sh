#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table.
# usage: draw.sh UNIT TEST COUNT SEED FILE...
# DRAW_LINES may name a file of "path:line" entries (from changed_lines.sh): a FILE that
# appears in it is limited to its listed lines, and every other FILE is drawn whole.
set -euo pipefail
unit=$1; test=$2; count=$3; seed=$4; shift 4
table=$(dirname "$0")/mutants.tsv
[ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' > "$table"

seeded() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null; }

# Candidate lines: code only, no declarations, comments or port lists
candidates=$(mktemp)
for f in "$@"; do
  awk -v f="$f" '
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(input|output|inout|wire|reg|localparam|parameter|module|endmodule|`|genvar|integer)/ { next }
    /(==|!=|&&|\|\||<=|>=|[^<]<[^<=]|[^>]>[^>=]|\+|-|~|!|1.b[01]|\?)/ {
      cls = ($0 ~ /(if[[:space:]]*\(|case|_valid|_ready|state|_en\b|grant|_reg[[:space:]]*<=[[:space:]]*1.b|\? )/) ? "control" : "data"
      printf "%s\t%d\t%s\n", f, NR, cls
    }' "$f"
done > "$candidates"
if [ -n "${DRAW_LINES:-}" ]; then
  awk -F'\t' 'NR == FNR { split($0, at, ":"); limited[at[1]] = 1; allowed[$0] = 1; next }
    !($1 in limited) || (($1 ":" $2) in allowed)' "$DRAW_LINES" "$candidates" > "$candidates.lines"
  mv "$candidates.lines" "$candidates"
fi

half=$(( count / 2 ))
pick() {
  grep -P "\t$1\$" "$candidates" | shuf --random-source=<(seeded "$seed-$1") || true
}

# Fixed operator list, tried in a seeded order until one applies
operators=(eq_ne ne_eq and_or or_and lt_le le_lt gt_ge ge_gt plus_minus minus_plus one_zero zero_one not_drop cond_swap)
apply_op() {
  local op=$1 text=$2
  case $op in
    eq_ne)      sed -E '0,/==/s//!=/' <<<"$text" ;;
    ne_eq)      sed -E '0,/!=/s//==/' <<<"$text" ;;
    and_or)     sed -E '0,/&&/s//||/' <<<"$text" ;;
    or_and)     sed -E '0,/\|\|/s//\&\&/' <<<"$text" ;;
    lt_le)      sed -E '0,/([^<])<([^<=])/s//\1<=\2/' <<<"$text" ;;
    le_lt)      grep -qE '(\bif\b|\bassign\b|\?).*[^<]<=' <<<"$text" && sed -E '0,/([^<])<=/s//\1</' <<<"$text" || cat <<<"$text" ;;
    gt_ge)      sed -E '0,/([^>-])>([^>=])/s//\1>=\2/' <<<"$text" ;;
    ge_gt)      sed -E '0,/>=/s//>/' <<<"$text" ;;
    plus_minus) sed -E '0,/ \+ /s// - /' <<<"$text" ;;
    minus_plus) sed -E '0,/ - /s// + /' <<<"$text" ;;
    one_zero)   sed -E "0,/1'b1/s//1'b0/" <<<"$text" ;;
    zero_one)   sed -E "0,/1'b0/s//1'b1/" <<<"$text" ;;
    not_drop)   sed -E '0,/([^!=])!([^=])/s//\1\2/' <<<"$text" ;;
    cond_swap)  sed -E '0,/\? ([^:;]+) : ([^;]+);/s//? \2 : \1;/' <<<"$text" ;;
  esac
}

# Rows that left the table keep their numbers, so new rows start after the highest one
next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sed "s/^0*//" | sort -n | tail -1) + 1 ))
n=0
taken_control=0; taken_data=0
{ pick control; pick data; } | while IFS=$'\t' read -r file line cls; do
  if [ "$cls" = control ]; then [ $taken_control -lt $half ] || continue; else [ $taken_data -lt $(( count - half )) ] || continue; fi
  old=$(sed -n "${line}p" "$file")
  new=$old; chosen=
  for op in $(printf '%s\n' "${operators[@]}" | shuf --random-source=<(seeded "$seed-$file-$line")); do
    cand=$(apply_op "$op" "$old")
    if [ "$cand" != "$old" ]; then new=$cand; chosen=$op; break; fi
  done
  [ -n "$chosen" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(( next_id + n ))" "$unit" "$file" "$line" "$cls" "$chosen" \
    "$old" "$new" "$test" >> "$table"
  n=$(( n + 1 ))
  if [ "$cls" = control ]; then taken_control=$(( taken_control + 1 )); else taken_data=$(( taken_data + 1 )); fi
done
rm -f "$candidates"
