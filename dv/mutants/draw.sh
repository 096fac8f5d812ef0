#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines for units into the table
# ============================================================================
#
# Usage: dv/mutants/draw.sh UNIT...
#
# Each unit gets its share of the 30 mutants by logic lines across all units,
# rounded and at least one. Rows are added with the test and seed set to "-",
# which must be filled in before the table is committed and run. The test
# column names a test of dv/tests/testlist, or "eqy" for a row proved
# equivalent by dv/mutants/<id>.eqy, or "miter" for a row proved equivalent
# from reset by dv/mutants/<id>.sby, or "waived" with the reason in the last
# column.
set -euo pipefail
cd "$(dirname "$0")/../.."

readonly TOTAL=30
readonly SEED=salado-hn-mutants
readonly TABLE=dv/mutants/table.tsv
readonly LINES=dv/mutants/lines.awk

# ============================================================================
# Units
# ============================================================================

declare -A UNIT_FILES=(
  [sal_ingress]="rtl/sal_ingress.sv"
  [sal_tracker_table]="rtl/sal_tracker_table.sv rtl/sal_tracker_array.sv rtl/sal_tracker_slot.sv
    rtl/sal_tracker_entry.sv rtl/sal_tracker_collate.sv rtl/sal_tracker_reply.sv
    rtl/sal_tracker_alloc.sv rtl/sal_tracker_place.sv rtl/sal_tracker_pick.sv rtl/sal_tracker_sched.sv
    rtl/sal_tracker_issue.sv rtl/sal_tracker_ack.sv rtl/sal_tracker_buffer.sv rtl/sal_tracker_error.sv"
  [sal_snoop_filter]="rtl/sal_snoop_filter.sv rtl/sal_snoop_filter_bank.sv"
  [sal_snoop_engine]="rtl/sal_snoop_engine.sv"
  [sal_data_buffer]="rtl/sal_data_buffer.sv rtl/sal_data_r_stream.sv"
  [sal_mem_port]="rtl/sal_mem_port.sv rtl/sal_mem_queue.sv"
  [sal_mbd]="rtl/sal_mbd.sv rtl/sal_mbd_dvm.sv"
  [sal_regs]="rtl/sal_regs.sv"
)

logic_lines() {
  # shellcheck disable=SC2086
  awk -v mode=count -f "$LINES" $1 | awk '{ total += $2 } END { print total + 0 }'
}

# A stream of fixed bytes makes every shuf draw repeatable
random_source() {
  yes "$SEED-$1"
}

# ============================================================================
# Shares
# ============================================================================

test $# -gt 0 || { echo "usage: $0 UNIT..." >&2; exit 1; }

all_lines=0
for unit in "${!UNIT_FILES[@]}"; do
  all_lines=$((all_lines + $(logic_lines "${UNIT_FILES[$unit]}")))
done

if [ ! -s "$TABLE" ]; then
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of rtl/ by run.sh and never to the design."
    printf '# id\tunit\tfile\tline\tclass\toperator\ttest\tseed\told\tnew\treason\n'
  } > "$TABLE"
fi

# ============================================================================
# Draw
# ============================================================================

for unit in "$@"; do
  files=${UNIT_FILES[$unit]:-}
  test -n "$files" || { echo "error: unknown unit $unit" >&2; exit 1; }
  if awk -F'\t' -v unit="$unit" '!/^#/ && $2 == unit { found = 1 } END { exit !found }' "$TABLE"; then
    echo "error: $unit has been drawn already" >&2
    exit 1
  fi

  lines=$(logic_lines "$files")
  share=$(awk -v lines="$lines" -v all="$all_lines" -v total=$TOTAL \
    'BEGIN { share = int(total * lines / all + 0.5); print share < 1 ? 1 : share }')
  echo "$unit: $lines of $all_lines logic lines, $share mutants"

  # shellcheck disable=SC2086
  candidates=$(awk -f "$LINES" $files)
  mapfile -t control < <(awk -F'\t' '$3 == "control"' <<< "$candidates" |
    shuf --random-source=<(random_source "$unit-control"))
  mapfile -t data < <(awk -F'\t' '$3 == "data"' <<< "$candidates" |
    shuf --random-source=<(random_source "$unit-data"))

  # Keep the whole table at half control lines
  control_rows=$(awk -F'\t' '!/^#/ && $5 == "control"' "$TABLE" | wc -l)
  data_rows=$(awk -F'\t' '!/^#/ && $5 == "data"' "$TABLE" | wc -l)
  next_id=$(awk -F'\t' '!/^#/ { n++ } END { print n + 1 }' "$TABLE")
  control_next=0
  data_next=0

  for ((row = 0; row < share; row++)); do
    if { [ "$control_rows" -le "$data_rows" ] && [ $control_next -lt ${#control[@]} ]; } ||
       [ $data_next -ge ${#data[@]} ]; then
      pick=${control[$control_next]}
      control_next=$((control_next + 1))
      control_rows=$((control_rows + 1))
    else
      pick=${data[$data_next]}
      data_next=$((data_next + 1))
      data_rows=$((data_rows + 1))
    fi
    IFS=$'\t' read -r file line class operator old new <<< "$pick"
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t-\t-\t%s\t%s\t-\n' \
      "$next_id" "$unit" "$file" "$line" "$class" "$operator" "$old" "$new" >> "$TABLE"
    next_id=$((next_id + 1))
  done
done
