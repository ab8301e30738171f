#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : pass or fail a layout from the flow's reports
# =============================================================================

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SIGNOFF_LINE = re.compile(
    r"^(?:slack (?P<corner>\S+) (?P<check>setup|hold) (?P<slack>-?[0-9.]+|none)"
    r"|(?P<key>cells|macros|unrouted) (?P<count>[0-9]+)"
    r"|area (?P<area>[0-9.]+))$"
)
DRC_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
STEP_TIME = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.$"
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_signoff(path):
    figures = {"slack": {}}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if match["corner"]:
            if match["slack"] == "none":
                raise ReportError(f"{path}:{number}: no timed path at {match['corner']}")
            figures["slack"][(match["corner"], match["check"])] = float(match["slack"])
        elif match["key"]:
            figures[match["key"]] = int(match["count"])
        else:
            figures["area"] = float(match["area"])
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
    for key in ("cells", "macros", "unrouted", "area"):
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


def read_drc(log_dir, report_dir):
    counts = DRC_COUNT.findall(read(log_dir / "5_2_route.log"))
    if not counts:
        raise ReportError(f"{log_dir / '5_2_route.log'}: no violation count")
    count = int(counts[-1])

    # The router log decides, and a marker file, where written, must agree
    marker = report_dir / "5_route_drc.rpt"
    listed = 0
    if marker.is_file():
        listed = sum(1 for line in read(marker).splitlines() if line.startswith("violation type"))
    if listed != count:
        raise ReportError(f"{marker} lists {listed} violations, the router log {count}")
    return count


def read_run(log_dir):
    seconds = 0.0
    peak_kb = 0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    for log in logs:
        lines = [line for line in read(log).splitlines() if line.startswith("Elapsed time:")]
        if not lines:
            raise ReportError(f"{log}: no elapsed time line")
        match = STEP_TIME.match(lines[-1])
        if not match:
            raise ReportError(f"{log}: unparsed line '{lines[-1]}'")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=pathlib.Path, help="flow WORK_HOME")
    parser.add_argument("--design", required=True, help="DESIGN_NAME")
    args = parser.parse_args()

    leaf = pathlib.Path("asap7") / args.design / "base"
    log_dir = args.work / "logs" / leaf
    report_dir = args.work / "reports" / leaf

    try:
        figures = read_signoff(report_dir / "6_mi_signoff.rpt")
        drc = read_drc(log_dir, report_dir)
        seconds, peak_kb = read_run(log_dir)
    except ReportError as error:
        print(f"pnr {args.design}: FAIL, {error}")
        return 1

    failures = []
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for (corner, check), slack in sorted(figures["slack"].items()):
        if slack < 0:
            failures.append(f"{check} slack {slack:.1f} ps at {corner}")

    print(f"pnr {args.design}")
    print(f"  cells            {figures['cells']}")
    print(f"  macros           {figures['macros']}")
    print(f"  area             {figures['area']:.1f} um^2")
    for corner in CORNERS:
        for check in CHECKS:
            print(f"  {check:5s} slack {corner}   {figures['slack'][(corner, check)]:.1f} ps")
    print(f"  router DRC       {drc}")
    print(f"  unrouted nets    {figures['unrouted']}")
    print(f"  run time         {seconds / 60:.1f} min")
    print(f"  peak memory      {peak_kb / 1048576:.1f} GB")
    if failures:
        print(f"pnr {args.design}: FAIL, " + ", ".join(failures))
        return 1
    print(f"pnr {args.design}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
