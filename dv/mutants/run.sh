#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy of rtl/ and run its test
# ============================================================================
#
# Usage: dv/mutants/run.sh BUILD_DIR [JOBS] [ID...]
#
# A row is killed when its test fails, the cycle watchdog included. A build
# error or a wall-clock time-out is no kill. Rows marked eqy must pass their
# equivalence proof. Rows marked miter must pass the unbounded SymbiYosys
# proof of their own .sby file, which compares the unit with its mutated copy
# from reset. Waived rows are listed with their reason. Killed and proved
# rows count as passed, waived rows as skipped. A row whose reason starts
# with "known issue:" still runs. If it survives it is reported as a known
# issue with that reason and does not fail the run, like a known-issue line
# of the test list, and it never counts as a waiver.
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

for tool in ccache sby yosys yosys-abc; do
  command -v $tool > /dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done

# Compiler cache
# Every row builds the whole testbench, but only the generated files that hold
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

run_row() {
  local id=$1 file=$2 line=$3 test=$4 seed=$5 old=$6 new=$7
  local tree=$build/$id log=$build/$id.log status rc last start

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

  rc=0
  (cd "$tree" && timeout -k 10 $TEST_TIMEOUT sim/Vsal_tb +TEST="$test" +SEED="$seed" \
     +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+quiet) >> "$log" 2>&1 || rc=$?
  last=$(grep -v '^- ' "$log" | grep -v '^build ' | tail -n 1 || true)
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then status=TIMEOUT
  elif [ $rc -eq 0 ] && [ "$last" = "TEST PASSED" ]; then status=SURVIVED
  else status=KILLED
  fi
  echo "total $(($(date +%s) - start)) s" >> "$log"
  echo "$status" > "$build/$id.status"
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

pids=()
while IFS=$'\t' read -r id unit file line class operator test seed old new reason; do
  if [ "$selected" != "  " ] && [[ $selected != *" $id "* ]]; then continue; fi
  rm -f "$build/$id.status"
  case $test in
    waived)
      echo "WAIVED" > "$build/$id.status"
      continue
      ;;
    eqy)
      prove_row "$id" "$file" "$line" "$old" "$new" &
      ;;
    miter)
      miter_row "$id" "$file" "$line" "$old" "$new" &
      ;;
    *)
      if ! awk -v test="$test" -v seed="$seed" '{ sub(/#.*/, "") }
             $1 == test && $2 == seed && $3 != "known-issue" { found = 1 } END { exit !found }' \
             "$TESTLIST"; then
        echo "NO-TEST" > "$build/$id.status"
        continue
      fi
      run_row "$id" "$file" "$line" "$test" "$seed" "$old" "$new" &
      ;;
  esac
  pids+=($!)
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
done <<< "$rows"
for pid in "${pids[@]}"; do wait "$pid" || true; done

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

waived=$(awk -F'\t' '!/^#/ && $7 == "waived"' "$TABLE" | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "error: $waived rows waived, at most two are allowed" >&2
  failed=$((failed + 1))
fi
echo "mutants: $passed passed, $failed failed, $skipped skipped"
test $failed -eq 0
