#!/usr/bin/env python3
# ============================================================================
# report.py : line, branch and cover point figures from merged coverage
# ============================================================================

import argparse
import collections
import os
import re
import sys

FIELD = "\x01"
VALUE = "\x02"


# ============================================================================
# Database and exclusions
# ============================================================================


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as database:
        for text in database:
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split(FIELD):
                if VALUE in item:
                    key, value = item.split(VALUE, 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 4 or not columns[3].strip():
                sys.exit(f"error: {path}:{number}: expected file, kind, pattern and reason")
            file_name, kind, pattern, reason = columns
            if kind not in ("line", "branch", "any"):
                sys.exit(f"error: {path}:{number}: kind must be line, branch or any")
            exclusions.append(
                {"where": f"{path}:{number}", "file": file_name, "kind": kind,
                 "pattern": re.compile(pattern), "reason": reason, "points": 0})
    return exclusions


def source_line(root, file_name, line, cache):
    if file_name not in cache:
        path = file_name if os.path.isabs(file_name) else os.path.join(root, file_name)
        with open(path, encoding="utf-8", errors="replace") as source:
            cache[file_name] = source.read().split("\n")
    lines = cache[file_name]
    return lines[line - 1] if 0 < line <= len(lines) else ""


# A pattern sees the point's line and the next one, joined by one space, so
# that a bare "default: begin" can be told apart by the statement below it
def source_context(root, file_name, line, cache):
    return source_line(root, file_name, line, cache).strip() + " " + \
        source_line(root, file_name, line + 1, cache).strip()


def rtl_name(file_name):
    match = re.search(r"(?:^|/)(rtl/.*)$", file_name)
    return match.group(1) if match else None


# ============================================================================
# Report
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--holes", help="file that receives every missed line and branch")
    options = parser.parse_args()

    points = read_points(options.database)
    exclusions = read_exclusions(options.exclusions)
    if not points:
        sys.exit(f"error: {options.database} holds no coverage points")

    # Code points, one per source position, hit when any instance hit it
    code = {}
    groups = collections.OrderedDict()
    cache = {}
    for fields, count in points:
        kind = fields.get("t", "")
        if kind in ("line", "branch"):
            file_name = rtl_name(fields.get("f", ""))
            if file_name is None:
                continue
            key = (file_name, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            code[key] = code.get(key, 0) + count
        elif kind == "covergroup":
            name = fields.get("h", "")
            groups[name] = groups.get(name, 0) + count

    # Exclusions, each counted, so one that matches nothing is reported
    kept = {}
    excluded = 0
    for key, count in code.items():
        file_name, line, _, kind, _ = key
        text = source_context(options.root, file_name, line, cache)
        rule = None
        for exclusion in exclusions:
            if exclusion["file"] == file_name and exclusion["kind"] in (kind, "any") and \
               exclusion["pattern"].search(text):
                rule = exclusion
                break
        if rule is None:
            kept[key] = count
        else:
            rule["points"] += 1
            excluded += 1

    failed = False
    print("Exclusions")
    for exclusion in exclusions:
        print(f"  {exclusion['points']:4d} points  {exclusion['file']}  /{exclusion['pattern'].pattern}/"
              f"  {exclusion['reason']}")
        if exclusion["points"] == 0:
            print(f"error: {exclusion['where']} matches no coverage point")
            failed = True

    # Per unit and total
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (file_name, _, _, kind, _), count in kept.items():
        figures = units[file_name][kind]
        figures[1] += 1
        figures[0] += count > 0

    def percent(figures):
        return 100.0 * figures[0] / figures[1] if figures[1] else 100.0

    print()
    print(f"{'Unit':38s} {'Lines':>14s} {'%':>6s} {'Branches':>14s} {'%':>6s}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for file_name in sorted(units):
        unit = units[file_name]
        for kind in totals:
            totals[kind][0] += unit[kind][0]
            totals[kind][1] += unit[kind][1]
        print(f"{file_name:38s} {unit['line'][0]:6d} / {unit['line'][1]:<5d} {percent(unit['line']):6.1f}"
              f" {unit['branch'][0]:6d} / {unit['branch'][1]:<5d} {percent(unit['branch']):6.1f}")
    print(f"{'Total':38s} {totals['line'][0]:6d} / {totals['line'][1]:<5d} {percent(totals['line']):6.1f}"
          f" {totals['branch'][0]:6d} / {totals['branch'][1]:<5d} {percent(totals['branch']):6.1f}")
    print(f"{excluded} points excluded")

    # Cover points
    print()
    print("Cover points")
    missed = 0
    for name, count in groups.items():
        print(f"  {'hit   ' if count else 'MISSED'} {count:9d}  {name}")
        missed += count == 0
    print(f"{len(groups) - missed} of {len(groups)} cover points hit")

    if options.holes:
        with open(options.holes, "w", encoding="utf-8") as holes:
            for (file_name, line, column, kind, comment), count in sorted(kept.items()):
                if count == 0:
                    text = source_line(options.root, file_name, line, cache).strip()
                    holes.write(f"{file_name}:{line}:{column} {kind} {comment}  {text}\n")

    for kind in totals:
        if percent(totals[kind]) < options.target:
            print(f"error: {kind} coverage {percent(totals[kind]):.1f}% is below {options.target:g}%")
            failed = True
    if not groups:
        print("error: the database holds no cover points")
        failed = True
    if missed:
        print(f"error: {missed} cover points missed")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
