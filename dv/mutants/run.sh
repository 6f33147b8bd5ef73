#!/usr/bin/env bash
# Mutant rows of mutants.tsv, one at a time, and their summary.
# Usage: dv/mutants/run.sh row ID              apply row ID to a copy of the tree and run its test
#        dv/mutants/run.sh classify LOG STATUS  result of a kept log and its make's exit status
#        dv/mutants/run.sh report [unit ...]     summary of the rows of those units (no unit: every row)
#        dv/mutants/run.sh follow                move the line numbers of rows whose lines moved
# A mutant is killed when its test fails a check, an assertion or the cycle
# watchdog. A build error, a crash or a wall-clock time-out is not a kill, and a
# row that left no result fails the summary.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-build}
case $build in
  /*) ;;
  *) build=$root/$build ;;
esac
work=$build/mutants
mkdir -p "$work"

# The copies compile through the cache of the unmutated tree, so only the files
# that the fault changes are compiled again
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}

# Result of a run from its log and the exit status of its make. A kill needs a line that a
# check prints: an ERROR line of a testbench, behind the [build] or build: prefix of its
# recipe (the watchdogs print one too), or the simulator's message of a failed assertion,
# $error or $fatal in a source file. A signal or a runtime error of the simulator with no
# such line is a crash. The FAIL that a recipe prints for any failed run is no evidence.
classify() {
  awk -v status="$2" '
    /^(\[[^]]*\] |[A-Za-z0-9_]+: )*ERROR([ :]|$)/ { check = 1 }
    /%(Error|Fatal): [^ ]+\.(sv|svh|v):[0-9]+: Assertion failed in / { check = 1; next }
    /^%Error(-[A-Z]+)?: [^ ]+\.(sv|svh|v):[0-9]+:[0-9]+: / { build = 1; next }
    /%(Error|Fatal)(-[A-Z]+)?: / && !/%Error: (Exiting due to|Command Failed)/ { crash = 1 }
    /(^|[^A-Za-z])(Segmentation fault|Aborted|Bus error|Illegal instruction|Floating point exception)/ { crash = 1 }
    /core dumped|\(exit (129|1[3-5][0-9])[,)]|Error (129|1[3-5][0-9])$/ { crash = 1 }
    /FAIL \(exit 124/ { timeout = 1 }
    END {
      if (status != 0 && check) print "killed"
      else if (build) print "no-build"
      else if (status != 0 && crash) print "crash"
      else if (status == 124 || timeout) print "timeout"
      else if (status != 0) print "error"
      else print "survived"
    }' "$1"
}

# Run a command holding one of MUTANT_ENGINE_SLOTS locks. A row whose test builds the
# whole engine needs about 2.5 GB to compile, and eight of them side by side under
# make ci ran the machine out of memory, so only this many build and run at once. The
# wait for a slot is not part of the row's time limit.
engine_slot() {
  local slot fd rc
  while true; do
    for slot in $(seq 1 "${MUTANT_ENGINE_SLOTS:-4}"); do
      exec {fd}>"$work/engine.$slot.lock"
      if flock -n "$fd"; then
        "$@"
        rc=$?
        exec {fd}>&-
        return $rc
      fi
      exec {fd}>&-
    done
    sleep 5
  done
}

# One row: copy, apply, run, classify; writes "id<TAB>unit<TAB>result<TAB>status"
run_row() {
  local id=$1 unit file line old new test
  local copy=$work/$id log current status result
  IFS=$'\t' read -r _ unit _ file line old new test < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  if [ -z "${test:-}" ]; then
    echo "mutants: no row $id in $table"
    exit 1
  fi
  rm -rf "$copy" "$work/$id.result"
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
    # The copy runs as a make of its own, not as part of the make that called us
    local slot=
    case $test in tb-test-* | sweep-*) slot=engine_slot ;; esac
    $slot timeout "${MUTANT_TIMEOUT:-900}" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
      make -C "$copy" "$test" BUILD="$copy/build" JOBS="${JOBS:-2}" >"$log" 2>&1
    status=$?
    result=$(classify "$log" "$status")
  fi
  [ -n "${log:-}" ] && cp "$log" "$work/$id.log"
  [ "$result" = killed ] && rm -rf "$copy"
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$result" "${status:-}" >"$work/$id.result"
  echo "mutant $id ($unit): $result"
}

# Summary of the rows of the named units; a row without a result is not killed
report() {
  local units=" $* " ran=0 killed=0 unkilled=0 id unit result
  while IFS=$'\t' read -r id unit _; do
    [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]] || continue
    ran=$((ran + 1))
    result=$(cut -f3 "$work/$id.result" 2>/dev/null)
    result=${result:-no-result}
    echo "mutant $id ($unit): $result"
    if [ "$result" = killed ]; then
      killed=$((killed + 1))
    elif [ "$result" != no-result ] && grep -qP "^$id\t" "$waivers" 2>/dev/null; then
      echo "  waived: $(grep -P "^$id\t" "$waivers" | cut -f2-)"
    else
      unkilled=$((unkilled + 1))
    fi
  done < <(tail -n +2 "$table")
  echo "mutants: $ran rows, $killed killed, $unkilled not killed and not waived"
  [ "$ran" -gt 0 ] || { echo "mutants: FAIL, no row to run"; exit 1; }
  [ "$unkilled" -eq 0 ] || { echo "mutants: FAIL"; exit 1; }
  echo "mutants: PASS"
}

# Rows whose line moved take the line number of the one exact match of their old text.
# A row with no match or several is printed and left as it is.
follow() {
  local id unit class file line old new test matches
  local updated
  updated=$(mktemp)
  head -n 1 "$table" >"$updated"
  while IFS=$'\t' read -r id unit class file line old new test; do
    if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
      matches=$(grep -nxF -- "$old" "$file" | cut -d: -f1)
      if [ "$(echo "$matches" | grep -c .)" -eq 1 ]; then
        echo "mutant $id: line $line moved to $matches"
        line=$matches
      else
        echo "mutant $id: line $line gone or not unique in $file"
      fi
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" \
      "$old" "$new" "$test" >>"$updated"
  done < <(tail -n +2 "$table")
  mv "$updated" "$table"
}

case ${1:-} in
  row) run_row "$2" ;;
  classify) [ $# -eq 3 ] || { echo "usage: $0 classify LOG STATUS"; exit 2; }; classify "$2" "$3" ;;
  report) shift; report "$@" ;;
  follow) follow ;;
  *) echo "usage: $0 row ID | classify LOG STATUS | report [unit ...] | follow"; exit 2 ;;
esac
