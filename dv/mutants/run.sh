#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy of rtl/ and run its test
# ============================================================================
#
# Usage: dv/mutants/run.sh BUILD_DIR [JOBS] [ID...]
#
# A row is killed when its test fails, the cycle watchdog included. A build
# error or a wall-clock time-out is no kill. The rows that name a test share
# one testbench, built from a copy of rtl/ that holds every row's construct in
# both versions, and +SAL_MUTANT=<number> selects the row at run time. Every
# test of those rows must pass on that build with no row selected, or the
# run fails. A row whose construct schema.py cannot place builds its own
# copy. Rows marked eqy must pass their equivalence proof. Rows marked miter
# must pass the unbounded SymbiYosys proof of their own .sby file, which
# compares the unit with its mutated copy from reset. Waived rows are listed
# with their reason. Killed and proved rows count as passed, waived rows as
# skipped. A row whose reason starts with "known issue:" still runs. If it
# survives it is reported as a known issue with that reason and does not
# fail the run, like a known-issue line of the test list, and it never counts
# as a waiver.
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD

readonly TABLE=dv/mutants/table.tsv
readonly TESTLIST=dv/tests/testlist
readonly TEST_TIMEOUT=900

build=$(realpath -m "${1:?usage: $0 BUILD_DIR [JOBS] [ID...]}")/mutants
jobs=${2:-3}
shift $(($# < 2 ? $# : 2))
selected=" $* "

mkdir -p "$build"

for tool in ccache python3 sby yosys yosys-abc; do
  command -v $tool > /dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done

# Compiler cache
# A row built alone builds the whole testbench, but only the generated files that hold
# the mutated line differ, so their objects are shared through ccache. The
# cache sits in the build folder because HOME may be empty, and its base
# folder makes the per-row tree paths match.
export OBJCACHE=ccache
export CCACHE_DIR=$build/ccache
export CCACHE_BASEDIR=$build
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE=20G

# ============================================================================
# One row
# ============================================================================

apply_row() {
  local file=$1 line=$2 old=$3 new=$4 tree=$5
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r rtl "$tree/rtl"
  ln -s "$root/dv" "$tree/dv"
  ln -s "$root/formal" "$tree/formal"
  ln -s "$root/rtl" "$tree/gold"

  # The row's line is found by its text, nearest its recorded number
  awk -v line="$line" -v old="$old" -v new="$new" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); lines[NR] = $0 }
    text == old { distance = NR > line ? NR - line : line - NR
                  if (best == 0 || distance < best_distance) { best = NR; best_distance = distance } }
    END {
      if (best == 0) exit 3
      for (n = 1; n <= NR; n++) {
        if (n == best) { match(lines[n], /^[ \t]*/); print substr(lines[n], 1, RLENGTH) new }
        else print lines[n]
      }
    }' "$file" > "$tree/$file"
}

# Mutant builds skip C++ optimization and keep going past lint warnings. The
# C++ is cut into many small groups, so a mutant recompiles only the few that
# hold its line and takes the rest from the cache.
build_tree() {
  local tree=$1
  (cd "$tree" && verilator --binary --quiet-build --quiet-stats --timing --assert -j 2 \
     --output-groups 24 --x-initial unique --x-assign unique -Wno-fatal --top-module sal_tb \
     -Mdir sim -o Vsal_tb -CFLAGS -O0 rtl/lint/verilator.vlt -f dv/sal_tb.f)
}

# Runs one test and prints PASS, FAIL or TIMEOUT. Arguments: testbench folder,
# log, test, seed and any further plusargs.
run_test() {
  local tree=$1 log=$2 test=$3 seed=$4 rc=0 last
  shift 4
  (cd "$tree" && timeout -k 10 $TEST_TIMEOUT sim/Vsal_tb +TEST="$test" +SEED="$seed" \
     +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+quiet "$@") >> "$log" 2>&1 || rc=$?
  last=$(grep -v '^- ' "$log" | grep -v '^build ' | tail -n 1 || true)
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then echo TIMEOUT
  elif [ $rc -eq 0 ] && [ "$last" = "TEST PASSED" ]; then echo PASS
  else echo FAIL
  fi
}

mutant_status() {
  case $1 in
    PASS) echo SURVIVED ;;
    FAIL) echo KILLED ;;
    *) echo "$1" ;;
  esac
}

run_row() {
  local id=$1 file=$2 line=$3 test=$4 seed=$5 old=$6 new=$7
  local tree=$build/$id log=$build/$id.log start

  start=$(date +%s)
  if ! apply_row "$file" "$line" "$old" "$new" "$tree"; then
    echo "LINE-GONE" > "$build/$id.status"
    return
  fi
  if ! build_tree "$tree" > "$log" 2>&1; then
    echo "NO-BUILD" > "$build/$id.status"
    return
  fi
  echo "build $(($(date +%s) - start)) s" >> "$log"
  mutant_status "$(run_test "$tree" "$log" "$test" "$seed")" > "$build/$id.status"
  echo "total $(($(date +%s) - start)) s" >> "$log"
}

# ============================================================================
# Shared testbench
# ============================================================================

# The shared build runs every row's test and more, so its C++ is optimized,
# at -O1 because that compiles in two thirds of the time of the default -Os
# and runs as fast. At -O0 the tests run eight times slower.
build_schema() {
  local tree=$build/schema start result
  start=$(date +%s)
  (cd "$tree" && verilator --binary --quiet-build --quiet-stats --timing --assert -j "$jobs" \
     --x-initial unique --x-assign unique -Wno-fatal --top-module sal_tb \
     -Mdir sim -o Vsal_tb -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 rtl/lint/verilator.vlt \
     dv/mutants/sal_mutant_pkg.sv -f dv/sal_tb.f dv/mutants/sal_mutant_select.sv) \
    > "$build/schema.log" 2>&1 && result=BUILT || result=NO-BUILD
  echo "build $(($(date +%s) - start)) s" >> "$build/schema.log"
  echo $result > "$build/schema.status"
}

schema_row() {
  local id=$1 test=$2 seed=$3 result
  rm -f "$build/$id.log"
  result=$(run_test "$build/schema" "$build/$id.log" "$test" "$seed" +SAL_MUTANT=$((10#${id#M})))
  mutant_status "$result" > "$build/$id.status"
}

# Each test of the shared rows runs once with no row selected
check_schema() {
  local test=$1 seed=$2
  rm -f "$build/schema-$test.$seed.log"
  run_test "$build/schema" "$build/schema-$test.$seed.log" "$test" "$seed" \
    > "$build/schema-$test.$seed.status"
}

prove_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local tree=$build/$id
  if ! apply_row "$file" "$line" "$old" "$new" "$tree"; then
    echo "LINE-GONE" > "$build/$id.status"
    return
  fi
  if (cd "$tree" && eqy -f "$root/dv/mutants/$id.eqy" -d eqy > "$build/$id.log" 2>&1); then
    echo "EQUIVALENT" > "$build/$id.status"
  else
    echo "NOT-PROVED" > "$build/$id.status"
  fi
}

# A bounded proof is no proof, so a file that does not run in prove mode is
# reported as NOT-PROVED without being run.
miter_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local tree=$build/$id proof=$root/dv/mutants/$id.sby start
  start=$(date +%s)
  rm -f "$build/$id.log"
  if ! apply_row "$file" "$line" "$old" "$new" "$tree"; then
    echo "LINE-GONE" > "$build/$id.status"
    return
  fi
  if grep -qx 'mode prove' "$proof" &&
     (cd "$tree" && sby -f -d miter "$proof" > "$build/$id.log" 2>&1); then
    echo "EQUIVALENT" > "$build/$id.status"
  else
    echo "NOT-PROVED" > "$build/$id.status"
  fi
  echo "total $(($(date +%s) - start)) s" >> "$build/$id.log"
}

# ============================================================================
# Rows
# ============================================================================

rows=$(awk -F'\t' '!/^#/ && NF >= 11' "$TABLE")
test -n "$rows" || { echo "error: $TABLE has no rows" >&2; exit 1; }

in_list() {
  awk -v test="$1" -v seed="$2" '{ sub(/#.*/, "") }
    $1 == test && $2 == seed && $3 != "known-issue" { found = 1 } END { exit !found }' "$TESTLIST"
}

wait_for_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
}

# Mutated copies
schema_rows=()
while IFS=$'\t' read -r id unit file line class operator test seed old new reason; do
  if [ "$selected" != "  " ] && [[ $selected != *" $id "* ]]; then continue; fi
  rm -f "$build/$id.status"
  case $test in
    waived) echo "WAIVED" > "$build/$id.status" ;;
    eqy | miter) ;;
    *)
      if ! in_list "$test" "$seed"; then
        echo "NO-TEST" > "$build/$id.status"
      elif ! apply_row "$file" "$line" "$old" "$new" "$build/$id"; then
        echo "LINE-GONE" > "$build/$id.status"
      else
        schema_rows+=("$((10#${id#M})):$file:$build/$id/$file")
      fi
      ;;
  esac
done <<< "$rows"

# Shared copy
rm -rf "$build/schema" "$build"/schema*.status "$build"/schema*.log
mkdir -p "$build/schema"
cp -r rtl "$build/schema/rtl"
ln -s "$root/dv" "$build/schema/dv"
ln -s "$root/formal" "$build/schema/formal"
placed=" "
if [ ${#schema_rows[@]} -gt 0 ]; then
  placed=" $(python3 dv/mutants/schema.py "$build/schema" "${schema_rows[@]}" | tr '\n' ' ')"
fi
if [ "$placed" != " " ]; then
  build_schema &
fi
is_placed() { [[ $placed == *" $((10#${1#M})) "* ]]; }

# Proofs and rows built alone
while IFS=$'\t' read -r id unit file line class operator test seed old new reason; do
  if [ "$selected" != "  " ] && [[ $selected != *" $id "* ]]; then continue; fi
  [ -e "$build/$id.status" ] && continue
  case $test in
    eqy) prove_row "$id" "$file" "$line" "$old" "$new" & ;;
    miter) miter_row "$id" "$file" "$line" "$old" "$new" & ;;
    *) is_placed "$id" && continue
       run_row "$id" "$file" "$line" "$test" "$seed" "$old" "$new" & ;;
  esac
  wait_for_slot
done <<< "$rows"

# Shared rows, after the unmutated check of their tests
if [ "$placed" != " " ]; then
  while [ ! -e "$build/schema.status" ]; do wait -n || true; done
  checks=$(while IFS=$'\t' read -r id unit file line class operator test seed old new reason; do
             if is_placed "$id"; then echo "$test $seed"; fi
           done <<< "$rows" | sort -u)
  while read -r test seed; do
    if [ "$(cat "$build/schema.status")" = BUILT ]; then
      check_schema "$test" "$seed" &
      wait_for_slot
    fi
  done <<< "$checks"
  while IFS=$'\t' read -r id unit file line class operator test seed old new reason; do
    is_placed "$id" || continue
    if [ "$(cat "$build/schema.status")" = BUILT ]; then
      schema_row "$id" "$test" "$seed" &
      wait_for_slot
    else
      echo "NO-BUILD" > "$build/$id.status"
    fi
  done <<< "$rows"
fi
wait

# ============================================================================
# Summary
# ============================================================================

passed=0
failed=0
skipped=0
while IFS=$'\t' read -r id unit file line class operator test seed old new reason; do
  if [ "$selected" != "  " ] && [[ $selected != *" $id "* ]]; then continue; fi
  status=$(cat "$build/$id.status" 2> /dev/null || echo MISSING)
  known=0
  [[ $reason == "known issue:"* ]] && known=1
  case $status in
    KILLED | EQUIVALENT) passed=$((passed + 1)) ;;
    WAIVED) skipped=$((skipped + 1)) ;;
    SURVIVED) if [ $known -eq 1 ]; then skipped=$((skipped + 1)); else failed=$((failed + 1)); fi ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-10s %s %s %s\n' "$status" "$id" "$unit" "$test"
  if [ "$status" = WAIVED ] || { [ "$status" = SURVIVED ] && [ $known -eq 1 ]; }; then
    echo "           $reason"
  fi
done <<< "$rows"

if [ "$placed" != " " ]; then
  clean=0
  while read -r test seed; do
    status=$(cat "$build/schema-$test.$seed.status" 2> /dev/null || echo MISSING)
    if [ "$status" = PASS ]; then
      clean=$((clean + 1))
    else
      echo "error: $test seed $seed gives $status on the shared build with no row selected" >&2
      failed=$((failed + 1))
    fi
  done <<< "$checks"
  echo "shared build: rows$placed, $clean of $(wc -l <<< "$checks") tests pass with no row selected"
fi

waived=$(awk -F'\t' '!/^#/ && $7 == "waived"' "$TABLE" | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "error: $waived rows waived, at most two are allowed" >&2
  failed=$((failed + 1))
fi
echo "mutants: $passed passed, $failed failed, $skipped skipped"
test $failed -eq 0
