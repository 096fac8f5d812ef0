#!/usr/bin/env bash
# ============================================================================
# report.sh : worst slack and cells per unit after synthesis
# ============================================================================
set -euo pipefail

work_home=$1
top=$2
reports=$work_home/reports/asap7/$top/base
timing=$reports/1_Post_synthesis.rpt
stat=$reports/synth_stat.txt

for file in "$timing" "$stat"; do
  test -s "$file" || { echo "error: $file is missing" >&2; exit 1; }
done

# Worst slack
slack=$(awk '/^worst slack max/ { print $4; exit }' "$timing")
test -n "$slack" || { echo "error: no worst slack in $timing" >&2; exit 1; }
echo "worst setup slack: $slack ps"

# Cells per unit, from the hierarchy totals, with instances of a unit summed.
# Each row counts its own module only. Units are listed at the indent of the
# top, and the parts kept inside a unit are indented below it and added to it.
awk -v top="$top" '
  /^=== design hierarchy ===$/ { in_hierarchy = 1; next }
  in_hierarchy && NF == 3 && $1 ~ /^[0-9]+$/ {
    name = $3
    sub(/\$.*/, "", name)
    indent = index($0, $3)
    if (name == top) { total = $1; top_indent = indent; next }
    if (total == "") { print "error: hierarchy row before the top" > "/dev/stderr"; failed = 1; exit }
    if (indent > top_indent) {
      if (unit == "") { print "error: part " name " outside a unit" > "/dev/stderr"; failed = 1; exit }
      cells[unit] += $1
      next
    }
    unit = name
    if (!(unit in cells)) order[++count] = unit
    cells[unit] += $1
    instances[unit]++
  }
  in_hierarchy && /^ *$/ && total != "" { exit }
  END {
    if (failed) exit 1
    if (total == "") { print "error: no design hierarchy in the synthesis report" > "/dev/stderr"; exit 1 }
    printf "%-20s %9s %9s\n", "unit", "instances", "cells"
    for (i = 1; i <= count; i++) {
      printf "%-20s %9d %9d\n", order[i], instances[order[i]], cells[order[i]]
      units += cells[order[i]]
    }
    printf "%-20s %9s %9d\n", "top-level glue", "", total - units
    printf "%-20s %9s %9d\n", "total", "", total
  }' "$stat"
