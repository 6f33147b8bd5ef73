#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs its test.
# Usage: dv/mutants/run.sh [unit ...]   (no unit: every row)
# A mutant is killed when its test fails a check, an assertion or the cycle
# watchdog. A build error or a wall-clock time-out is not a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-build}
case $build in
  /*) work=$build/mutants ;;
  *) work=$root/$build/mutants ;;
esac
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"

# One mutant: copy, apply, run, classify; prints "id<TAB>unit<TAB>result"
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$work/$id log current status result
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    # The line may have moved since the draw: use its one exact match, if any
    local matches
    matches=$(grep -nxF -- "$old" "$copy/$file" | cut -d: -f1)
    [ "$(echo "$matches" | grep -c .)" -eq 1 ] && line=$matches && current=$old
  fi
  if [ "$current" != "$old" ]; then
    result=line-gone
  else
    python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY
    log=$copy/run.log
    timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" "$test" BUILD="$copy/build" JOBS=2 >"$log" 2>&1
    status=$?
    if grep -qE "^%Error(-[A-Z]+)?: [^ ]+\.(sv|svh|v):[0-9]+:[0-9]+: " "$log" &&
      ! grep -qiE "assert|FAIL|watchdog|mismatch" "$log"; then
      result=no-build
    elif [ "$status" -ne 0 ] && grep -qiE "FAIL|assert|watchdog|mismatch|never finished" "$log"; then
      # A check or the cycle watchdog fired, even if a later run then hit the time-out
      result=killed
    elif [ "$status" -eq 124 ]; then
      result=timeout
    elif [ "$status" -ne 0 ]; then
      result=error
    else
      result=survived
    fi
  fi
  [ "$result" = killed ] && rm -rf "$copy"
  printf '%s\t%s\t%s\n' "$id" "$unit" "$result"
}
export -f run_one
export root work

units=" $* "
tail -n +2 "$table" | while IFS=$'\t' read -r id unit class file line old new test; do
  [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | sort -n >"$work/report.tsv"

ran=$(wc -l <"$work/report.tsv")
killed=$(grep -c $'\tkilled$' "$work/report.tsv")
unkilled=0
while IFS=$'\t' read -r id unit result; do
  echo "mutant $id ($unit): $result"
  if [ "$result" != killed ]; then
    if grep -qP "^$id\t" "$waivers" 2>/dev/null; then
      echo "  waived: $(grep -P "^$id\t" "$waivers" | cut -f2-)"
    else
      unkilled=$((unkilled + 1))
    fi
  fi
done <"$work/report.tsv"

echo "mutants: $ran run, $killed killed, $unkilled not killed and not waived"
[ "$ran" -gt 0 ] || { echo "mutants: FAIL, no mutant ran"; exit 1; }
[ "$unkilled" -eq 0 ] || { echo "mutants: FAIL"; exit 1; }
echo "mutants: PASS"
