#!/usr/bin/env python3
# =============================================================================
# cell_count.py : cell counts of designs linked by concatenation
# =============================================================================
"""Print the cell count of each named design from its Yosys stat.txt.

A design synthesized with its parts as boxes counts each box instance as the
cell count of the part, read from the part's own stat.txt. Boxes are the
cells without area below the total. A missing report
or a stat.txt without a total fails the run.
"""

import argparse
import re
import sys
from pathlib import Path

TOTAL_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
BOX_LINE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")


def fail(message):
    print(f"ERROR: {message}", file=sys.stderr)
    sys.exit(1)


def count(stat_dir, design):
    path = stat_dir / design / "stat.txt"
    if not path.is_file():
        fail(f"missing report {path}")
    total = None
    boxes = {}
    for line in path.read_text().splitlines():
        found = TOTAL_LINE.match(line)
        if found:
            total = int(found.group(1))
            continue
        found = BOX_LINE.match(line)
        if found and total is not None:
            boxes[found.group(2)] = int(found.group(1))
    if total is None:
        fail(f"no cell count in {path}")
    for part, instances in boxes.items():
        total += instances * (count(stat_dir, part) - 1)
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat_dir", type=Path)
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()
    for design in args.designs:
        print(f"{design:<16} {count(args.stat_dir, design):>10,}")


if __name__ == "__main__":
    main()
