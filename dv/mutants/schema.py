#!/usr/bin/env python3
# ============================================================================
# schema.py : join mutant rows into one run-time selected copy
# ============================================================================
#
# Usage: dv/mutants/schema.py OUT_DIR NUMBER:FILE:MUTATED_FILE...
#
# Each row's construct is cut from the original file and from the row's
# mutated copy, and both texts are placed in OUT_DIR/FILE behind a test of
# sal_mutant_pkg::active. The numbers of the rows placed are printed. A row
# whose construct is not one of the three below is left out with its reason
# on stderr, and the caller must build it on its own.

import re
import sys

SELECT = "sal_mutant_pkg::active"
TARGET = r"[A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.[A-Za-z_]\w*)*"
IF_HEADER = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
ASSIGN = re.compile(r"^assign\s+" + TARGET + r"\s*=(?!=)")
STATEMENT = re.compile(r"^" + TARGET + r"\s*<?=(?!=)")
ENDS_STATEMENT = re.compile(r"(;|\bbegin(\s*:\s*\w+)?|\bend|\belse|\bendcase)$")


def code(text):
    return text.split("//", 1)[0].strip()


# ============================================================================
# Construct around a changed line
# ============================================================================


def statement_start(lines, changed):
    start = changed
    while start > 0:
        previous = code(lines[start - 1])
        if previous == "" or ENDS_STATEMENT.search(previous):
            break
        start -= 1
    return start


def statement_end(lines, changed):
    for end in range(changed, len(lines)):
        if code(lines[end]).endswith(";"):
            return end
    return None


def closing_paren(text, opening):
    depth = 0
    for position in range(opening, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return None


def schema(number, original, mutated, changed):
    start = statement_start(original, changed)
    head = original[start].strip()
    indent = original[start][: len(original[start]) - len(original[start].lstrip())]
    test = f"{SELECT} == {number}"

    if IF_HEADER.match(head):
        old_text = "\n".join(original[start:]).lstrip()
        new_text = "\n".join(mutated[start:]).lstrip()
        opening = old_text.index("(")
        old_close = closing_paren(old_text, opening)
        new_close = closing_paren(new_text, opening)
        if old_close is None or new_close is None:
            return None, "unbalanced if header"
        if old_text[:opening] != new_text[:opening]:
            return None, "text before the condition differs"
        end = start + old_text[:old_close].count("\n")
        suffix = old_text[old_close + 1 :].split("\n", 1)[0]
        if (end < changed or end != start + new_text[:new_close].count("\n")
                or suffix != new_text[new_close + 1 :].split("\n", 1)[0]):
            return None, "change lies outside the condition"
        old_condition = old_text[opening + 1 : old_close]
        new_condition = new_text[opening + 1 : new_close]
        text = (f"{indent}{old_text[:opening]}({test} ? ({new_condition}) : "
                f"({old_condition})){suffix}")
        return (start, end, text), None

    end = statement_end(original, changed)
    if end is None:
        return None, "no end of statement"
    old_text = "\n".join(original[start : end + 1]).strip()
    new_text = "\n".join(mutated[start : end + 1]).strip()

    if ASSIGN.match(head):
        old_target, old_value = old_text.split("=", 1)
        new_target, new_value = new_text.split("=", 1)
        if old_target != new_target:
            return None, "change lies in the target"
        old_value = old_value.strip().removesuffix(";")
        new_value = new_value.strip().removesuffix(";")
        text = f"{indent}{old_target}= {test} ? ({new_value}) : ({old_value});"
        return (start, end, text), None

    if STATEMENT.match(head):
        text = f"{indent}if ({test}) {new_text}\n{indent}else {old_text}"
        return (start, end, text), None

    return None, "not an if header, assignment or continuous assignment"


# ============================================================================
# Rows
# ============================================================================


def main():
    out_dir = sys.argv[1]
    files = {}
    for argument in sys.argv[2:]:
        number, path, mutated_path = argument.split(":")
        with open(path, encoding="utf-8") as source:
            original = source.read().split("\n")
        with open(mutated_path, encoding="utf-8") as source:
            mutated = source.read().split("\n")
        changed = [index for index in range(len(original))
                   if index >= len(mutated) or original[index] != mutated[index]]
        if len(original) != len(mutated) or len(changed) != 1:
            print(f"schema: row {number} changes more than one line", file=sys.stderr)
            continue
        placed, reason = schema(int(number), original, mutated, changed[0])
        if placed is None:
            print(f"schema: row {number} is built alone, {reason}", file=sys.stderr)
            continue
        spans = files.setdefault(path, (original, []))[1]
        if any(placed[0] <= other[1] and other[0] <= placed[1] for other in spans):
            print(f"schema: row {number} is built alone, its construct overlaps another row",
                  file=sys.stderr)
            continue
        spans.append(placed)
        print(number)

    for path, (original, spans) in files.items():
        lines = list(original)
        for start, end, text in sorted(spans, reverse=True):
            lines[start : end + 1] = [text]
        with open(f"{out_dir}/{path}", "w", encoding="utf-8") as target:
            target.write("\n".join(lines))


if __name__ == "__main__":
    main()
