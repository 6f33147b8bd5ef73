#!/bin/sh
# Reset check from X of one netlist in Icarus: gate_reset.sh NETLIST TOP FOLDER INCLUDE
set -u
netlist=$1
top=$2
folder=$3
include=$4
timeout=${EV_GATE_TIMEOUT:-7200}
mkdir -p "$folder"

# No initial value in the netlist or in any model, and no two-state variable in a model
for file in "$netlist" $EV_GATE_MACROS $EV_GATE_CELLS; do
  test -f "$file" || { echo "gate-reset: $file not found"; exit 1; }
done
if grep -nE '^\s*initial\b|^\s*(reg|logic)\b[^;()]*=' "$netlist" $EV_GATE_MACROS $EV_GATE_CELLS \
    | head -5 | grep .; then
  echo "gate-reset: FAIL (initial value in the netlist or a model, above)"
  exit 1
fi
if grep -nwE 'bit|byte|int|shortint|longint' $EV_GATE_MACROS $EV_GATE_CELLS | head -5 | grep .; then
  echo "gate-reset: FAIL (two-state variable in a model, above)"
  exit 1
fi

# The cell files are libraries, so only the cells the netlist places are elaborated
libraries=
for file in $EV_GATE_CELLS; do
  libraries="$libraries -l $file"
done

start=$(date +%s)
timeout "$timeout" /usr/bin/time -f 'iverilog: %e s, %M KB' iverilog -g2012 -v \
  -o "$folder/tb_gate_reset" -I"$include" -DEV_GATE_NETLIST_TOP="$top" -s tb_gate_reset \
  dv/gate/tb_gate_reset.sv "$netlist" $EV_GATE_MACROS $libraries > "$folder/build.log" 2>&1
status=$?
compiled=$(date +%s)
if [ $status -ne 0 ]; then
  tail -20 "$folder/build.log"
  echo "gate-reset: FAIL (compile exit $status after $((compiled - start)) s, log $folder/build.log)"
  exit 1
fi

timeout "$timeout" /usr/bin/time -f 'vvp: %e s, %M KB' vvp -n "$folder/tb_gate_reset" \
  > "$folder/reset.log" 2>&1
status=$?
finished=$(date +%s)
grep -E '^(PASS|FAIL|ERROR|INFO)' "$folder/reset.log" | head -40
echo "gate-reset: compile $((compiled - start)) s, run $((finished - compiled)) s"
if [ $status -ne 0 ] || ! grep -q '^PASS gate_reset' "$folder/reset.log"; then
  echo "gate-reset: FAIL (exit $status, log $folder/reset.log)"
  exit 1
fi
echo "gate-reset: PASS on $netlist"
