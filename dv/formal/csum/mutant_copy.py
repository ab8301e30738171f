#!/usr/bin/env python3
# =============================================================================
# mutant_copy.py : one mutant row applied to a renamed copy
# =============================================================================
"""Write a copy of the file of a row of dv/mutants/mutants.tsv with the row's
fault applied and the module renamed, for an equivalence proof."""

import argparse
import csv
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--suffix", default="_mutant")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    with open(args.table) as handle:
        lines = [text for text in handle if not text.startswith("#") and text.strip()]
    rows = [row for row in csv.DictReader(lines, delimiter="\t") if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"mutant_copy: row {args.id} not found once in {args.table}")
    row = rows[0]

    with open(f"{args.root}/{row['file']}") as handle:
        source = handle.read().split("\n")
    index = int(row["line"]) - 1
    if source[index].strip() != row["old"].strip():
        sys.exit(f"mutant_copy: line {row['line']} of {row['file']} no longer reads '{row['old']}'")
    source[index] = source[index].replace(row["old"].strip(), row["new"].strip())

    text = "\n".join(source)
    text, renamed = re.subn(r"^module (\w+)", lambda match: f"module {match.group(1)}{args.suffix}",
                            text, count=1, flags=re.MULTILINE)
    if renamed != 1:
        sys.exit(f"mutant_copy: no module declaration in {row['file']}")
    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
