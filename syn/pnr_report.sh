#!/usr/bin/env bash
# ============================================================================
# pnr_report.sh : layout checks of one unit after the final report
# ============================================================================
set -uo pipefail

work_home=$1
unit=$2
reports=$work_home/reports/asap7/$unit/base
logs=$work_home/logs/asap7/$unit/base
checks=$reports/6_layout_checks.rpt
route=$logs/5_2_route.json
failed=0

fail() {
  echo "error: $unit: $1" >&2
  failed=1
}

value() {
  awk -v key="$1" '$1 == key { print $2; exit }' "$checks"
}

for file in "$checks" "$route"; do
  if [ ! -s "$file" ]; then
    echo "error: $unit: $file is missing" >&2
    exit 1
  fi
done

# Routing
test "$(value routed)" = 1 || fail "nets left unrouted"

drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
  "$route" 2> /dev/null)
if [ -z "$drc" ]; then
  fail "no DRC count in $route"
elif [ "$drc" != 0 ]; then
  fail "$drc DRC violations after detailed routing"
fi

# Slack per corner and check
slacks=""
for corner in WC BC; do
  for check in setup hold; do
    line=$(awk -v corner=$corner -v check=$check \
      '$1 == "slack" && $2 == corner && $3 == check { print $4, $5; exit }' "$checks")
    if [ -z "$line" ]; then
      fail "no $check slack at $corner"
      slacks="$slacks -"
      continue
    fi
    read -r slack endpoint <<< "$line"
    slacks="$slacks $slack"
    if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
      fail "$check slack $slack ps at $corner, endpoint $endpoint"
    fi
  done
done

# Port delays and unconstrained endpoints
while read -r key what; do
  read -r count first < <(awk -v key="$key" '$1 == key { print $2, $3; exit }' "$checks")
  if ! [[ ${count:-} =~ ^[0-9]+$ ]]; then
    fail "no $key count"
  elif [ "$count" != 0 ]; then
    fail "$count $what, first $first"
  fi
done << 'EOF'
input_delay_missing   inputs without both a min and a max input delay
output_delay_missing  outputs without both a min and a max output delay
unconstrained         unconstrained timing endpoints
EOF

# Summary, with the run time in minutes summed over the stages of the flow
run_time=$(awk '/^Elapsed time:/ {
    sub(/\[.*/, "", $3); count = split($3, part, ":"); seconds = 0
    for (i = 1; i <= count; i++) seconds = seconds * 60 + part[i]
    total += seconds
  } END { printf "%d", total / 60 + 0.5 }' "$logs"/*.log)
printf '%-18s %7s %10s %6s %9s %9s %9s %9s %4s %6s\n' unit cells area util \
  "WC setup" "WC hold" "BC setup" "BC hold" DRC "min"
# shellcheck disable=SC2086
printf '%-18s %7s %10s %6s %9s %9s %9s %9s %4s %6s\n' "$unit" "$(value cells)" \
  "$(value area)" "$(value utilization)%" $slacks "${drc:--}" "$run_time"

if [ $failed -ne 0 ]; then
  echo "pnr: $unit fails" >&2
  exit 1
fi
echo "pnr: $unit passes"
