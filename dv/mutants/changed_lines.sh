#!/usr/bin/env bash
# Print "path:line" for every line of the given files at HEAD that was added or changed since
# BASE, for draw.sh's DRAW_LINES.
# usage: changed_lines.sh BASE FILE...
set -euo pipefail
base=$1; shift
for f in "$@"; do
  git diff --no-color -U0 "$base" HEAD -- "$f" |
    awk -v f="$f" '/^@@/ {
      split($3, span, ",")
      first = substr(span[1], 2); count = (2 in span) ? span[2] : 1
      for (n = first; n < first + count; n++) print f ":" n
    }'
done
