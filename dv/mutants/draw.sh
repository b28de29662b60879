#!/usr/bin/env bash
# Draw one-line mutants for a unit
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 UNIT TARGET COUNT FILE..." >&2
  exit 2
fi
unit=$1
target=$2
count=$3
shift 3
table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
# With DRAW_SINCE set to a revision, only lines added or changed since it are drawn
since=${DRAW_SINCE:-}
control='valid|ready|state|count|credit|pending|full|empty|last|rst|reset|enable|_en\b'

# Fault operators as sed expressions, in a fixed order
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ && / || /'
  's/ || / \&\& /'
  's/ + 1/ - 1/'
  's/ - 1/ + 1/'
  's/ < / <= /'
  's/ > / >= /'
  "s/1'b0/1'b1/"
  "s/1'b1/1'b0/"
  "s/'0/'1/"
  "s/'1/'0/"
  's/~//'
  's/!\([a-z(]\)/\1/'
  's/\[\([a-z_][a-z0-9_]*\)\]/[\1 + 1]/'
  's/\[0\]/[1]/'
)

# List logic lines, leaving out comments, declarations and assertions
candidates() {
  local file
  for file in "$@"; do
    awk -v file="$file" '
      /^`ifndef SYNTHESIS/ { skip = 1 }
      skip { if (/^`endif/) skip = 0; next }
      /^[ \t]*(\/\/|$)/ { next }
      /^[ \t]*(module|endmodule|parameter|localparam|input|output|logic|bit|int|typedef|import|function|endfunction|genvar|`)/ { next }
      /assert|assume|cover|property/ { next }
      { sub(/^[ \t]+/, ""); print file "\t" FNR "\t" $0 }
    ' "$file"
  done
}

# Pick an operator that changes the line
mutate() {
  local text=$1 operator new
  for operator in $(printf '%s\n' "${!operators[@]}" | shuf); do
    new=$(printf '%s\n' "$text" | sed "${operators[$operator]}")
    if [ "$new" != "$text" ]; then
      printf '%s\n' "$new"
      return 0
    fi
  done
  return 1
}

next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
# List the line numbers of a file that changed since a revision
changed_lines() {
  git diff -U0 "$since" -- "$1" | awk '/^@@/ {
    split($3, range, ",")
    start = substr(range[1], 2) + 0
    length_ = (2 in range) ? range[2] + 0 : 1
    for (n = start; n < start + length_; n++) print n
  }'
}

all=$(candidates "$@")
if [ -n "$since" ]; then
  keep=$(for file in "$@"; do changed_lines "$file" | sed "s#^#$file\t#"; done)
  all=$(printf '%s\n' "$all" | awk -F'\t' 'NR == FNR { changed[$1 "\t" $2] = 1; next }
    ($1 "\t" $2) in changed' <(printf '%s\n' "$keep") -)
fi
half=$(((count + 1) / 2))
drawn=0

for kind in control data; do
  want=$([ "$kind" = control ] && echo "$half" || echo $((count - half)))
  if [ "$kind" = control ]; then
    lines=$(printf '%s\n' "$all" | grep -P "\t[0-9]+\t.*($control)" || true)
  else
    lines=$(printf '%s\n' "$all" | grep -v -P "\t[0-9]+\t.*($control)" || true)
  fi
  taken=0
  while IFS=$'\t' read -r file line text; do
    [ "$taken" -lt "$want" ] || break
    new=$(mutate "$text") || continue
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" "$text" "$new" "$target" >> "$table"
    echo "draw: m$(printf %03d "$next_id") $kind $file:$line"
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done < <(printf '%s\n' "$lines" | grep . | shuf)
  drawn=$((drawn + taken))
done

echo "draw: $drawn of $count rows added to $table"
[ "$drawn" -eq "$count" ]
