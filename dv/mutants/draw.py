#!/usr/bin/env python3
# ============================================================================
# draw.py : draw RTL lines and faults for the mutant table
# ============================================================================

import argparse
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
RANDOM_SOURCE = HERE / "random_source"

HEADER = [
    "# Deliberate test bugs. Each row is applied only to a copy of the",
    "# repository by run.py, never to the product tree. Rows are only added,",
    "# except rows whose line is gone or whose mutant does not build.",
    "id\tunit\tfile\tline\toperator\told\tnew\ttest\tstatus",
]
COLUMNS = HEADER[-1].split("\t")

# ----------------------------------------------------------------------------
# Line classes
# ----------------------------------------------------------------------------

# A control line sits in an always block or a continuous assignment and
# touches a condition, a state, a counter or an enable. Every other
# candidate line is datapath.
CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|\?|==|!=|>=|<(?!=)|>(?!=)"
    r"|\b\w*(state|cnt|count|en|enable|valid|ready|busy|full|empty|"
    r"grant|req|ptr|credit)\w*\b",
    re.IGNORECASE,
)
BLOCK_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always)\b")
ASSIGN = re.compile(r"^\s*assign\b")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|package\b|endpackage\b|module\b|endmodule\b|"
    r"parameter\b|localparam\b|typedef\b|input\b|output\b|inout\b|"
    r"assert\b|assume\b|cover\b|property\b|endproperty\b|\$|"
    r"logic\b|wire\b|reg\b|bit\b|int\b|integer\b|genvar\b|"
    r"for\s*\(\s*genvar\b|\w+_t\s+(\[|\w))"
)
# Assertions and other simulation-only text are never drawn
SIM_ONLY_START = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
SIM_ONLY_END = re.compile(r"^\s*`endif\b")

# ----------------------------------------------------------------------------
# Fault operators, tried in this order
# ----------------------------------------------------------------------------


def rhs_span(text):
    """Part of a statement that may be mutated (after an assignment)."""
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    return match.end() if match else 0


def invert_condition(text):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(text)):
        depth += {"(": 1, ")": -1}.get(text[position], 0)
        if depth == 0:
            inner = text[match.end():position]
            return text[: match.end()] + "!(" + inner + ")" + text[position:]
    return None


def swap_pair(first, second):
    def operator(text):
        start = rhs_span(text)
        body = text[start:]
        pattern = re.compile(
            "(?<![<>=!&|])(" + re.escape(first) + "|" + re.escape(second)
            + ")(?![=&|])"
        )
        match = pattern.search(body)
        if not match:
            return None
        swapped = second if match.group(1) == first else first
        return text[: start + match.start(1)] + swapped + text[start + match.end(1):]
    return operator


def off_by_one(text):
    start = rhs_span(text)
    match = re.compile(r"([+-])\s*(1'b1|1'd1|1)\b").search(text, start)
    if not match:
        return None
    sign = "-" if match.group(1) == "+" else "+"
    return text[: match.start(1)] + sign + text[match.start(1) + 1:]


def flip_constant(text):
    start = rhs_span(text)
    match = re.compile(r"(1'b[01]|'[01])").search(text, start)
    if not match:
        return None
    old = match.group(1)
    new = old[:-1] + ("1" if old[-1] == "0" else "0")
    return text[: match.start(1)] + new + text[match.end(1):]


def drop_term(text):
    match = re.search(r"\s*(&&|\|\|)\s*(!?[\w.\[\]:']+)", text)
    if not match:
        return None
    return text[: match.start()] + text[match.end():]


def stick_enable(value):
    def operator(text):
        match = re.match(
            r"^(\s*(?:assign\s+)?(?:\w+_)?(?:en|enable|valid|ready|we|re)(?:_\w+)?\s*(?:<=|=)\s*)"
            r"([^;]+);",
            text,
            re.IGNORECASE,
        )
        if not match or match.group(2).strip() == value:
            return None
        return match.group(1) + value + text[match.end(2):]
    return operator


OPERATORS = [
    ("invert-condition", invert_condition),
    ("eq-ne", swap_pair("==", "!=")),
    ("lt-le", swap_pair("<", "<=")),
    ("gt-ge", swap_pair(">", ">=")),
    ("off-by-one", off_by_one),
    ("flip-constant", flip_constant),
    ("drop-term", drop_term),
    ("and-or", swap_pair("&", "|")),
    ("stick-enable-0", stick_enable("1'b0")),
    ("stick-enable-1", stick_enable("1'b1")),
]

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------


def classify(path):
    """Yield (line number, text, is_control) for every mutable line."""
    depth = 0
    in_block = False
    in_assign = False
    sim_only = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        if SIM_ONLY_START.match(code):
            sim_only = True
        if sim_only:
            if SIM_ONLY_END.match(code):
                sim_only = False
            continue
        if BLOCK_START.match(code):
            in_block = True
            depth = 0
        if ASSIGN.match(code):
            in_assign = True
        procedural = in_block or in_assign
        if code.strip() and not SKIP.match(code):
            if any(apply(text) for _, apply in OPERATORS):
                yield number, text, procedural and bool(CONTROL_WORDS.search(code))
        if in_block:
            depth += len(re.findall(r"\bbegin\b", code))
            depth -= len(re.findall(r"\bend\b", code))
            if depth <= 0 and (";" in code or re.search(r"\bend\b", code)):
                in_block = False
        if in_assign and ";" in code:
            in_assign = False


def shuffle(items, count):
    """Reproducible draw of count items with shuf and the fixed source."""
    if count <= 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + str(RANDOM_SOURCE)],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def read_line_list(text):
    """Candidate lines given as path:line or path:first-last, one a line."""
    allowed = set()
    for entry in text.splitlines():
        entry = entry.split("#")[0].strip()
        if not entry:
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", entry)
        if not match:
            sys.exit(f"draw.py: bad candidate line {entry}")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        for number in range(first, last + 1):
            allowed.add((match.group(1), number))
    return allowed


def changed_lines(root, base):
    """Lines of rtl/ that were added or changed since the commit base."""
    diff = subprocess.run(
        ["git", "diff", "-U0", "--no-color", base, "--", "rtl"],
        cwd=root, capture_output=True, text=True, check=True,
    ).stdout
    entries = []
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
            continue
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and path:
            first = int(match.group(1))
            count = int(match.group(2) if match.group(2) is not None else 1)
            if count:
                entries.append(f"{path}:{first}-{first + count - 1}")
    return read_line_list("\n".join(entries))


def parse_unit(spec):
    """Unit name and its inclusive line ranges, none for the whole file."""
    unit, _, text = spec.partition(":")
    ranges = []
    for part in filter(None, text.split("+")):
        match = re.fullmatch(r"(\d+)-(\d+)", part)
        if not match or int(match.group(1)) > int(match.group(2)):
            sys.exit(f"draw.py: bad line range {part} in {spec}")
        ranges.append((int(match.group(1)), int(match.group(2))))
    return unit, ranges


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def read_rows(table):
    if not table.exists():
        return []
    rows = []
    for text in table.read_text().splitlines():
        if text.startswith("#") or text == HEADER[-1] or not text.strip():
            continue
        rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def write_rows(table, rows):
    lines = HEADER + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    table.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True,
                        help="units, each with optional line ranges, e.g. wn_rob wn_inbuf:120-180+400-460")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--test", default="test-{short}",
                        help="catching make target; {unit} and {short} expand")
    parser.add_argument("--lines", help="file of candidate lines, path:line or path:first-last "
                        "a line, e.g. from git diff; other lines of the units are not drawn")
    parser.add_argument("--changed", metavar="COMMIT",
                        help="draw only the lines of rtl/ added or changed since COMMIT")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines and leave the table alone")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    table = pathlib.Path(args.table)
    rows = read_rows(table)
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)

    # Rows that do not build or whose line is gone leave the table
    kept = [r for r in rows if r["status"] not in ("build-error", "line-gone")]
    for row in rows:
        if row not in kept:
            print(f"removed {row['id']} ({row['status']})")
    rows = kept
    taken = {(r["file"], r["line"]) for r in rows}

    # Lines named by a list or a diff, where given, bound every unit
    allowed = None
    if args.lines:
        allowed = read_line_list(pathlib.Path(args.lines).read_text())
    if args.changed:
        changed = changed_lines(root, args.changed)
        allowed = changed if allowed is None else allowed & changed

    control, datapath = [], []
    units = args.units.replace(",", " ").split()
    for spec in units:
        unit, ranges = parse_unit(spec)
        files = sorted((root / "rtl").rglob(unit + ".sv"))
        if not files:
            sys.exit(f"draw.py: no RTL for unit {unit}")
        relative = files[0].relative_to(root).as_posix()
        for number, _, is_control in classify(files[0]):
            if (relative, str(number)) in taken:
                continue
            if ranges and not any(first <= number <= last for first, last in ranges):
                continue
            if allowed is not None and (relative, number) not in allowed:
                continue
            key = f"{unit}\t{relative}\t{number}"
            (control if is_control else datapath).append(key)

    if args.list:
        for kind, keys in (("control", control), ("datapath", datapath)):
            for key in keys:
                print(kind + "\t" + key.replace("\t", " "))
        return

    half = args.count // 2
    picks = shuffle(control, half) + shuffle(datapath, args.count - half)
    if len(picks) < args.count:
        sys.exit(f"draw.py: only {len(picks)} candidate lines for {args.count} rows")

    for key in picks:
        unit, relative, number = key.split("\t")
        text = (root / relative).read_text().splitlines()[int(number) - 1]
        choices = [(name, apply(text)) for name, apply in OPERATORS if apply(text)]
        pick = shuffle([str(i) for i in range(len(choices))], 1)[0]
        name, mutated = choices[int(pick)]
        short = unit[3:] if unit.startswith("wn_") else unit
        rows.append({
            "id": f"M{next_id:03d}",
            "unit": unit,
            "file": relative,
            "line": number,
            "operator": name,
            "old": text.strip(),
            "new": mutated.strip(),
            "test": args.test.format(unit=unit, short=short),
            "status": "new",
        })
        print(f"M{next_id:03d} {relative}:{number} {name}")
        next_id += 1

    write_rows(table, rows)


if __name__ == "__main__":
    main()
