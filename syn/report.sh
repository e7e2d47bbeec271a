#!/usr/bin/env bash
set -euo pipefail
: "${LIB_FILES:?LIB_FILES must name the slow-corner Liberty files}"
nickname=$1
work=$(realpath "$2")
design=$3
results=$work/results/asap7/$nickname/base
report=$work/report.txt

stat=$(ls "$work"/reports/asap7/$nickname/base/synth_stat.txt)
{
  echo "== CELLS AND AREA"
  # A unit with no kept submodule has no hierarchy section.
  awk -v design="$design" '/^=== design hierarchy ===/ { hierarchy = 1 }
    hierarchy && $3 == design { total = $1 }
    /^=== / && !hierarchy { module = $2 }
    !hierarchy && module == design && / cells$/ && flat == "" { flat = $1 }
    END { print (total != "" ? total : flat), "cells" }' "$stat"
  grep -E 'Chip area for top module' "$stat" || grep -E "Chip area for module '.$design'" "$stat"
  echo "== CELLS BY UNIT"
  awk -v design="$design" -f "$(dirname "$0")"/unit_cells.awk "$stat" "$results"/1_2_yosys.v
  echo "== MACROS"
  awk -v design="$design" '/^=== design hierarchy ===/ { hierarchy = 1; delete count; next }
    /^=== / { module = $2; next }
    $1 ~ /^[0-9]+$/ && $NF ~ /^fakeregfile/ && (hierarchy || module == design) { count[$NF] = $1 }
    END { for (macro in count) { print count[macro], macro; found = 1 } if (!found) print "none" }' "$stat"
} > "$report"

DESIGN=$design DESIGN_NAME=$design REPO_DIR=$(realpath "$(dirname "$0")"/..) RESET_UNTIMED=1 \
  NETLIST=$results/1_2_yosys.v SDC_FILE=$(dirname "$0")/iocb_top.sdc \
  sta -no_init -exit "$(dirname "$0")"/report.tcl >> "$report" 2>&1

# check_setup prints nothing when every check passes.
grep -q '^== SETUP CHECKS$' "$report" || { echo "report section missing: SETUP CHECKS"; exit 1; }
for section in "CELLS AND AREA" "CELLS BY UNIT" MACROS "WORST SLACK" "WORST PATH OF EACH UNIT" \
  "TWENTY WORST PATHS" "WORST PATH"; do
  grep -A1 "^== $section\$" "$report" | tail -1 | grep -qv '^==' \
    || { echo "report section missing or empty: $section"; exit 1; }
done
if grep -E '^(Error|ERROR)' "$report"; then
  exit 1
fi

# UNITS OF THE TOP
# A hierarchical netlist of the top must hold every unit with cells. A flat
# one has a single row and is not checked.
if [[ $design == iocb_top ]]; then
  unit_rows=$(sed -n '/^== CELLS BY UNIT$/,/^== /p' "$report" | awk 'NR > 2 && !/^==/')
  if (($(wc -l <<< "$unit_rows") > 1)); then
    for unit in $(sed -n 's/^ *) *\(u_[a-z0-9_]*\) *($/\1/p' "$(dirname "$0")"/../rtl/iocb_top.v); do
      awk -v unit="$unit" '$1 == unit && $2 > 0 { found = 1 } END { exit !found }' <<< "$unit_rows" \
        || { echo "unit missing from the netlist: $unit"; exit 1; }
    done
  fi
fi
grep -E ' cells$|Chip area|^[0-9]+ fakeregfile|^worst slack' "$report"
