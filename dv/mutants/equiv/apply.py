#!/usr/bin/env python3
# ============================================================================
# apply.py : write one mutated RTL file for an equivalence proof
# ============================================================================

import argparse
import pathlib
import shutil
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import draw  # noqa: E402
import run  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant", help="row id, e.g. M004")
    parser.add_argument("out", help="folder that receives the file at its own path")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default=str(draw.TABLE))
    args = parser.parse_args()

    rows = [r for r in draw.read_rows(pathlib.Path(args.table)) if r["id"] == args.mutant]
    if not rows:
        sys.exit(f"apply.py: no row {args.mutant}")
    row = rows[0]

    out = pathlib.Path(args.out)
    target = out / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    shutil.copy2(pathlib.Path(args.root) / row["file"], target)
    if not run.apply(row, out):
        sys.exit(f"apply.py: the line of {args.mutant} is gone from {row['file']}")
    print(f"{args.mutant}: {target}")


if __name__ == "__main__":
    main()
