#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover point report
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


class Failure(Exception):
    pass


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
                raise Failure(f"{path}:{number}: unparsed line")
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
                raise Failure(f"{path}:{number}: exclusion without a reason")
            target = parts[0].split(":")
            span = None
            if len(target) == 2 and target[1] == "assertions":
                span = "assertions"
            elif len(target) == 2:
                first, _, last = target[1].partition("-")
                span = (int(first), int(last or first))
            rules.append((target[0], span, parts[1]))
    return rules


def assertion_lines(path):
    """Lines of the blocks that synthesis leaves out, which hold the assertions."""
    lines, depth = set(), 0
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            word = text.strip()
            if depth:
                lines.add(number)
                if word.startswith("`ifdef") or word.startswith("`ifndef"):
                    depth += 1
                elif word.startswith("`endif"):
                    depth -= 1
            elif word.startswith("`ifndef SYNTHESIS"):
                lines.add(number)
                depth = 1
    return lines


def read_plan(path):
    """Cover points of the test plan: name, builds that must hit it, plan item."""
    plan = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise Failure(f"{path}:{number}: cover point without its builds and plan item")
            plan.append((parts[0], parts[1].split(","), parts[2]))
    return plan


def read_result(path):
    """Exit code, build and test of one top-level run."""
    with open(path, encoding="utf-8") as result:
        words = result.read().split()
    if len(words) < 3 or not re.fullmatch(r"-?\d+", words[0]):
        raise Failure(f"{path}: unparsed result")
    return int(words[0]), words[1], words[2]


def read_covers(path):
    """Cover point tallies of one top-level run log."""
    with open(path, encoding="utf-8", errors="replace") as log:
        lines = log.read().splitlines()
    starts = [index for index, text in enumerate(lines) if text.startswith("COVER  ")]
    if len(starts) != 1:
        raise Failure(f"{path}: expected one COVER section, found {len(starts)}")
    counts = {}
    for text in lines[starts[0] + 1:]:
        if not text.startswith("  "):
            break
        match = COVER_ROW.match(text)
        if not match:
            raise Failure(f"{path}: unparsed cover line: {text}")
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


def spans(numbers):
    """Sorted line numbers as compact ranges."""
    out, numbers = [], sorted(numbers)
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    shown = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
    return f"{hit:>5}/{total:<5} {shown}"


def code_report(args, errors):
    """Per-file and per-group figures; returns the line and branch totals."""
    points = read_points(args.data, args.root)
    rules = read_exclusions(args.exclude)

    guarded = {}

    def excluded(name, line):
        for pattern, span, _ in rules:
            if not fnmatch.fnmatch(name, pattern):
                continue
            if span == "assertions":
                if name not in guarded:
                    guarded[name] = assertion_lines(os.path.join(args.root, name))
                if line in guarded[name]:
                    return True
            elif span is None or span[0] <= line <= span[1]:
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
            record[1][(int(line), column, comment)] = count > 0

    sources = sorted(
        os.path.relpath(path, args.root)
        for path in glob.glob(os.path.join(args.root, "rtl", "**", "*.sv"), recursive=True)
    )
    whole = {name for name in sources if any(
        fnmatch.fnmatch(name, pattern) and span is None for pattern, span, _ in rules)}
    # A package has no coverage points of its own, so only modules must have data
    for name in sources:
        with open(os.path.join(args.root, name), encoding="utf-8") as source:
            is_module = re.search(r"^\s*module\b", source.read(), re.M)
        if name not in files and name not in whole and is_module:
            errors.append(f"no coverage data for {name}")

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

    print()
    print(f"{'Group':<40} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6}")
    for key in [group for group, _ in GROUPS] + ["other", "Total"]:
        if key in sums:
            hit_l, all_l, hit_b, all_b = sums[key]
            print(f"{key:<40} {cell(hit_l, all_l)} {cell(hit_b, all_b)}")

    print()
    print("Lines and branches not hit (file: lines; branches as line:column:arm)")
    for name in sorted(files):
        if name in whole:
            continue
        lines, branches = files[name]
        missed_lines = [number for number, hit in lines.items() if not hit]
        missed_branches = [f"{line}:{column}:{arm}" for (line, column, arm), hit
                           in sorted(branches.items(), key=lambda item: item[0][:2]) if not hit]
        if missed_lines or missed_branches:
            print(f"  {name}: lines {spans(missed_lines) or '-'}; "
                  f"branches {' '.join(missed_branches) or '-'}")

    print()
    for pattern, span, reason in rules:
        where = (pattern if span is None else f"{pattern}:{span}" if span == "assertions"
                 else f"{pattern}:{span[0]}-{span[1]}")
        print(f"Excluded: {where} ({reason})")
    print(f"Exclusions: {len(rules)}")
    print()
    return sums.get("Total", [0, 0, 0, 0])


def cover_report(args, errors):
    """Cover points of the test plan, per top-level build; returns those missed."""
    plan = read_plan(args.plan)
    known = set(args.known)
    counts = {}
    builds = []
    for path in args.results:
        code, build, test = read_result(path)
        if build not in builds:
            builds.append(build)
        if code != 0 and f"{build}/{test}" not in known:
            errors.append(f"top-level run {build}/{test} failed (exit {code})")
        # A failed run, even a listed one, counts no cover point
        if code != 0:
            continue
        for name, count in read_covers(path[:-len(".result")] + ".txt").items():
            counts.setdefault((name, build), []).append((count, test))

    print(f"Cover points of the test plan over {len(args.results)} top-level runs "
          "(hits per build; * marks a build that must hit the point)")
    print(f"  {'Point':<34}" + "".join(f"{build:>10}" for build in builds) + "  Hit by")
    missed = []
    for name, wanted, _ in plan:
        need = builds if wanted == ["any"] else wanted
        row, hit_by = "", []
        for build in builds:
            runs = counts.get((name, build), [])
            total = sum(count for count, _ in runs)
            row += f"{total:>9}{'*' if build in need and wanted != ['any'] else ' '}"
            if total:
                hit_by.append(f"{build}/{max(runs)[1]}")
        if wanted == ["any"]:
            bad = not hit_by
        else:
            bad = any(build not in builds or not sum(c for c, _ in counts.get((name, build), []))
                      for build in need)
        if bad:
            missed.append(name)
        print(f"  {name:<34}{row}  {' '.join(hit_by) or 'NOT HIT'}")
    print()
    return missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--expect", nargs="*", default=[])
    parser.add_argument("--results", nargs="*", default=[])
    parser.add_argument("--known", nargs="*", default=[])
    args = parser.parse_args()

    # Missing data, failed runs and unparsed input fail whatever the figures
    errors = [f"no data from {path}" for path in args.expect
              if not os.path.isfile(path) or os.path.getsize(path) == 0]
    try:
        if not os.path.isfile(args.data):
            raise Failure(f"no merged data file {args.data}")
        hit_l, all_l, hit_b, all_b = code_report(args, errors)
        missed = cover_report(args, errors)
    except (Failure, OSError, ValueError) as problem:
        print(f"ERROR: {problem}")
        return 2
    if all_l == 0 or all_b == 0:
        errors.append("no RTL line or branch coverage points found")
    if not args.results:
        errors.append("no top-level runs for the cover points")
    for error in errors:
        print(f"ERROR: {error}")
    if errors:
        return 2

    total_line = percent(hit_l, all_l)
    total_branch = percent(hit_b, all_b)
    below = []
    if total_line < args.threshold:
        below.append(f"lines {total_line:.1f}%")
    if total_branch < args.threshold:
        below.append(f"branches {total_branch:.1f}%")
    if missed:
        below.append(f"{len(missed)} cover points not hit in their builds ({' '.join(missed)})")
    if below:
        print(f"Result: BELOW TARGET of {args.threshold:.0f}%: {', '.join(below)}")
        return 1
    print(f"Result: lines {total_line:.1f}% and branches {total_branch:.1f}% at or above "
          f"{args.threshold:.0f}%, every cover point hit in its builds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
