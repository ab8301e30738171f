#!/usr/bin/env python3
# =============================================================================
# check_coverage.py : merge test coverage and check it
# =============================================================================
"""Merges the coverage data of the tests with verilator_coverage, reads the
line and branch figures of the RTL under rtl/ from its summary report, and
lists every cover point of the testbench or RTL that no test hit.

Verilator writes a branch arm (if, else, case item) as a line point whose
kind names the arm, and a plain statement block as kind "block". Blocks are
counted as lines and arms as branches. A point is one source location: the
counts of every instance and every build of a file are added, so a line that
only a reduced configuration reaches is counted once."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
BRANCH_KINDS = {"if", "else", "elsif", "case", "ternary", "branch"}
COVER_KINDS = {"user", "covergroup"}


def fields_of(key):
    """Splits a point key into its fields, in order."""
    fields = []
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields.append((name, value))
    return fields


def key_of(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields)


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(encoding="utf-8", errors="replace")
                                  .splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse coverage point")
        points.append((fields_of(match.group(1)), int(match.group(2))))
    return points


def write_points(path, points):
    with path.open("w", encoding="utf-8") as output:
        output.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            output.write(f"C '{key_of(fields)}' {count}\n")


def summary(path):
    """Returns {kind: (covered, total)} from verilator_coverage --report summary."""
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(path)],
                            cwd=ROOT, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"verilator_coverage failed: {result.stderr.strip()}")
    figures = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    return figures


def collect(args):
    """Returns the data files to merge and the problems found on the way."""
    errors = []
    builds = set(args.builds.split())
    verdicts = {}
    if args.results.exists():
        for line in args.results.read_text(encoding="utf-8").splitlines():
            name, verdict = line.split()
            verdicts[name] = verdict
    else:
        errors.append(f"no test results at {args.results}")
    files = []
    for line in args.tests.read_text(encoding="utf-8").splitlines():
        fields = line.split("#", 1)[0].split()
        if len(fields) < 2 or fields[1] not in builds:
            continue
        name = fields[0]
        data = args.data_dir / f"{name.replace('/', '_')}.dat"
        if data.exists():
            files.append(data)
        elif verdicts.get(name) == "fail":
            print(f"NOTE: {name} failed and left no coverage data, so it is not counted")
        else:
            errors.append(f"{name} left no coverage data")
    return files, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data-dir", type=Path, required=True)
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--tests", type=Path, default=ROOT / "dv" / "tests.txt")
    parser.add_argument("--builds", required=True, help="Verilator builds, space separated")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--minimum", type=float, required=True, help="percent")
    args = parser.parse_args()
    for name in ("data_dir", "results", "tests", "out"):
        setattr(args, name, getattr(args, name).resolve())

    files, errors = collect(args)
    if not files:
        errors.append("no coverage data to merge")
        for error in errors:
            print(f"ERROR: {error}")
        return 1

    # Merge every test
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                   cwd=ROOT, check=True)

    # RTL points folded over instances and builds
    rtl = {}
    covers = {}
    for fields, count in read_points(merged):
        values = dict(fields)
        kind = values.get("t", "")
        if kind in COVER_KINDS:
            name = values.get("h", "") if kind == "covergroup" else values.get("page", "")
            place = (values.get("f", ""), int(values.get("l", "0") or 0), values.get("n", ""),
                     name if kind == "covergroup" else "")
            label = f"{values.get('f')}:{values.get('l')} {kind} {name}"
            covers[place] = (label, covers.get(place, (label, 0))[1] + count)
            continue
        if not values.get("f", "").startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if values.get("o") in BRANCH_KINDS or kind == "branch":
            values["t"] = "branch"
            values["page"] = "v_branch/" + values.get("page", "").partition("/")[2]
        values.pop("h", None)
        folded = tuple((name, values[name]) for name, _ in fields if name in values)
        rtl[folded] = rtl.get(folded, 0) + count
    rtl_data = args.out / "rtl.dat"
    write_points(rtl_data, [(list(fields), count) for fields, count in sorted(rtl.items())])

    if not rtl:
        errors.append("the tests left no coverage point in rtl/")
    try:
        figures = summary(rtl_data) if rtl else {}
    except RuntimeError as error:
        errors.append(str(error))
        figures = {}
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    str(rtl_data)], cwd=ROOT, check=False, capture_output=True)

    # Figures against the minimum
    print(f"coverage: {len(files)} tests merged, RTL under rtl/ only")
    for kind, label in (("line", "lines"), ("branch", "branches")):
        covered, total = figures.get(kind, (0, 0))
        percent = 100.0 * covered / total if total else 0.0
        verdict = "ok" if total and percent >= args.minimum else "BELOW"
        print(f"  {label:9} {percent:6.2f}%  ({covered}/{total})  minimum {args.minimum:g}%  {verdict}")
        if verdict != "ok":
            errors.append(f"{label} coverage {percent:.2f}% is below {args.minimum:g}%")

    # Cover points of the test plan
    unhit = sorted(label for label, count in covers.values() if count == 0)
    print(f"  cover points {len(covers) - len(unhit)} of {len(covers)} hit")
    for label in unhit:
        print(f"  UNHIT {label}")
    if unhit:
        errors.append(f"{len(unhit)} cover points never hit")

    print(f"  annotated sources in {args.out / 'annotated'}")
    for error in errors:
        print(f"ERROR: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
