#!/usr/bin/env python3
# ============================================================================
# run.py : run each mutant copy against its test
# ============================================================================

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
WAIVERS = HERE / "waivers.tsv"
sys.path.insert(0, str(HERE))
import draw  # noqa: E402

# A failing recipe line that builds rather than runs makes the result a build
# error, which is not a kill.
TEST_RAN = re.compile(r"\d+ passed, \d+ failed|%Fatal|Assertion failed|^FAIL|^ERROR|watchdog", re.M)
BUILD_COMMAND = re.compile(r"--binary|--build|--cc\b|--exe\b|\bmkdir\b|\b(cc|c\+\+|g\+\+)\s")
MAKE_FAILURE = re.compile(r"^make(\[\d+\])?: \*\*\* \[", re.MULTILINE)

# The router suite counts the runs of a testbench that did not build as
# failed, so its own build message decides first.
ROUTER_BUILD_FAILED = re.compile(r"^build of router testbench \S+ failed", re.M)

# ----------------------------------------------------------------------------
# Copy and apply
# ----------------------------------------------------------------------------


def copy_tree(root, work):
    """Copy the files of root that git does not ignore to work."""
    if work.exists():
        shutil.rmtree(work)
    top = subprocess.run(["git", "rev-parse", "--show-toplevel"], cwd=root,
                         capture_output=True, text=True, check=False)
    if top.returncode == 0 and pathlib.Path(top.stdout.strip()).resolve() == root:
        listing = subprocess.run(
            ["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
            cwd=root, capture_output=True, check=True,
        )
        for name in filter(None, listing.stdout.decode().split("\0")):
            source = root / name
            if source.is_file():
                target = work / name
                target.parent.mkdir(parents=True, exist_ok=True)
                shutil.copy2(source, target)
    else:
        shutil.copytree(root, work, ignore=shutil.ignore_patterns("build", ".git"))


def apply(row, work):
    """Replace the row's line in the copy; False when the line is gone."""
    path = work / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Edits above the line move it: follow it when its text is unique
        found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return False
        number = found[0]
        row["line"] = str(number + 1)
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


# ----------------------------------------------------------------------------
# Run one mutant
# ----------------------------------------------------------------------------


def classify(returncode, log, work):
    """Killed, unless the recipe line that failed is a build command."""
    if returncode == 0:
        return "survived"
    if ROUTER_BUILD_FAILED.search(log):
        return "build-error"
    # A test that ran and reported is a kill, whatever line make names: make
    # gives the first line of a recipe that spans several lines
    if TEST_RAN.search(log):
        return "killed"
    failure = MAKE_FAILURE.search(log)
    if not failure:
        return "killed"
    place = re.search(r"\[([^:\]]+):(\d+):", log[failure.start():])
    if not place:
        return "killed"
    makefile = work / place.group(1)
    lines = makefile.read_text().splitlines() if makefile.exists() else []
    number = int(place.group(2)) - 1
    command = ""
    while 0 <= number < len(lines):
        command += lines[number]
        if not lines[number].rstrip().endswith("\\"):
            break
        number += 1
    return "build-error" if BUILD_COMMAND.search(command) else "killed"


def top_runs(test, build):
    """Result files of a top-level row, e.g. "top 1x7/harvest_line", else none."""
    words = test.split()
    if not words or words[0] != "top":
        return []
    if len(words) == 1 or not all(re.fullmatch(r"\w+/\w+", word) for word in words[1:]):
        sys.exit(f"run.py: bad top-level runs in test column: {test}")
    return [build / "top" / (word + ".result") for word in words[1:]]


def classify_top(returncode, log, runs):
    """Status of a top-level row and its log, the runs' own logs appended.

    The rule of a result file records the testbench's exit code and never
    fails, so a failing make is a build error. A run that failed counts as a
    kill only when its log holds the testbench's or an assertion's report.
    """
    if returncode != 0:
        return "build-error", log
    status = "survived"
    for result in runs:
        code = result.read_text().split()[0] if result.exists() else "missing"
        text = result.with_suffix(".txt")
        output = text.read_text(errors="replace") if text.exists() else ""
        log += f"\n==== {result.parent.name}/{result.stem}: exit {code}\n" + output
        if code != "0":
            if not TEST_RAN.search(output):
                return "no-report", log
            status = "killed"
    return status, log


def copy_environment():
    """Environment of a copy's make, less the variables of the calling make.

    A make that started this script passes its command-line variables on
    through MAKEFLAGS. BUILD among them would point every copy at one
    shared build folder, so only the options and job slots are kept.
    """
    environment = dict(os.environ)
    flags = environment.get("MAKEFLAGS", "")
    if " -- " in " " + flags:
        flags = (" " + flags).split(" -- ")[0].strip()
    environment["MAKEFLAGS"] = flags
    environment.pop("MAKEOVERRIDES", None)
    return environment


def run_one(row, root, work_root, timeout):
    start = time.monotonic()
    work = work_root / row["id"]
    copy_tree(root, work)
    if not apply(row, work):
        return row["id"], "line-gone", 0, 0
    # The test column is a make target, with variables that narrow it where
    # given. A make that started this script shares its job slots with the
    # make of each copy, which stops at the first failure even under make -k.
    # Own process group, so a time-out also ends the simulation under make.
    usage = work_root / (row["id"] + ".cpu")
    build = work / "build"
    runs = top_runs(row["test"], build)
    targets = [str(result) for result in runs] if runs else shlex.split(row["test"])
    command = ["/usr/bin/time", "-f", "%U %S", "-o", str(usage),
               "make", "--no-keep-going", "BUILD=" + str(build)] + targets
    process = subprocess.Popen(
        command, cwd=work, stdout=subprocess.PIPE, env=copy_environment(),
        stderr=subprocess.STDOUT, text=True, start_new_session=True,
    )
    try:
        log, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return row["id"], "timeout", round(time.monotonic() - start), None
    if runs:
        status, log = classify_top(process.returncode, log, runs)
    else:
        status = classify(process.returncode, log, work)
    (work_root / (row["id"] + ".log")).write_text(log)
    if status == "killed":
        shutil.rmtree(work, ignore_errors=True)
    return row["id"], status, round(time.monotonic() - start), processor_seconds(usage)


def processor_seconds(usage):
    """User plus system time of the test's make and its children."""
    try:
        user, system = usage.read_text().split()[-2:]
        return round(float(user) + float(system))
    except (OSError, ValueError):
        return None


def read_waivers(path):
    """Waived row ids and their reasons."""
    if not path.exists():
        return {}
    waivers = {}
    for text in path.read_text().splitlines():
        if text.startswith("#") or text.startswith("id\t") or not text.strip():
            continue
        mutant, _, reason = text.partition("\t")
        if not reason.strip():
            sys.exit(f"run.py: waiver of {mutant} gives no reason")
        waivers[mutant] = reason.strip()
    return waivers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default=str(draw.TABLE))
    parser.add_argument("--work", default="build/mutants", help="scratch folder for copies")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    parser.add_argument("--allowed", type=int, default=2, help="survivors allowed")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--first", default="", help="tests whose rows start first")
    parser.add_argument("--ids", default="", help="run only these rows, e.g. M039 M040")
    parser.add_argument("--waivers", default=str(WAIVERS))
    parser.add_argument("--waived", choices=("skip", "run", "only"), default="skip",
                        help="skip the waived rows, run them too, or run only them")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    work_root = pathlib.Path(args.work).resolve()
    work_root.mkdir(parents=True, exist_ok=True)
    if work_root == root:
        sys.exit("run.py: the work folder must not be the product tree")

    table = pathlib.Path(args.table)
    rows = draw.read_rows(table)
    if not rows:
        sys.exit("run.py: the mutant table has no rows")

    # A row proved equivalent keeps its status; its test column names the
    # make target of the proof, which is not a test of the mutant
    # The longest tests start first, so that none of them is left alone at the end
    pending = [r for r in rows if r["status"] != "equivalent"]

    # A waived survivor keeps its status and counts against the survivors
    # allowed, so skipping its run cannot turn a failing run into a passing
    # one. A waived row that has not survived a run is run as usual.
    waivers = read_waivers(pathlib.Path(args.waivers))
    unknown = set(waivers) - {r["id"] for r in rows}
    if unknown:
        sys.exit(f"run.py: waivers name no rows {' '.join(sorted(unknown))}")
    skipped = {r["id"] for r in pending if r["id"] in waivers and r["status"] == "survived"}
    if args.waived == "skip":
        pending = [r for r in pending if r["id"] not in skipped]
    elif args.waived == "only":
        pending = [r for r in pending if r["id"] in waivers]
    if args.ids:
        chosen = set(args.ids.replace(",", " ").split())
        unknown = chosen - {r["id"] for r in rows}
        if unknown:
            sys.exit(f"run.py: no rows {' '.join(sorted(unknown))}")
        pending = [r for r in pending if r["id"] in chosen]
    first = shlex.split(args.first)
    pending.sort(key=lambda r: first.index(r["test"]) if r["test"] in first else len(first))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, root, work_root, args.timeout), pending))

    status = {r["id"]: r["status"] for r in rows}
    status.update({mutant: result for mutant, result, _, _ in results})
    seconds = {mutant: (elapsed, cpu) for mutant, _, elapsed, cpu in results}
    print("id\tstatus\twall\tcpu\tline\toperator")
    for row in rows:
        row["status"] = status[row["id"]]
        elapsed, cpu = seconds.get(row["id"], ("-", "-"))
        cpu = "?" if cpu is None else cpu
        print(f"{row['id']}\t{row['status']}\t{elapsed}\t{cpu}\t{row['file']}:{row['line']}\t{row['operator']}")
    for mutant in sorted(skipped - set(seconds)):
        print(f"{mutant}: waived, not run: {waivers[mutant]}")
    # Only the rows of this run change, so rows added or edited meanwhile stay
    ran = {r["id"]: r for r in rows if r["id"] in seconds}
    current = draw.read_rows(table)
    for row in current:
        if row["id"] in ran:
            row["line"] = ran[row["id"]]["line"]
            row["status"] = ran[row["id"]]["status"]
    draw.write_rows(table, current)

    survivors = [r for r in rows if r["status"] in ("survived", "timeout", "no-report")]
    killed = sum(r["status"] == "killed" for r in rows)
    equivalent = sum(r["status"] == "equivalent" for r in rows)
    print(f"{killed} killed, {equivalent} equivalent, {len(survivors)} survived or timed out, "
          f"{len(rows) - killed - equivalent - len(survivors)} not run (build error or line gone)")
    if len(survivors) > args.allowed:
        sys.exit(f"run.py: {len(survivors)} survivors, {args.allowed} allowed")


if __name__ == "__main__":
    main()
