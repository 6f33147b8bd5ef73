#!/usr/bin/env bash
# Table of the routed layout parts, read from their final summaries (usage: pnr_report.sh PART_DIR PART...)
set -uo pipefail

part_dir=$1
shift

row='%-17s %7s %6s %5s %9s %8s %9s %8s %5s %8s  %s\n'
printf "$row" part cells macros util setup_WC hold_WC setup_BC hold_BC drc unrouted result
status=0
for part in "$@"; do
  summary=$part_dir/$part/reports/asap7/ev_part_$part/base/ev_summary_final.txt
  if [ ! -f "$summary" ]; then
    printf "$row" "$part" - - - - - - - - - "FAIL, no summary"
    status=1
    continue
  fi
  awk -v part="$part" -v row="$row" '
    BEGIN {
      split("cells macros area_um2 core_um2 utilization_pct setup_WC_ps hold_WC_ps " \
        "setup_reg_WC_ps setup_BC_ps hold_BC_ps setup_reg_BC_ps unrouted_nets drc_errors", keys)
      for (i in keys) {
        known[keys[i]] = 1
      }
      fault = ""
    }

    # Every line is one known figure
    NF == 2 && $1 == "design" {
      design = $2
      next
    }
    NF == 2 && $1 == "stage" {
      stage = $2
      next
    }
    NF == 2 && ($1 in known) && $2 ~ /^-?[0-9]+(\.[0-9]+)?$/ {
      value[$1] = $2
      next
    }
    {
      fault = fault ", unparsed line " FNR
    }

    function show(key) {
      return key in value ? value[key] : "-"
    }

    END {
      if (design != "ev_part_" part) fault = fault ", design " design
      if (stage != "final") fault = fault ", stage " stage
      for (i in keys) {
        if (!(keys[i] in value)) fault = fault ", no " keys[i]
      }
      for (key in value) {
        if (key ~ /^(setup|hold)_/ && value[key] < 0) fault = fault ", negative " key
        if (key ~ /^(unrouted_nets|drc_errors)$/ && value[key] != 0) fault = fault ", " key " " value[key]
      }
      result = fault == "" ? "PASS" : "FAIL" fault
      printf row, part, show("cells"), show("macros"), show("utilization_pct"),
        show("setup_WC_ps"), show("hold_WC_ps"), show("setup_BC_ps"), show("hold_BC_ps"),
        show("drc_errors"), show("unrouted_nets"), result
      exit fault != ""
    }
  ' "$summary" || status=1
done
exit $status
