#!/usr/bin/env bash
set -euo pipefail
unit=$1
nickname=$2
work=$(realpath "$3")
reports=$work/reports/asap7/$nickname/base
logs=$work/logs/asap7/$nickname/base
report=$work/report.txt

fail() {
  echo "pnr-$unit FAILED: $*" >&2
  exit 1
}

for file in "$reports/6_finish.rpt" "$logs/6_report.json" "$logs/5_2_route.json" "$logs/5_2_route.log"; do
  [[ -s $file ]] || fail "missing $file"
done

# A finish report older than any earlier step is left from a previous run
# whose rerun stopped before the finish.
for log in "$logs"/[1-5]_*.log; do
  for file in "$reports/6_finish.rpt" "$logs/6_report.json"; do
    [[ $file -nt $log ]] || fail "$(basename "$file") is older than $(basename "$log")"
  done
done

# FIGURES
metric() {
  python3 -c 'import json, sys
value = json.load(open(sys.argv[1])).get(sys.argv[2])
sys.exit(1) if value is None else print(value)' "$1" "$2" || fail "no $2 in $(basename "$1")"
}

# The worst path over both corners names its corner on a line of its own.
path_figure() {
  awk -v section="finish report_checks -path_delay $1" '
    $0 == section { inside = 1; next }
    inside && /^=====/ { exit }
    inside && /^Corner:/ { corner = $2 }
    inside && /slack \((MET|VIOLATED)\)/ { print $1, corner; exit }
  ' "$reports/6_finish.rpt"
}

cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell)
area=$(metric "$logs/6_report.json" finish__design__instance__area)
macros=$(metric "$logs/6_report.json" finish__design__instance__count__macros)
drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
read -r setup setup_corner <<< "$(path_figure max)"
read -r hold hold_corner <<< "$(path_figure min)"
[[ -n ${setup_corner:-} ]] || fail "no setup path in 6_finish.rpt"
[[ -n ${hold_corner:-} ]] || fail "no hold path in 6_finish.rpt"
for slack in "$setup" "$hold"; do
  [[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "slack $slack in 6_finish.rpt is not a number"
done

# The route step stops with an error on an unrouted net, and prints the
# design area only after that check has passed.
if grep -q 'unrouted nets' "$logs/5_2_route.log"; then
  routed=no
elif grep -q '^Design area' "$logs/5_2_route.log"; then
  routed=yes
else
  fail "no routing check in 5_2_route.log"
fi

# RUN TIME
# Every step of the flow ends its log with its elapsed time.
seconds=$(cat "$logs"/*.log | awk -F'[ :.]+' '
  /^Elapsed time: / {
    if (NF >= 6 && $0 ~ /^Elapsed time: [0-9]+:[0-9]+:[0-9]+/) total += $3 * 3600 + $4 * 60 + $5
    else total += $3 * 60 + $4
    steps++
  }
  END { if (steps == 0) exit 1; printf "%d", total }') || fail "no elapsed time in the logs"
peak_mb=$(cat "$logs"/*.log | awk '
  /^Elapsed time: .*Peak memory: [0-9]+KB/ {
    kb = $0
    sub(/.*Peak memory: /, "", kb)
    sub(/KB.*/, "", kb)
    if (kb + 0 > peak) peak = kb + 0
  }
  END { if (peak == 0) exit 1; printf "%d", peak / 1024 }') || fail "no peak memory in the logs"

# Step times, slowest first
steps=$(for log in "$logs"/*.log; do
  awk -v step="$(basename "$log" .log)" -F'[ :.]+' '
    /^Elapsed time: [0-9]+:[0-9]+:[0-9]+/ { print step, $3 * 3600 + $4 * 60 + $5; exit }
    /^Elapsed time: / { print step, $3 * 60 + $4; exit }
  ' "$log"
done | sort -k2,2nr)

{
  echo "unit $unit"
  echo "cells $cells"
  echo "area_um2 $area"
  echo "macros $macros"
  echo "setup_slack_ps $setup $setup_corner"
  echo "hold_slack_ps $hold $hold_corner"
  echo "drc_errors $drc"
  echo "every_net_routed $routed"
  echo "run_time_s $seconds"
  echo "peak_memory_mb $peak_mb"
  sed 's/^/step_time_s /' <<< "$steps"
} > "$report"
printf '%-14s cells %s, area %s um2, macros %s, setup %s ps (%s), hold %s ps (%s), DRC %s, run %d min, peak %d MB\n' \
  "$unit" "$cells" "$area" "$macros" "$setup" "$setup_corner" "$hold" "$hold_corner" "$drc" \
  $((seconds / 60)) "$peak_mb"

# VERDICT
awk -v value="$setup" 'BEGIN { exit !(value >= 0) }' || fail "negative setup slack $setup ps"
awk -v value="$hold" 'BEGIN { exit !(value >= 0) }' || fail "negative hold slack $hold ps"
[[ $drc =~ ^[0-9]+$ ]] || fail "DRC count $drc is not a number"
[[ $drc -eq 0 ]] || fail "$drc DRC errors"
[[ $routed == yes ]] || fail "unrouted nets"
echo "pnr-$unit passed"
