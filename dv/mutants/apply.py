#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import apply, read_table  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Apply one mutant of the table to a copy of the tree.")
    parser.add_argument("id")
    parser.add_argument("tree")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if not rows:
        sys.exit(f"error: {args.id} is not in {args.table}")
    if not apply(rows[0], args.tree):
        sys.exit(f"error: {args.id}: {rows[0]['file']} line {rows[0]['line']} no longer holds the old text")
    print(f"{args.id}: {rows[0]['file']}:{rows[0]['line']} mutated in {args.tree}")


if __name__ == "__main__":
    main()
