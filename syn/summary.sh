#!/usr/bin/env bash
set -euo pipefail
stage=$1
block=$2
reports=$3
logs=$4
seconds=$5

cells=$(awk '/ cells$/ { print $1; exit }' "$reports/synth_stat.txt")
area=$(awk -F': ' '/Chip area for module/ { print $2; exit }' "$reports/synth_stat.txt")
macros=$(awk '/ fake/ { n += $1 } END { print n + 0 }' "$reports/synth_stat.txt")
printf '%s %s: %s cells (%s macros), %.0f um2 after synthesis, %d s\n' \
  "$block" "$stage" "$cells" "$macros" "$area" "$seconds"

if [ "$stage" = pnr ]; then
  drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$logs/5_2_route.json" | grep -o '[0-9]*$')
  echo "$block router DRC violations $drc"
  json=$logs/6_report.json
  metric() { grep -o "\"$1\": *[0-9.]*" "$json" | head -1 | grep -o '[0-9.]*$'; }
  echo "$block standard cells after finish $(metric finish__design__instance__count__stdcell)," \
    "die $(metric finish__design__die__area) um2, utilization $(metric finish__design__instance__utilization)"
fi
sed "s/^/$block /" "$reports/${stage}_timing.txt"
