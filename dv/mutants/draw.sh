#!/usr/bin/env bash
# Draws mutant rows for the named units and appends them to mutants.tsv.
# Usage: dv/mutants/draw.sh SEED COUNT unit[:test] ...
# Lines are drawn with shuf from each unit's logic lines, half from control
# logic and half from data logic; the fault is picked from a fixed operator list.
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
trap 'rm -f "$pool"' EXIT

for spec in "$@"; do
  unit=${spec%%:*}
  test=${spec#*:}
  [ "$test" != "$spec" ] || test=test-$unit
  : >"$pool"
  for file in rtl/"$unit"/*.sv; do
    case $file in *_pkg.sv) continue ;; esac
    # Logic lines up to the assertion section, no declarations or comments
    awk -v f="$file" '
      /^ *\/\/ *[Aa]ssertions/ { stop = 1 }
      stop { next }
      /^ *(\/\/|$)/ { next }
      /^ *(module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|wire|function|endfunction|`)/ { next }
      /(<=|=) *([0-9]*'"'"'[bdh]?[0-9a-fA-F_]+|'"'"'[01]) *;/ { next }
      /(==|!=|&&|\|\||[&|^+~-]|<|>|1.b[01]|.[01]|\(!)/ {
        cls = ($0 ~ /valid|ready|state|count|done|busy|last|_q\b|if \(|case|idle|stop|error|full|empty|enable|_en/) ? "control" : "data"
        printf "%s\t%s\t%d\n", cls, f, FNR
      }' "$file" >>"$pool"
  done
  for cls in control data; do
    want=$((per_unit / 2))
    [ "$cls" = control ] && want=$((per_unit - per_unit / 2))
    grep -P "^$cls\t" "$pool" | shuf --random-source=<(random_source "$seed-$unit-$cls") |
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
  done
done
