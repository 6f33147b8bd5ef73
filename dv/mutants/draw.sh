#!/usr/bin/env bash
# Draws mutant rows for the named units and appends them to mutants.tsv.
# Usage: [DRAW_LINES='file:first-last ...'] dv/mutants/draw.sh SEED COUNT unit[:test] ...
# Lines are drawn with shuf from each unit's logic lines, half from control
# logic and half from data logic; the fault is picked from a fixed operator list.
# DRAW_LINES keeps only the logic lines inside its ranges (file:line for one line),
# for example the lines that a change added.
set -euo pipefail
cd "$(dirname "$0")/../.."
seed=$1
count=$2
shift 2
table=dv/mutants/mutants.tsv

# Fixed operator list: pattern and replacement (first occurrence on the line)
operators=(
  ' == / != '
  ' != / == '
  ' && / || '
  ' || / && '
  ' & / | '
  ' | / & '
  ' ^ / | '
  ' + / - '
  ' - / + '
  ' < / >= '
  ' > / <= '
  "1'b1/1'b0"
  "1'b0/1'b1"
  " '0/ '1"
  " '1/ '0"
  '(!/('
  ' ~/ '
)

# Deterministic random bytes for shuf from a seed string
random_source() {
  python3 -c 'import random, sys; random.seed(sys.argv[1]); sys.stdout.buffer.write(random.randbytes(65536))' "$1" 2>/dev/null
}

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"
next_id=$(($(awk -F"\t" 'NR > 1 && $1 > max {max = $1} END {print max + 0}' "$table") + 1))
per_unit=$(((count + $# - 1) / $#))
pool=$(mktemp)
ranges=$(mktemp)
trap 'rm -f "$pool" "$pool.kept" "$ranges"' EXIT

# Line ranges as file, first, last
if [ -n "${DRAW_LINES+set}" ]; then
  while read -r range; do
    if [[ ! $range =~ ^([^:]+):([0-9]+)(-([0-9]+))?$ ]]; then
      echo "draw: range '$range' is not file:first-last"
      exit 1
    fi
    file=${BASH_REMATCH[1]#./}
    first=${BASH_REMATCH[2]}
    last=${BASH_REMATCH[4]:-$first}
    [ -f "$file" ] || { echo "draw: no file $file"; exit 1; }
    [ "$first" -ge 1 ] && [ "$first" -le "$last" ] || { echo "draw: empty range $range"; exit 1; }
    known=0
    for spec in "$@"; do
      [[ ${file%/*} == rtl/"${spec%%:*}" && $file == *.sv && $file != *_pkg.sv ]] && known=1
    done
    [ "$known" = 1 ] || { echo "draw: $file is in the pool of none of the named units"; exit 1; }
    printf '%s\t%d\t%d\n' "$file" "$first" "$last" >>"$ranges"
  done < <(tr -s ', \t' '\n\n\n' <<<"$DRAW_LINES" | grep .)
  # An empty list would draw from every line
  [ -s "$ranges" ] || { echo "draw: DRAW_LINES names no range"; exit 1; }
fi

for spec in "$@"; do
  unit=${spec%%:*}
  test=${spec#*:}
  [ "$test" != "$spec" ] || test=test-$unit
  : >"$pool"
  for file in rtl/"$unit"/*.sv; do
    case $file in *_pkg.sv) continue ;; esac
    # Logic lines up to the assertion section, no declarations or comments. The
    # end of a _q name is spelled out, because awk has no word boundary (\b is a
    # backspace to mawk and gawk).
    awk -v f="$file" '
      /^ *\/\/ *[Aa]ssertions/ { stop = 1 }
      stop { next }
      /^ *(\/\/|$)/ { next }
      /^ *(module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|wire|function|endfunction|`)/ { next }
      /(<=|=) *([0-9]*'"'"'[bdh]?[0-9a-fA-F_]+|'"'"'[01]) *;/ { next }
      /(==|!=|&&|\|\||[&|^+~-]|<|>|1.b[01]|.[01]|\(!)/ {
        cls = ($0 ~ /valid|ready|state|count|done|busy|last|_q([^A-Za-z0-9_$]|$)|if \(|case|idle|stop|error|full|empty|enable|_en/) ? "control" : "data"
        printf "%s\t%s\t%d\n", cls, f, FNR
      }' "$file" >>"$pool"
  done
  if [ -s "$ranges" ]; then
    awk -F'\t' 'NR == FNR { name[NR] = $1; first[NR] = $2; last[NR] = $3; n = NR; next }
      { for (i = 1; i <= n; i++) if ($2 == name[i] && $3 >= first[i] && $3 <= last[i]) { print; next } }' \
      "$ranges" "$pool" >"$pool.kept"
    mv "$pool.kept" "$pool"
    [ -s "$pool" ] || echo "draw: $unit: no logic line inside the ranges"
  fi
  for cls in control data; do
    want=$((per_unit / 2))
    [ "$cls" = control ] && want=$((per_unit - per_unit / 2))
    # A pool restricted to one class draws every row from it
    if ! grep -qP "^$cls\t" "$pool"; then
      want=0
    elif ! grep -qvP "^$cls\t" "$pool"; then
      want=$per_unit
    fi
    rows_before=$(wc -l <"$table")
    { grep -P "^$cls\t" "$pool" || true; } | shuf --random-source=<(random_source "$seed-$unit-$cls") |
      while IFS=$'\t' read -r class file line && [ "$want" -gt 0 ]; do
        text=$(sed -n "${line}p" "$file")
        mapfile -t usable < <(for op in "${operators[@]}"; do
          old=${op%%/*}
          [[ "$text" == *"$old"* ]] && echo "$op"
        done | shuf --random-source=<(random_source "$seed-$file-$line"))
        [ "${#usable[@]}" -gt 0 ] || continue
        op=${usable[0]}
        old=${op%%/*}
        new=${op#*/}
        mutated=${text/"$old"/"$new"}
        printf '%d\t%s\t%s\t%s\t%d\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
          "$text" "$mutated" "$test" >>"$table"
        next_id=$((next_id + 1))
        want=$((want - 1))
      done
    next_id=$(($(awk -F"\t" 'NR > 1 && $1 > max {max = $1} END {print max + 0}' "$table") + 1))
    drawn=$(($(wc -l <"$table") - rows_before))
    [ "$drawn" -ge "$want" ] || echo "draw: $unit $cls: $drawn of $want rows, the pool has no more lines that take an operator"
  done
done
