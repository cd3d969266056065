#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# draw_mutants.sh : draw mutant lines of one unit into the table
# -----------------------------------------------------------------------------
# usage: draw_mutants.sh UNIT COUNT TESTS
# TESTS maps file names to the test that must catch a fault there, as
# comma-separated pairs "pattern=test", first matching pattern wins, "*" last.
set -eu
unit=$1
count=$2
tests=$3

test_for() {
  local file=$1 pair pattern
  IFS=',' read -ra pairs <<< "$tests"
  for pair in "${pairs[@]}"; do
    pattern=${pair%%=*}
    if [ "$pattern" = "*" ] || [[ "$file" == *"$pattern"* ]]; then
      echo "${pair#*=}"
      return
    fi
  done
}
table=dv/mutants.tsv
seed_file=$(mktemp)
trap 'rm -f "$seed_file" "$seed_file".*' EXIT

# fixed seed per unit, so a draw can be repeated
yes "$unit" | head -c 65536 > "$seed_file"

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
# ids continue after the highest, because rows whose line is gone leave the table
last_id=$(tail -n +2 "$table" | cut -f1 | tr -d "M" | sort -n | tail -n 1)
next_id=$(( ${last_id:-0} + 1 ))

# candidate lines: code only, no declarations, comments, assertions or reset
# branches, whose inversion only shows that the block leaves reset
grep -n -H -E '[-+&|!=<>~]|1.b[01]' rtl/"$unit"/*.sv \
  | grep -v -E '^\S+:[0-9]+:\s*(//|`|input|output|logic|localparam|parameter|typedef|import|module|end)' \
  | grep -v -E 'TG_ASSERT|TG_COVER|\$error|\$fatal' \
  | grep -v -E 'if \(!rst_n[io]?\)' > "$seed_file".all || true

# control lines steer state, the rest is datapath
grep -E '\b(if|else|case|state|valid|ready|req|grant|pending|busy|done|count|enable|_en)\b' \
  "$seed_file".all > "$seed_file".control || true
grep -v -x -F -f "$seed_file".control "$seed_file".all > "$seed_file".data || true

half=$(( (count + 1) / 2 ))

# fixed operator list, first match on the line wins
operators=(
  '==|!='  '!=|=='  '>=|>'  '&&|||'  '|||&&'  ' + | - '  ' - | + '
  "1'b1|1'b0"  "1'b0|1'b1"  '~|'  '!|'  ' < | <= '  ' > | >= '
)

# draw lines in shuffled order until the quota of faults is met
draw() {
  local kind=$1 quota=$2 list=$3 taken=0 entry file line old new from to op
  while IFS= read -r entry && [ "$taken" -lt "$quota" ]; do
    file=${entry%%:*}
    entry=${entry#*:}
    line=${entry%%:*}
    old=${entry#*:}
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
    # a line already in the table is not drawn twice
    if cut -f3,4 "$table" | grep -q -x -F "$file	$line"; then
      continue
    fi
    test=$(test_for "$file")
    [ -n "$test" ] || continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$unit" "$file" "$line" "$kind" \
      "$old" "$new" "$test" >> "$table"
    next_id=$(( next_id + 1 ))
    taken=$(( taken + 1 ))
  done < <(shuf --random-source="$seed_file" "$list")
}

draw control "$half" "$seed_file".control
draw data $(( count - half )) "$seed_file".data
