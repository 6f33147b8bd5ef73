#!/usr/bin/env bash
# Print a flow summary and fail on a missing figure, a negative slack or a routing fault
set -euo pipefail

name=$1
summary=$2
shift 2
keys="cells flops macros area_um2 setup_WC_ps setup_reg_WC_ps hold_WC_ps setup_BC_ps setup_reg_BC_ps hold_BC_ps $*"

if [ ! -f "$summary" ]; then
  echo "$name: FAIL, no summary at $summary"
  exit 1
fi

# After synthesis the buffering must leave every net within its slew and capacitance limits
if [ "$(awk '$1 == "stage" {print $2}' "$summary")" != final ]; then
  keys="$keys slew_violations cap_violations"
fi

status=0
echo "$name: $(awk '$1 == "design" {print $2}' "$summary")"
for key in $keys; do
  value=$(awk -v key="$key" '$1 == key {print $2}' "$summary")
  if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "$name: FAIL, $key missing or unparsed"
    status=1
    continue
  fi
  printf '  %-18s %s\n' "$key" "$value"
  case $key in
    setup_*_ps | hold_*_ps | recovery_*_ps | removal_*_ps)
      if awk -v value="$value" 'BEGIN { exit !(value < 0) }'; then
        echo "$name: FAIL, negative $key"
        status=1
      fi
      ;;
    drc_errors | unrouted_nets | slew_violations | cap_violations)
      if [ "$value" != 0 ]; then
        echo "$name: FAIL, $key is $value"
        status=1
      fi
      ;;
  esac
done

if [ $status -eq 0 ]; then
  echo "$name: PASS"
fi
exit $status
