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
COVER_ROW = re.compile(r"^  (\S+)\s+(\d+)$")

# Unit groups of the summary, first match wins
GROUPS = [
    ("common", ["rtl/common/*"]),
    ("router", ["rtl/router/*"]),
    ("initiator port", ["rtl/ni/wn_ni_init*", "rtl/ni/wn_mc_split.sv", "rtl/ni/wn_rob*"]),
    ("target port", ["rtl/ni/wn_ni_targ*"]),
    ("crossings", ["rtl/ni/wn_cdc*"]),
    ("registers and QoS", ["rtl/ni/wn_csr.sv", "rtl/ni/wn_qos.sv"]),
    ("tile and top", ["rtl/top/*"]),
]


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


def read_plan(path):
    """Cover points of the test plan, one name and its plan item a line."""
    names = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"{path}:{number}: cover point without its plan item")
            names.append(parts[0])
    return names


def read_covers(paths):
    """Cover point tallies of the top-level runs, summed over runs."""
    counts = {}
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as log:
            lines = log.read().splitlines()
        starts = [index for index, text in enumerate(lines) if text.startswith("COVER  ")]
        if len(starts) != 1:
            sys.exit(f"{path}: expected one COVER section, found {len(starts)}")
        for text in lines[starts[0] + 1:]:
            if not text.startswith("  "):
                break
            match = COVER_ROW.match(text)
            if not match:
                sys.exit(f"{path}: unparsed cover line: {text}")
            counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    return counts


def group_of(name):
    for group, patterns in GROUPS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return group
    return "other"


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


def cell(hit, total):
    shown = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
    return f"{hit:>5}/{total:<5} {shown}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--strict", action="store_true")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--logs", nargs="*", default=[])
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

    # Per file
    print(f"{'File':<40} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6}")
    sums = {}
    for name in sorted(files):
        if name in whole:
            continue
        lines, branches = files[name]
        figures = (sum(lines.values()), len(lines), sum(branches.values()), len(branches))
        for key in (group_of(name), "Total"):
            sums[key] = [a + b for a, b in zip(sums.get(key, [0, 0, 0, 0]), figures)]
        print(f"{name:<40} {cell(figures[0], figures[1])} {cell(figures[2], figures[3])}")

    # Per unit group and in total
    print()
    print(f"{'Group':<40} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6}")
    for key in [group for group, _ in GROUPS] + ["other", "Total"]:
        if key in sums:
            hit_l, all_l, hit_b, all_b = sums[key]
            print(f"{key:<40} {cell(hit_l, all_l)} {cell(hit_b, all_b)}")
    hit_l, all_l, hit_b, all_b = sums.get("Total", [0, 0, 0, 0])
    total_line = percent(hit_l, all_l)
    total_branch = percent(hit_b, all_b)

    # Cover points of the test plan over the top-level runs
    plan = read_plan(args.plan)
    covers = read_covers(args.logs)
    unhit = [name for name in plan if not covers.get(name)]
    print()
    print(f"Cover points of the test plan over {len(args.logs)} top-level runs")
    for name in plan:
        print(f"  {name:<38} {covers.get(name, 0):>8}")

    print()
    for pattern, span, reason in rules:
        where = pattern if span is None else f"{pattern}:{span[0]}-{span[1]}"
        print(f"Excluded: {where} ({reason})")
    print()

    # Missing data and unparsed input fail whatever the threshold
    failed = False
    for name in missing:
        print(f"ERROR: no coverage data for {name}")
        failed = True
    if all_l == 0 or all_b == 0:
        print("ERROR: no RTL line or branch coverage points found")
        failed = True
    if not args.logs:
        print("ERROR: no top-level run logs for the cover points")
        failed = True
    if failed:
        return 2

    below = []
    if total_line < args.threshold:
        below.append(f"lines {total_line:.1f}%")
    if total_branch < args.threshold:
        below.append(f"branches {total_branch:.1f}%")
    if unhit:
        below.append(f"{len(unhit)} cover points not hit ({' '.join(unhit)})")
    if below:
        print(f"Result: BELOW TARGET of {args.threshold:.0f}%: {', '.join(below)}")
        return 1 if args.strict else 0
    print(f"Result: lines {total_line:.1f}% and branches {total_branch:.1f}% at or above "
          f"{args.threshold:.0f}%, every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
