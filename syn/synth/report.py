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
INSTANCES_OF_TOP = ["mi_rx", "mi_prs", "mi_stage", "mi_tmd", "mi_fw", "mi_dep", "mi_rpt", "mi_csr"]

CELL_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
TOTAL_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
AREA_LINE = re.compile(r"Chip area for (?:module|top module) '\\?(\S+)': ([\d.]+)")
STAT_OTHER = re.compile(r"^(\d+\. Printing statistics\.|=== .+ ===|\s+\+-+Local Count, excluding submodules\."
                        r"|\s+\|\s+\+-Local Area, excluding submodules\.|\s+\|\s+\|\s*"
                        r"|\s+of which used for sequential elements: .*|\s+\d+\s+-\s+[a-z ]+)$")
SLACK_LINE = re.compile(r"^worst slack max (-?[\d.]+)$")
TNS_LINE = re.compile(r"^tns max (-?[\d.]+)$")
POINT_LINE = re.compile(r"^(Startpoint|Endpoint): (\S+)")
PATH_OTHER = re.compile(r"^(Path Group: \S+|Path Type: max|\s+\([a-z -]+ clocked by \S+\)|Fanout\s+Delay\s+Time\s+Description|-+)$")
STEP_LINE = re.compile(r"^\s+(?:(\d+)\s+)?(?:-?[\d.]+\s+)?-?[\d.]+ [\^v] (\S+) \((\S+)\)$")
ARRIVAL_LINE = re.compile(r"^\s+-?[\d.]+\s+data arrival time$")
SUM_LINE = re.compile(r"^\s+(?:-?[\d.]+\s+){1,2}[a-z].*$")
PATH_SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
REG_SUFFIX = re.compile(r"_reg$")
ELAPSED_LINE = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)")
MEMORY_LINE = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")
TIME_OTHER = re.compile(r"^\t\S.*: .*$")


def fail(message):
    print(f"ERROR: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def unparsed(path, number, line):
    fail(f"unparsed line {number} of {path}: {line!r}")


def parse_stat(path):
    cells = None
    area = None
    macros = {}
    flops = 0
    for number, line in enumerate(read(path), 1):
        if not line.strip() or STAT_OTHER.match(line):
            continue
        total = TOTAL_LINE.match(line)
        if total:
            cells = int(total.group(1))
            continue
        found = AREA_LINE.search(line)
        if found:
            area = float(found.group(2))
            continue
        cell = CELL_LINE.match(line)
        if not cell:
            unparsed(path, number, line)
        count, name = int(cell.group(1)), cell.group(2)
        if name.startswith("DFF"):
            flops += count
        elif name.startswith("fake"):
            macros[name] = macros.get(name, 0) + count
    if cells is None or area is None:
        fail(f"no cell count or area in {path}")
    return cells, flops, macros, area


def parse_slack(path):
    slack = None
    for number, line in enumerate(read(path), 1):
        found = SLACK_LINE.match(line.strip())
        if found:
            slack = float(found.group(1))
        elif not TNS_LINE.match(line.strip()):
            unparsed(path, number, line)
    if slack is None:
        fail(f"no worst slack in {path}")
    return slack


def parse_paths(path):
    """Each path with its end points, cells on the path and largest fan-out."""
    paths = []
    current = None
    for number, line in enumerate(read(path), 1):
        point = POINT_LINE.match(line)
        step = STEP_LINE.match(line)
        found = PATH_SLACK.match(line)
        if point and point.group(1) == "Startpoint":
            current = {"start": point.group(2), "end": None, "steps": 0, "fanout": 0, "net": None,
                       "arrived": False}
        elif point and current:
            current["end"] = point.group(2)
        elif step and current and current["arrived"]:
            continue
        elif step and current:
            current["steps"] += 1
            fanout = int(step.group(1) or 0)
            if fanout > current["fanout"]:
                current["fanout"] = fanout
                current["net"] = step.group(2)
        elif found and current and current["end"]:
            current["slack"] = float(found.group(1))
            paths.append(current)
            current = None
        elif current and ARRIVAL_LINE.match(line):
            current["arrived"] = True
        elif not (not line.strip() or PATH_OTHER.match(line) or SUM_LINE.match(line)):
            unparsed(path, number, line)
    if current is not None:
        fail(f"path without slack at the end of {path}")
    if not paths:
        fail(f"no timing path in {path}")
    return paths


def parse_time(path):
    elapsed = memory = None
    for number, line in enumerate(read(path), 1):
        if not TIME_OTHER.match(line):
            unparsed(path, number, line)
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


def worst(paths):
    return min(paths, key=lambda item: item["slack"])


def main():
    if len(sys.argv) < 3:
        fail("usage: report.py BUILD_DIR UNIT...")
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = {}
    for unit in units:
        folder = root / unit
        row = {}
        row["cells"], row["flops"], row["macros"], row["area"] = parse_stat(folder / "stat.txt")
        row["slack"] = parse_slack(folder / "timing.txt")
        row["raw_slack"] = parse_slack(folder / "timing_raw.txt")
        row["paths"] = parse_paths(folder / "paths.txt")
        row["raw_paths"] = parse_paths(folder / "paths_raw.txt")
        row["elapsed"], row["memory"] = parse_time(folder / "time.txt")
        row["sta_elapsed"], row["sta_memory"] = parse_time(folder / "sta_time.txt")
        rows[unit] = row

    # =========================================================================
    # Unit table
    # =========================================================================
    print("Unit               Cells    Flops  Macros                          Area um2   WNS ps  "
          "Unrepaired   Yosys     Peak MB  STA       Peak MB")
    for unit, row in rows.items():
        kinds = ", ".join(f"{count} {name}" for name, count in sorted(row["macros"].items())) or "none"
        label = unit if unit != TOP else "mi_top (glue)"
        print(f"{label:<14} {row['cells']:>9} {row['flops']:>8}  {kinds:<30} {row['area']:>11.1f} "
              f"{row['slack']:>8.1f} {row['raw_slack']:>11.1f}   {row['elapsed']:<9} "
              f"{row['memory'] // 1024:>7}  {row['sta_elapsed']:<9} {row['sta_memory'] // 1024:>7}")

    # The top is timed with every unit netlist linked under the glue, so its
    # slack covers the units and every path between them
    if TOP in rows:
        total_cells = total_flops = total_macros = 0
        total_area = 0.0
        for unit in [TOP] + [name for name in INSTANCES_OF_TOP]:
            if unit not in rows:
                fail(f"top total needs the reports of {unit}")
            row = rows[unit]
            copies = INSTANCES.get(unit, 1)
            total_cells += copies * row["cells"]
            total_flops += copies * row["flops"]
            total_area += copies * row["area"]
            total_macros += copies * sum(row["macros"].values())
        print(f"{'top total':<14} {total_cells:>9} {total_flops:>8}  {str(total_macros) + ' macros':<30} "
              f"{total_area:>11.1f} {rows[TOP]['slack']:>8.1f} {rows[TOP]['raw_slack']:>11.1f}")
        summed = ", ".join(f"{unit} x{INSTANCES.get(unit, 1)}" for unit in INSTANCES_OF_TOP)
        print(f"The top total is the glue plus {summed}, timed linked.")

    # =========================================================================
    # Worst paths
    # =========================================================================
    print()
    print("Worst path of each unit (slack ps, cells on the path, largest fan-out)")
    for unit, row in rows.items():
        for kind, paths in (("buffered", row["paths"]), ("unbuffered", row["raw_paths"])):
            path = worst(paths)
            print(f"{unit:<10} {kind:<10} {path['slack']:>8.1f} {path['steps'] - 1:>4} {path['fanout']:>5}  "
                  f"{signal(path['start'])} -> {signal(path['end'])}")
    print()
    print("Worst distinct paths after buffering")
    for unit, row in rows.items():
        for path in distinct(row["paths"], 3):
            print(f"{unit:<10} {path['slack']:>8.1f} {path['steps'] - 1:>4}  "
                  f"{signal(path['start'])} -> {signal(path['end'])}")
    print()
    print(f"{sum(1 for row in rows.values() if row['slack'] < 0)} units with negative slack")


if __name__ == "__main__":
    main()
