#!/usr/bin/env python3
# =============================================================================
# report.py : per-unit synthesis and timing table
# =============================================================================
"""Print the synthesis table of make synth from the Yosys and OpenSTA reports.

Every unit named on the command line must have a complete set of reports. A
missing file or an unparsed line fails the run.
"""

import re
import sys
from pathlib import Path

# Instances of each unit in the full design
INSTANCES = {"mi_stage": 6}
TOP = "mi_top"

CELL_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
TOTAL_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
AREA_LINE = re.compile(r"Chip area for (?:module|top module) '\\?(\S+)': ([\d.]+)")
SLACK_LINE = re.compile(r"^worst slack max (-?[\d.]+)$")
POINT_LINE = re.compile(r"^(Startpoint|Endpoint): (\S+)")
STEP_LINE = re.compile(r"^\s+\d+\s+-?[\d.]+\s+-?[\d.]+ [\^v] ")
PATH_SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
REG_SUFFIX = re.compile(r"_reg$")
ELAPSED_LINE = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)")
MEMORY_LINE = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")


def fail(message):
    print(f"ERROR: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def parse_stat(path):
    cells = flops = None
    area = None
    macros = {}
    flops = 0
    for line in read(path):
        total = TOTAL_LINE.match(line)
        if total:
            cells = int(total.group(1))
            continue
        found = AREA_LINE.search(line)
        if found:
            area = float(found.group(2))
            continue
        cell = CELL_LINE.match(line)
        if cell:
            count, name = int(cell.group(1)), cell.group(2)
            if name.startswith("DFF"):
                flops += count
            elif name.startswith("fake"):
                macros[name] = macros.get(name, 0) + count
    if cells is None or area is None:
        fail(f"no cell count or area in {path}")
    return cells, flops, macros, area


def parse_slack(path):
    for line in read(path):
        found = SLACK_LINE.match(line.strip())
        if found:
            return float(found.group(1))
    fail(f"no worst slack in {path}")


def parse_paths(path):
    paths = []
    current = None
    for line in read(path):
        point = POINT_LINE.match(line)
        if point and point.group(1) == "Startpoint":
            current = {"start": point.group(2), "end": None, "steps": 0}
        elif point:
            current["end"] = point.group(2)
        elif current and STEP_LINE.match(line):
            current["steps"] += 1
        elif current:
            found = PATH_SLACK.match(line)
            if found:
                current["slack"] = float(found.group(1))
                paths.append(current)
                current = None
    if not paths:
        fail(f"no timing path in {path}")
    return paths


def parse_time(path):
    elapsed = memory = None
    for line in read(path):
        found = ELAPSED_LINE.search(line)
        if found:
            elapsed = found.group(1)
        found = MEMORY_LINE.search(line)
        if found:
            memory = int(found.group(1))
    if elapsed is None or memory is None:
        fail(f"no run time or memory in {path}")
    return elapsed, memory


def signal(name):
    return REG_SUFFIX.sub("", name).replace("\\", "")


def bus(name):
    return re.sub(r"\[\d+\]", "", signal(name))


def distinct(paths, count):
    """Worst path of each start and end bus pair, worst first."""
    seen = set()
    kept = []
    for path in sorted(paths, key=lambda item: item["slack"]):
        key = (bus(path["start"]), bus(path["end"]))
        if key not in seen:
            seen.add(key)
            kept.append(path)
    return kept[:count]


def main():
    if len(sys.argv) < 3:
        fail("usage: report.py BUILD_DIR UNIT...")
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = {}
    for unit in units:
        folder = root / unit
        cells, flops, macros, area = parse_stat(folder / "stat.txt")
        slack = parse_slack(folder / "timing.txt")
        raw_slack = parse_slack(folder / "timing_raw.txt")
        paths = parse_paths(folder / "paths.txt")
        elapsed, memory = parse_time(folder / "time.txt")
        rows[unit] = (cells, flops, macros, area, slack, paths, elapsed, memory, raw_slack)

    print("Unit               Cells    Flops  Macros                          Area um2   WNS ps  "
          "Unrepaired   Run       Peak MB")
    for unit, (cells, flops, macros, area, slack, _, elapsed, memory, raw_slack) in rows.items():
        kinds = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
        label = unit if unit != TOP else "mi_top (glue)"
        print(f"{label:<14} {cells:>9} {flops:>8}  {kinds:<30} {area:>11.1f} {slack:>8.1f} "
              f"{raw_slack:>11.1f}   {elapsed:<9} {memory // 1024:>6}")

    if TOP in rows and all(unit in rows for unit in units):
        total_cells = total_flops = 0
        total_area = 0.0
        total_macros = 0
        worst = None
        for unit, (cells, flops, macros, area, slack, *_rest) in rows.items():
            copies = INSTANCES.get(unit, 1)
            total_cells += copies * cells
            total_flops += copies * flops
            total_area += copies * area
            total_macros += copies * sum(macros.values())
            worst = slack if worst is None else min(worst, slack)
        print(f"{'top total':<14} {total_cells:>9} {total_flops:>8}  {str(total_macros) + ' macros':<30} "
              f"{total_area:>11.1f} {worst:>8.1f}")
        summed = ", ".join(f"{unit} x{INSTANCES.get(unit, 1)}" for unit in rows if unit != TOP)
        print(f"The top total is the glue plus {summed}, and its slack is the worst of them.")

    print()
    print("Worst paths (slack ps, cells on the path including buffers)")
    for unit, (*_head, paths, _elapsed, _memory, _raw) in rows.items():
        for path in distinct(paths, 3):
            print(f"{unit:<10} {path['slack']:>8.1f} {path['steps'] - 1:>4}  "
                  f"{signal(path['start'])} -> {signal(path['end'])}")
    print()
    print(f"{sum(1 for row in rows.values() if row[4] < 0)} units with negative slack")


if __name__ == "__main__":
    main()
