#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# draw_mutants.sh : draw mutant lines of one unit into the table
# -----------------------------------------------------------------------------
# usage: draw_mutants.sh UNIT COUNT TEST
set -euo pipefail
unit=$1
count=$2
test=$3
table=dv/mutants.tsv
seed_file=$(mktemp)
trap 'rm -f "$seed_file" "$seed_file".*' EXIT

# fixed seed per unit, so a draw can be repeated
yes "$unit" | head -c 65536 > "$seed_file"

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
next_id=$(( $(tail -n +2 "$table" | wc -l) + 1 ))

# candidate lines: code only, no declarations, comments or assertions
grep -n -H -E '[-+&|!=<>~]|1.b[01]' rtl/"$unit"/*.sv \
  | grep -v -E '^\S+:[0-9]+:\s*(//|`|input|output|logic|localparam|parameter|typedef|import|module|end)' \
  | grep -v -E 'TG_ASSERT|TG_COVER|\$error|\$fatal' > "$seed_file".all || true

# control lines steer state, the rest is datapath
grep -E '\b(if|else|case|state|valid|ready|req|grant|pending|busy|done|count|enable|_en)\b' \
  "$seed_file".all > "$seed_file".control || true
grep -v -x -F -f "$seed_file".control "$seed_file".all > "$seed_file".data || true

half=$(( (count + 1) / 2 ))
{
  shuf --random-source="$seed_file" "$seed_file".control | head -n "$half" | sed 's/^/control:/'
  shuf --random-source="$seed_file" "$seed_file".data | head -n $(( count - half )) | sed 's/^/data:/'
} > "$seed_file".drawn

# fixed operator list, first match on the line wins
operators=(
  '==|!='  '!=|=='  '<=|<'  '>=|>'  '&&|||'  '|||&&'  ' + | - '  ' - | + '
  "1'b1|1'b0"  "1'b0|1'b1"  '~|'  '!|'  ' < | <= '  ' > | >= '
)

while IFS= read -r entry; do
  kind=${entry%%:*}
  rest=${entry#*:}
  file=${rest%%:*}
  rest=${rest#*:}
  line=${rest%%:*}
  old=${rest#*:}
  new=""
  for op in "${operators[@]}"; do
    from=${op%%|*}
    to=${op#*|}
    [ "$op" = '&&|||' ] && { from='&&'; to='||'; }
    [ "$op" = '|||&&' ] && { from='||'; to='&&'; }
    if [[ "$old" == *"$from"* ]]; then
      new=${old/"$from"/"$to"}
      break
    fi
  done
  [ -n "$new" ] || continue
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$unit" "$file" "$line" "$kind" \
    "$old" "$new" "$test" >> "$table"
  next_id=$(( next_id + 1 ))
done < "$seed_file".drawn
