#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line and branch coverage per RTL file
# ============================================================================

import argparse
import fnmatch
import glob
import os
import re
import sys

# ----------------------------------------------------------------------------
# Input parsing
# ----------------------------------------------------------------------------

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, root):
    """Coverage points of a Verilator data file, merged over instances."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") not in ("line", "branch"):
                continue
            name = os.path.relpath(os.path.join(root, fields["f"]), root)
            # Instances and parameter sets of one source point count once
            key = (name, fields["t"], fields["l"], fields.get("n", ""), fields.get("o", ""))
            lines = fields.get("S", fields["l"])
            entry = points.setdefault(key, [0, lines])
            entry[0] = max(entry[0], int(match.group(2)))
    return points


def read_exclusions(path):
    """Entries of 'pattern[:first[-last]] reason'; every entry needs a reason."""
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            target = parts[0].split(":")
            span = None
            if len(target) == 2:
                first, _, last = target[1].partition("-")
                span = (int(first), int(last or first))
            rules.append((target[0], span, parts[1]))
    return rules


def expand(ranges):
    lines = set()
    for part in ranges.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--strict", action="store_true")
    args = parser.parse_args()

    points = read_points(args.data, args.root)
    rules = read_exclusions(args.exclude)

    def excluded(name, line):
        for pattern, span, _ in rules:
            if fnmatch.fnmatch(name, pattern) and (span is None or span[0] <= line <= span[1]):
                return True
        return False

    # Per file: line number -> hit, branch point -> hit
    files = {}
    for (name, kind, line, column, comment), (count, lines) in points.items():
        if not name.startswith("rtl/"):
            continue
        record = files.setdefault(name, ({}, {}))
        if kind == "line":
            for number in expand(lines):
                if not excluded(name, number):
                    record[0][number] = record[0].get(number, False) or count > 0
        elif not excluded(name, int(line)):
            record[1][(line, column, comment)] = count > 0

    sources = sorted(
        os.path.relpath(path, args.root)
        for path in glob.glob(os.path.join(args.root, "rtl", "**", "*.sv"), recursive=True)
    )
    whole = {name for name in sources if any(
        fnmatch.fnmatch(name, pattern) and span is None for pattern, span, _ in rules)}
    # A package has no coverage points of its own, so only modules must have data
    missing = [name for name in sources if name not in files and name not in whole
               and re.search(r"^\s*module\b", open(os.path.join(args.root, name)).read(), re.M)]

    print(f"{'File':<40} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6}")
    line_hit = line_all = branch_hit = branch_all = 0
    for name in sorted(files):
        if name in whole:
            continue
        lines, branches = files[name]
        hit_l, all_l = sum(lines.values()), len(lines)
        hit_b, all_b = sum(branches.values()), len(branches)
        line_hit, line_all = line_hit + hit_l, line_all + all_l
        branch_hit, branch_all = branch_hit + hit_b, branch_all + all_b
        print(f"{name:<40} {hit_l:>5}/{all_l:<5} {percent(hit_l, all_l):>6.1f} "
              f"{hit_b:>5}/{all_b:<5} {percent(hit_b, all_b):>6.1f}")
    total_line = percent(line_hit, line_all)
    total_branch = percent(branch_hit, branch_all)
    print(f"{'Total':<40} {line_hit:>5}/{line_all:<5} {total_line:>6.1f} "
          f"{branch_hit:>5}/{branch_all:<5} {total_branch:>6.1f}")
    print()
    print(f"Threshold {args.threshold:.0f}% of lines and of branches")
    for name in missing:
        print(f"No coverage data: {name}")
    for pattern, span, reason in rules:
        where = pattern if span is None else f"{pattern}:{span[0]}-{span[1]}"
        print(f"Excluded: {where} ({reason})")

    if line_all == 0:
        print("ERROR: no RTL coverage points found")
        return 2
    below = total_line < args.threshold or total_branch < args.threshold or missing
    if below:
        print("Result: below threshold")
        return 1 if args.strict else 0
    print("Result: at or above threshold")
    return 0


if __name__ == "__main__":
    sys.exit(main())
