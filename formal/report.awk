# ============================================================================
# report.awk : formal task results with depth and run time
# ============================================================================

# Tasks, depths, timeouts and expected results
/^\[/                                     { section = $1; next }
section == "[tasks]" && /^[a-z]/          { tasks[++count] = $1; next }
section == "[options]" && $2 == "depth"   { sub(/:$/, "", $1); depth[$1] = $3; next }
section == "[options]" && $2 == "expect"  { sub(/:$/, "", $1); expected[$1] = toupper($3); next }
section == "[options]" && $2 == "timeout" { sub(/:$/, "", $1); limit[$1] = $3; next }

# Results
END {
  split("PASS FAIL UNKNOWN TIMEOUT ERROR CANCELLED", states, " ")
  printf "%-12s %6s %-9s %-9s %9s %12s\n", "task", "depth", "expected", "result", "time (s)", "timeout (s)"
  for (i = 1; i <= count; i++) {
    task    = tasks[i]
    want    = (task in expected) ? expected[task] : "PASS"
    result  = "MISSING"
    seconds = "-"
    for (s = 1; s in states; s++) {
      file = dir "/sal_" task "/" states[s]
      while ((getline line < file) > 0) {
        result = states[s]
        if (line ~ /Elapsed clock time/) {
          seconds = line
          sub(/.*\(/, "", seconds)
          sub(/\).*/, "", seconds)
        }
      }
      close(file)
    }
    printf "%-12s %6s %-9s %-9s %9s %12s\n", task, depth[task], want, result, seconds, limit[task]
    if (result != want) failed++
  }
  if (total != "") printf "total wall time %s s\n", total
  if (failed || sby_rc != 0) {
    printf "formal: %d of %d tasks not as expected (exit %d), logs in %s\n",
           failed, count, sby_rc, dir
    exit 1
  }
  printf "formal: all %d tasks as expected\n", count
}
