#!/usr/bin/env python3
# =============================================================================
# report.py : per-unit synthesis and timing table
# =============================================================================
"""Print the synthesis table of make synth from the Yosys and OpenSTA reports.

Every unit named on the command line must have a complete set of reports, and
the top also its boundary report. A missing file or an unparsed line fails
the run.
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
UNKNOWN_AREA = re.compile(r"^\s+Area for cell type \\?(\S+) is unknown!$")
SLACK_LINE = re.compile(r"^worst slack max (-?[\d.]+)$")
TNS_LINE = re.compile(r"^tns max (-?[\d.]+)$")
POINT_LINE = re.compile(r"^(Startpoint|Endpoint): (\S+)")
PATH_OTHER = re.compile(r"^(Path Group: \S+|Path Type: max|\s+\([a-z -]+ clocked by \S+\)|Fanout\s+Delay\s+Time\s+Description|-+)$")
STEP_LINE = re.compile(r"^\s+(?:(\d+)\s+)?(?:-?[\d.]+\s+)?-?[\d.]+ [\^v] (\S+) \((\S+)\)$")
EXTERNAL_LINE = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [\^v] input external delay$")
ARRIVAL_LINE = re.compile(r"^\s+-?[\d.]+\s+data arrival time$")
SUM_LINE = re.compile(r"^\s+(?:-?[\d.]+\s+){1,2}[a-z].*$")
PATH_SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
REG_SUFFIX = re.compile(r"_reg$")
ELAPSED_LINE = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)")
MEMORY_LINE = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")
TIME_OTHER = re.compile(r"^\t\S.*: .*$")
MODULE_LINE = re.compile(r"^module \\?(\S+)\s*\(")
BOUNDARY_HEAD = re.compile(r"^clock period ([\d.]+) port budget ([\d.]+) output limit ([\d.]+)$")
BOUNDARY_CELL = re.compile(r"^instance (\S+) unit (\S+) inputs (\d+) arrival (\S+) at (\S+) internal (\S+) at (\S+) "
                           r"outputs (\d+) required (\S+) at (\S+) internal (\S+) at (\S+)$")
BOUNDARY_COUNTS = ["inputs later than budget", "inputs later than budget from units and glue",
                   "outputs required before limit", "outputs required before limit from units and glue"]
UNTIMED_REASONS = ["unconnected", "constant", "no_model_arc", "no_source", "no_check", "unknown"]
BOUNDARY_COUNT = re.compile(r"^(" + "|".join(BOUNDARY_COUNTS) + r") (\d+)$")
UNTIMED_COUNT = re.compile(r"^pins untimed (" + "|".join(UNTIMED_REASONS) + r") (\d+)$")
UNTIMED_LINE = re.compile(r"^untimed (" + "|".join(UNTIMED_REASONS[1:]) + r") (\S+)$")
LINK_WARNING = re.compile(r"(module|port) \S+ not found")


def fail(message):
    print(f"ERROR: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def unparsed(path, number, line):
    fail(f"unparsed line {number} of {path}: {line!r}")


def parse_stat(path, boxes=()):
    cells = None
    area = None
    macros = {}
    flops = 0
    for number, line in enumerate(read(path), 1):
        if not line.strip() or STAT_OTHER.match(line):
            continue
        # Only a unit box of the glue may lack an area
        unknown = UNKNOWN_AREA.match(line)
        if unknown and unknown.group(1) in boxes:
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
        if name in boxes:
            cells -= count
        elif name.startswith("DFF"):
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
        elif current and EXTERNAL_LINE.match(line):
            continue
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
            if not current["arrived"]:
                current["arrival"] = float(line.split()[0])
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


def seconds(elapsed):
    total = 0.0
    for field in elapsed.split(":"):
        total = total * 60 + float(field)
    return total


def clock(total):
    total = int(round(total))
    if total >= 3600:
        return f"{total // 3600}:{total // 60 % 60:02d}:{total % 60:02d}"
    return f"{total // 60}:{total % 60:02d}"


def parts_of(root, unit):
    """Modules of a unit netlist that were synthesized as runs of their own."""
    parts = []
    with open(root / unit / "netlist.v") as netlist:
        for line in netlist:
            found = MODULE_LINE.match(line)
            if found and found.group(1) != unit and (root / found.group(1) / "time.txt").is_file():
                parts.append(found.group(1))
    return parts


def parse_commit(path):
    """Commit of the RTL that a netlist was synthesized from."""
    lines = read(path)
    found = re.match(r"^([0-9a-f]{7,40}) (clean|dirty)$", lines[0]) if len(lines) == 1 else None
    if not found:
        fail(f"unparsed RTL commit in {path}")
    return found.group(1) + ("" if found.group(2) == "clean" else " with uncommitted changes")


def parse_boundary(path):
    """Worst boundary pins of every unit instance under the top."""
    head = None
    cells = []
    counts = {}
    untimed = []
    for number, line in enumerate(read(path), 1):
        found = BOUNDARY_HEAD.match(line)
        if found:
            head = [float(value) for value in found.groups()]
            continue
        found = BOUNDARY_CELL.match(line)
        if found:
            fields = found.groups()
            cell = {"name": fields[0], "unit": fields[1], "inputs": int(fields[2]), "outputs": int(fields[7])}
            for key, value, pin in (("arrival", fields[3], fields[4]), ("arrival_internal", fields[5], fields[6]),
                                    ("required", fields[8], fields[9]),
                                    ("required_internal", fields[10], fields[11])):
                cell[key] = None if value == "none" else float(value)
                cell[key + "_pin"] = pin
            cells.append(cell)
            continue
        found = BOUNDARY_COUNT.match(line) or UNTIMED_COUNT.match(line)
        if found:
            counts[found.group(1)] = int(found.group(2))
            continue
        found = UNTIMED_LINE.match(line)
        if found:
            untimed.append(found.groups())
            continue
        unparsed(path, number, line)
    if head is None or len(counts) != len(BOUNDARY_COUNTS) + len(UNTIMED_REASONS):
        fail(f"incomplete boundary report {path}")
    for reason in UNTIMED_REASONS[1:]:
        if sum(1 for item in untimed if item[0] == reason) != counts[reason]:
            fail(f"the untimed {reason} pins listed in {path} differ from their count")
    return head, cells, counts, untimed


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
        boxes = INSTANCES_OF_TOP if unit == TOP else ()
        row["cells"], row["flops"], row["macros"], row["area"] = parse_stat(folder / "stat.txt", boxes)
        row["slack"] = parse_slack(folder / "timing.txt")
        row["raw_slack"] = parse_slack(folder / "timing_raw.txt")
        row["paths"] = parse_paths(folder / "paths.txt")
        row["raw_paths"] = parse_paths(folder / "paths_raw.txt")
        row["ports"] = parse_paths(folder / "ports.txt")
        row["elapsed"], row["memory"] = parse_time(folder / "time.txt")
        row["sta_elapsed"], row["sta_memory"] = parse_time(folder / "sta_time.txt")

        # A unit built by parts is given the sum of its Yosys runs
        row["runs"] = 1
        total = seconds(row["elapsed"])
        parts = parts_of(root, unit)
        for part in parts:
            elapsed, memory = parse_time(root / part / "time.txt")
            total += seconds(elapsed)
            row["memory"] = max(row["memory"], memory)
            row["runs"] += 1
        row["elapsed"] = clock(total)
        row["commits"] = {parse_commit(root / name / "rtl_commit.txt") for name in [unit] + parts}
        row["sta_elapsed"] = clock(seconds(row["sta_elapsed"]))
        if unit == TOP:
            row["boundary"] = parse_boundary(folder / "boundary.txt")

            # A unit model that lacks a pin of its instance leaves that net open
            for number, line in enumerate(read(folder / "sta.log"), 1):
                if LINK_WARNING.search(line):
                    fail(f"line {number} of {folder / 'sta.log'}: {line.strip()}")
        rows[unit] = row

    # The table is of one RTL: every netlist read the same commit
    commits = set().union(*(row["commits"] for row in rows.values()))
    if len(commits) != 1:
        fail(f"netlists of more than one RTL commit: {', '.join(sorted(commits))}")
    print(f"RTL commit {commits.pop()} for every unit and part")

    # =========================================================================
    # Unit table
    # =========================================================================
    print("Unit               Cells    Flops  Macros                          Area um2   WNS ps  "
          "Unrepaired   Yosys         Runs  Peak MB  STA       Peak MB")
    for unit, row in rows.items():
        kinds = ", ".join(f"{count} {name}" for name, count in sorted(row["macros"].items())) or "none"
        label = unit if unit != TOP else "mi_top (glue)"
        print(f"{label:<14} {row['cells']:>9} {row['flops']:>8}  {kinds:<30} {row['area']:>11.1f} "
              f"{row['slack']:>8.1f} {row['raw_slack']:>11.1f}   {row['elapsed']:<13} {row['runs']:>4} "
              f"{row['memory'] // 1024:>8}  {row['sta_elapsed']:<9} {row['sta_memory'] // 1024:>7}")

    # The top run times the glue and every path across a unit boundary, and
    # each unit run the paths inside that unit, so the design is the worst
    # of them all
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
        slack = min(rows[unit]["slack"] for unit in [TOP] + INSTANCES_OF_TOP)
        raw_slack = min(rows[unit]["raw_slack"] for unit in [TOP] + INSTANCES_OF_TOP)
        print(f"{'top total':<14} {total_cells:>9} {total_flops:>8}  {str(total_macros) + ' macros':<30} "
              f"{total_area:>11.1f} {slack:>8.1f} {raw_slack:>11.1f}")
        summed = ", ".join(f"{unit} x{INSTANCES.get(unit, 1)}" for unit in INSTANCES_OF_TOP)
        print(f"The top total is the glue plus {summed}. Its slack is the worst of the top run and the unit runs.")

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

    # Input ports arrive at the port budget and outputs must leave by it
    print()
    print("Worst input port to register and worst path to an output port (slack ps, arrival ps, cells)")
    for unit, row in rows.items():
        for path in row["ports"]:
            print(f"{unit:<10} {path['slack']:>8.1f} {path['arrival']:>8.1f} {path['steps'] - 1:>4}  "
                  f"{signal(path['start'])} -> {signal(path['end'])}")

    # =========================================================================
    # Unit boundaries
    # =========================================================================
    if TOP in rows:
        (period, budget, limit), cells, counts, untimed = rows[TOP]["boundary"]
        found = {}
        for cell in cells:
            found[cell["unit"]] = found.get(cell["unit"], 0) + 1
        for unit in INSTANCES_OF_TOP:
            if found.get(unit, 0) != INSTANCES.get(unit, 1):
                fail(f"{found.get(unit, 0)} instances of {unit} in the boundary report of {TOP}")
        print()
        print(f"Unit boundaries in the top, against inputs by {budget:.0f} ps and outputs free from "
              f"{limit:.0f} ps of {period:.0f} ps, over every path and over paths from units and glue only")
        print("Instance              Inputs  Arrival ps  Pin                    From units  Pin                    "
              "Outputs  Required ps  Pin                    From units  Pin")

        def text(value):
            return "none" if value is None else f"{value:.1f}"

        for cell in sorted(cells, key=lambda item: item["name"]):
            print(f"{cell['name']:<21} {cell['inputs']:>6}  {text(cell['arrival']):>10}  {cell['arrival_pin']:<22} "
                  f"{text(cell['arrival_internal']):>10}  {cell['arrival_internal_pin']:<22} "
                  f"{cell['outputs']:>7}  {text(cell['required']):>11}  {cell['required_pin']:<22} "
                  f"{text(cell['required_internal']):>10}  {cell['required_internal_pin']}")
        for name, count in counts.items():
            label = name if name in BOUNDARY_COUNTS else f"pins untimed, {name.replace('_', ' ')}"
            print(f"{label}: {count} pins")

        # A boundary pin without timing for no known reason is a check not run
        unknown = [pin for reason, pin in untimed if reason == "unknown"]
        if unknown:
            fail(f"{len(unknown)} unit pins in the top without timing for no known reason, first {unknown[0]}")

    print()
    print(f"{sum(1 for row in rows.values() if row['slack'] < 0)} units with negative slack")


if __name__ == "__main__":
    main()
