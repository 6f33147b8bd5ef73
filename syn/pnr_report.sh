#!/usr/bin/env bash
# Table of the routed layout parts from their final reports (usage: pnr_report.sh PART_DIR PART...)
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "pnr_report: usage: pnr_report.sh PART_DIR PART..."
  exit 1
fi
part_dir=$1
shift

row='%-17s %7s %6s %5s %9s %8s %9s %8s %9s %9s %5s %8s  %s\n'
printf "$row" part cells macros util setup_WC hold_WC setup_BC hold_BC recov_WC remov_BC drc \
  unrouted result
status=0
for part in "$@"; do
  reports=$part_dir/$part/reports/asap7/ev_part_$part/base
  summary=$reports/ev_summary_final.txt
  timing=$reports/ev_timing_final.rpt
  drc_report=$reports/5_route_drc.rpt
  if [ ! -f "$summary" ]; then
    printf "$row" "$part" - - - - - - - - - - - "FAIL, no summary"
    status=1
    continue
  fi

  # The routed timing report must hold paths of both corners, and the router's own
  # report must agree with the violation count of the summary
  missing=""
  if [ ! -f "$timing" ]; then
    missing="$missing, no timing report"
  else
    for corner in WC BC; do
      grep -q "^Corner: $corner\$" "$timing" || missing="$missing, no $corner paths in the timing report"
    done
  fi
  if [ ! -f "$drc_report" ]; then
    missing="$missing, no router DRC report"
    drc_listed=-
  else
    drc_listed=$(grep -c 'violation type:' "$drc_report")
  fi

  awk -v part="$part" -v row="$row" -v missing="$missing" -v drc_listed="$drc_listed" '
    BEGIN {
      split("cells flops macros area_um2 core_um2 utilization_pct setup_WC_ps hold_WC_ps " \
        "setup_BC_ps hold_BC_ps recovery_WC_ps removal_WC_ps recovery_BC_ps removal_BC_ps " \
        "unrouted_nets drc_errors", needed)
      split("setup_reg_WC_ps setup_reg_BC_ps", optional)
      for (i in needed) known[needed[i]] = 1
      for (i in optional) known[optional[i]] = 1
      fault = missing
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
    NF == 2 && ($1 in known) && !($1 in value) && $2 ~ /^-?[0-9]+(\.[0-9]+)?$/ {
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
      for (i in needed) {
        if (!(needed[i] in value)) fault = fault ", no " needed[i]
      }
      for (key in value) {
        if (key ~ /^(setup|hold|recovery|removal)_/ && value[key] < 0) fault = fault ", negative " key
        if (key ~ /^(unrouted_nets|drc_errors)$/ && value[key] != 0) fault = fault ", " key " " value[key]
      }
      if (drc_listed != "-" && ("drc_errors" in value) && drc_listed != value["drc_errors"]) {
        fault = fault ", router DRC report lists " drc_listed
      }
      result = fault == "" ? "PASS" : "FAIL" fault
      printf row, part, show("cells"), show("macros"), show("utilization_pct"),
        show("setup_WC_ps"), show("hold_WC_ps"), show("setup_BC_ps"), show("hold_BC_ps"),
        show("recovery_WC_ps"), show("removal_BC_ps"), show("drc_errors"), show("unrouted_nets"), result
      exit fault != ""
    }
  ' "$summary" || status=1
done
exit $status
