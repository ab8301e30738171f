#!/usr/bin/env python3
# =============================================================================
# check_undriven.py : find variables left undriven in an RTLIL dump
# =============================================================================
"""The slang front end drives every variable bit that nothing assigns from a
constant x through a $buf cell, which the check pass of yosys takes as a
driver. This script lists those cells and fails if there is one."""

import re
import sys

X_CONSTANT = re.compile(r"\d+'[01xzm-]*x")


def main() -> int:
    if len(sys.argv) != 2:
        print("usage: check_undriven.py DESIGN.il", file=sys.stderr)
        return 2

    found = []
    module = cell_type = driven = None
    x_input = False
    with open(sys.argv[1], encoding="utf-8") as dump:
        for line in dump:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                module = words[1]
            elif words[0] == "cell":
                cell_type, x_input, driven = words[1], False, None
            elif words[0] == "connect" and cell_type == "$buf":
                if words[1] == "\\A" and X_CONSTANT.search(line):
                    x_input = True
                elif words[1] == "\\Y":
                    driven = " ".join(words[2:])
            elif words[0] == "end" and cell_type is not None:
                if x_input:
                    found.append(f"{module}: {driven}")
                cell_type = None

    for entry in found:
        print(f"ERROR: undriven variable bits {entry}")
    print(f"check_undriven: {len(found)} undriven variables")
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
