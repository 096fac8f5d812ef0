# ============================================================================
# lines.awk : logic lines of RTL files and their one-line faults
# ============================================================================
#
# With mode=count it prints "file count" for each file. Otherwise it prints
# "file line class operator old new" (tab separated) for each logic line that
# an operator of its class applies to. Only the first operator that applies is
# used, and only at its first place in the line.

# ============================================================================
# Helpers
# ============================================================================

function replace_first(text, from, to,    at) {
  at = index(text, from)
  if (at == 0) return ""
  return substr(text, 1, at - 1) to substr(text, at + length(from))
}

function is_control(code) {
  return code ~ /(^|[^A-Za-z0-9_])if \(/ || code ~ /==|!=|&&|\|\||![^=]| < | > | >= | \? /
}

# Control operators
function control_fault(code,    result, body) {
  if ((result = replace_first(code, "==", "!=")) != "") { operator = "eq-to-ne"; return result }
  if ((result = replace_first(code, "!=", "==")) != "") { operator = "ne-to-eq"; return result }
  if ((result = replace_first(code, "&&", "||")) != "") { operator = "and-to-or"; return result }
  if ((result = replace_first(code, "||", "&&")) != "") { operator = "or-to-and"; return result }
  if ((result = replace_first(code, " >= ", " > ")) != "") { operator = "ge-to-gt"; return result }
  if ((result = replace_first(code, " < ", " <= ")) != "") { operator = "lt-to-le"; return result }
  if ((result = replace_first(code, " > ", " >= ")) != "") { operator = "gt-to-ge"; return result }
  if (match(code, /![^=]/)) {
    operator = "drop-not"
    return substr(code, 1, RSTART - 1) substr(code, RSTART + 1)
  }
  if (match(code, /^(end else )?(else )?if \(.*\) begin$/)) {
    operator = "negate-if"
    body = code
    sub(/if \(/, "if (!(", body)
    sub(/\) begin$/, ")) begin", body)
    return body
  }
  return ""
}

# Data operators
function data_fault(code,    result) {
  if ((result = replace_first(code, "1'b1", "1'b0")) != "") { operator = "one-to-zero"; return result }
  if ((result = replace_first(code, "1'b0", "1'b1")) != "") { operator = "zero-to-one"; return result }
  if (match(code, /[ (]'1([;,) ]|$)/)) {
    operator = "ones-to-zeros"
    return substr(code, 1, RSTART + 1) "0" substr(code, RSTART + 3)
  }
  if (match(code, /[ (]'0([;,) ]|$)/)) {
    operator = "zeros-to-ones"
    return substr(code, 1, RSTART + 1) "1" substr(code, RSTART + 3)
  }
  if ((result = replace_first(code, "~", "")) != "") { operator = "drop-invert"; return result }
  if ((result = replace_first(code, " & ", " | ")) != "") { operator = "and-to-or"; return result }
  if ((result = replace_first(code, " | ", " & ")) != "") { operator = "or-to-and"; return result }
  if ((result = replace_first(code, " + ", " - ")) != "") { operator = "add-to-sub"; return result }
  if ((result = replace_first(code, " - ", " + ")) != "") { operator = "sub-to-add"; return result }
  if ((result = replace_first(code, "<<", ">>")) != "") { operator = "shl-to-shr"; return result }
  return ""
}

# ============================================================================
# Logic lines
# ============================================================================

# A logic line is a statement line of a module body, outside its assertions,
# that is not a declaration, an instance connection, a loop header or a reset
FNR == 1 {
  header = 0
  body = 0
  checks = 0
}

/^module / { header = 1 }

header && /^\);/ {
  header = 0
  body = 1
  next
}

/^`ifndef SYNTHESIS/ { checks = 1 }

checks && /^`endif/ {
  checks = 0
  next
}

!body || checks { next }

{
  code = $0
  sub(/^[ \t]+/, "", code)
  sub(/[ \t]+$/, "", code)
  if (code == "" || code ~ /^\/\//) next
  if (code ~ /^(logic|localparam|parameter|typedef|genvar|input|output|assign unused_|for \(|\.)/) next
  if (code ~ /^[A-Za-z_][A-Za-z0-9_]*_[te]( |$)/) next
  if (code !~ /=|(^|[^A-Za-z0-9_])if \(|\? /) next
  if (code ~ /i_rst_n|\/\//) next

  count[FILENAME]++
  if (mode == "count") next

  operator = ""
  if (is_control(code)) {
    class = "control"
    mutant = control_fault(code)
  } else {
    class = "data"
    mutant = data_fault(code)
  }
  if (mutant != "") printf "%s\t%d\t%s\t%s\t%s\t%s\n", FILENAME, FNR, class, operator, code, mutant
}

END {
  if (mode == "count") for (file in count) print file, count[file]
}
