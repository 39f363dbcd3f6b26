#!/usr/bin/env bash
# Layout report check
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 <reports folder> <logs folder>" >&2
  exit 2
fi
reports=$1
logs=$2
misses=0

# Record a miss and carry on so that every figure is still printed
miss() {
  echo "pnr: MISS $*"
  misses=$((misses + 1))
}

# Take one field from a report, or nothing when the line is absent
field() {
  awk -v pattern="$2" -v column="$3" '$0 ~ pattern { value = $column; count++ }
    END { if (count == 1) print value }' "$1"
}

# Read the sign-off summary
summary=$reports/signoff_summary.txt
echo "pnr: reading $summary"
[ -f "$summary" ] || { echo "pnr: MISS no sign-off summary"; exit 1; }
design=$(field "$summary" '^design [A-Za-z0-9_]+$' 2)
cells=$(field "$summary" '^cells [0-9]+$' 2)
area=$(field "$summary" '^area [0-9.]+ um2$' 2)
macros=$(field "$summary" '^macros [0-9]+$' 2)
utilization=$(field "$summary" '^utilization [0-9.]+ percent of [0-9.]+ um2$' 2)
unrouted=$(field "$summary" '^nets [0-9]+ unrouted [0-9]+$' 4)
wc_setup=$(field "$summary" '^corner WC setup -?[0-9.]+ ps hold -?[0-9.]+ ps$' 4)
wc_hold=$(field "$summary" '^corner WC setup -?[0-9.]+ ps hold -?[0-9.]+ ps$' 7)
bc_setup=$(field "$summary" '^corner BC setup -?[0-9.]+ ps hold -?[0-9.]+ ps$' 4)
bc_hold=$(field "$summary" '^corner BC setup -?[0-9.]+ ps hold -?[0-9.]+ ps$' 7)
wc_recovery=$(field "$summary" '^corner WC recovery -?[0-9.]+ ps removal -?[0-9.]+ ps$' 4)
wc_removal=$(field "$summary" '^corner WC recovery -?[0-9.]+ ps removal -?[0-9.]+ ps$' 7)
bc_recovery=$(field "$summary" '^corner BC recovery -?[0-9.]+ ps removal -?[0-9.]+ ps$' 4)
bc_removal=$(field "$summary" '^corner BC recovery -?[0-9.]+ ps removal -?[0-9.]+ ps$' 7)
for name in design cells area macros utilization unrouted wc_setup wc_hold bc_setup bc_hold \
    wc_recovery wc_removal bc_recovery bc_removal; do
  [ -n "${!name}" ] || { miss "summary section $name missing, repeated or unreadable"; printf -v "$name" '?'; }
done
[ "$unrouted" = 0 ] || miss "$unrouted nets unrouted"
for name in wc_setup wc_hold bc_setup bc_hold wc_recovery wc_removal bc_recovery bc_removal; do
  awk -v slack="${!name}" 'BEGIN { exit !(slack ~ /^[0-9.]+$/) }' || miss "$name slack ${!name} ps"
done

# Count the router DRC violations
drc_report=$reports/5_route_drc.rpt
route_log=$logs/5_2_route.log
echo "pnr: reading $drc_report and $route_log"
if [ -f "$drc_report" ]; then
  drc=$(grep -c 'violation type:' "$drc_report" || true)
else
  drc='?'
  miss "no router DRC report"
fi
route_drc=$(awk '/Number of violations = [0-9]+/ { value = $NF } END { print value }' "$route_log" 2>/dev/null | tr -d .)
if [ -z "$route_drc" ]; then
  miss "no final violation count in the route log"
elif [ "$route_drc" != "$drc" ]; then
  miss "route log ends with $route_drc violations, report lists $drc"
fi
[ "$drc" = 0 ] || miss "$drc router DRC violations"

# Cross-check timing against the flow's own final report
finish=$reports/6_finish.rpt
echo "pnr: reading $finish"
if [ -f "$finish" ]; then
  setup_count=$(field "$finish" '^setup violation count [0-9]+$' 4)
  hold_count=$(field "$finish" '^hold violation count [0-9]+$' 4)
  slew_count=$(field "$finish" '^max slew violation count [0-9]+$' 5)
  cap_count=$(field "$finish" '^max cap violation count [0-9]+$' 5)
  flow_setup=$(field "$finish" '^worst slack max -?[0-9.]+$' 4)
  for name in setup_count hold_count slew_count cap_count flow_setup; do
    [ -n "${!name}" ] || { miss "final report section $name missing or repeated"; printf -v "$name" '?'; }
  done
  [ "$setup_count" = 0 ] || miss "$setup_count setup violations in the final report"
  [ "$hold_count" = 0 ] || miss "$hold_count hold violations in the final report"
  echo "pnr: final report worst setup slack $flow_setup ps, $slew_count slew and $cap_count capacitance violations"
else
  miss "no final report"
fi

# Add up the run time of the flow steps
seconds=$(cat "$logs"/[1-6]_*.log 2>/dev/null | awk '
  /^Elapsed time: / {
    sub(/\[.*/, "", $3)
    n = split($3, part, ":")
    total += (n == 3 ? part[1] * 3600 + part[2] * 60 : part[1] * 60) + part[n]
    found++
  }
  END { if (found) printf "%d", total }')
[ -n "$seconds" ] || { miss "no elapsed time in the flow logs"; seconds='?'; }

# Print the figures and the verdict
echo "pnr: design $design, $cells cells, $area um2, $macros macros, utilization $utilization percent"
echo "pnr: WC setup $wc_setup ps, hold $wc_hold ps; BC setup $bc_setup ps, hold $bc_hold ps"
echo "pnr: WC recovery $wc_recovery ps, removal $wc_removal ps; BC recovery $bc_recovery ps, removal $bc_removal ps"
echo "pnr: $drc router DRC violations, $unrouted unrouted nets, flow time $seconds s"
echo "pnr: row | $design | $cells | $area | $macros | $utilization | $wc_setup | $wc_hold | $bc_setup | $bc_hold | $drc | $seconds |"
if [ "$misses" -ne 0 ]; then
  echo "pnr: $design FAILED, $misses misses"
  exit 1
fi
echo "pnr: $design passed"
