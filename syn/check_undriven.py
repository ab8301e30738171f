#!/usr/bin/env python3
# =============================================================================
# check_undriven.py : find undriven variables and list RAM wrapper sizes
# =============================================================================
"""The slang front end drives every variable bit that nothing assigns from a
constant x through a $buf cell, which the check pass of yosys takes as a
driver. This script lists those cells and fails if there is one. With
--rams it also writes the size of every RAM wrapper array in the dump, one
"module words width" line each, for the macro build's wrapper checks."""

import argparse
import os
import re
import sys

X_CONSTANT = re.compile(r"\d+'[01xzm-]*x")
WRAPPERS = {"mi_ram_1p.sv": "mi_ram_1p", "mi_ram_2p.sv": "mi_ram_2p"}


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="RTLIL dump of the $buf cells and memories")
    parser.add_argument("--rams", help="write the RAM wrapper sizes to this file")
    args = parser.parse_args()

    found = []
    rams = set()
    module = cell_type = driven = source = None
    x_input = False
    with open(args.dump, encoding="utf-8") as dump:
        for line in dump:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                module = words[1]
            elif words[0] == "attribute" and words[1] == "\\src":
                source = os.path.basename(words[2].strip('"').split(":")[0])
            elif words[0] == "memory":
                # memory width W size S [offset O] NAME
                fields = dict(zip(words[1:-1:2], words[2:-1:2]))
                if source in WRAPPERS:
                    if not re.search(r"[\\.]g_flop\.mem$", words[-1]):
                        print(f"ERROR: unexpected array {words[-1]} in {source}")
                        return 1
                    rams.add((WRAPPERS[source], int(fields["size"]), int(fields["width"])))
                source = None
            elif words[0] == "wire":
                source = None
            elif words[0] == "cell":
                cell_type, x_input, driven, source = words[1], False, None, None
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

    if args.rams:
        if not rams:
            print("ERROR: no RAM wrapper array in the dump")
            return 1
        with open(args.rams, "w", encoding="utf-8") as output:
            for name, words, width in sorted(rams):
                output.write(f"{name} {words} {width}\n")
        print(f"check_undriven: {len(rams)} RAM wrapper sizes written to {args.rams}")
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
