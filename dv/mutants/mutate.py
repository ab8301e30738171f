#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw one-line RTL mutants and run them against their tests
# =============================================================================
"""draw: add rows for a unit to mutants.tsv.  run: apply each row to a copy
of the tree, build its test there and require the test to fail."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!+\-])\+(?![:=+])", "-"),
    (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    (r"(?<![<>=!])>=", ">"),
    (r"!\s*(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|last|sof|done|pending|busy|enable|en|"
    r"push|pop|full|empty|hit|miss|kind|skip|insert|err)\w*", re.IGNORECASE)


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n")
        handle.write("# the RTL, never to the product. Written by mutate.py draw.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def candidate_lines(path):
    """Lines of logic before the assertion section, with an applicable operator."""
    result = []
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, start=1):
        if re.search(r"//\s*=+\s*$", text) and number < len(lines) and \
                re.search(r"Assertions", lines[number]):
            break
        code = text.split("//")[0]
        if not code.strip() or "rst_n" in code or \
                re.match(r"\s*(import|localparam|parameter|typedef|input|output|logic|`)", code):
            continue
        for pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                new = re.sub(pattern, replacement, code, count=1) + text[len(code):]
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                result.append((number, kind, text, new))
                break
    return result


def changed_lines(path, since):
    """Numbers of the lines of a file added or changed since a commit."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    result = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        result.update(range(first, first + count))
    return result


def shuffled(candidates, seed):
    """Order candidates with shuf, fed a fixed random source."""
    source = os.path.join("/tmp", "mutate_seed_%d" % seed)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    lines = "\n".join(str(index) for index in range(len(candidates))) + "\n"
    order = subprocess.run(["shuf", "--random-source=" + source], input=lines,
                           capture_output=True, text=True, check=True).stdout.split()
    return [candidates[int(index)] for index in order]


def draw(args):
    rows = read_table()
    files = sorted(
        os.path.relpath(os.path.join(dirpath, name), ROOT)
        for dirpath, _, names in os.walk(os.path.join(ROOT, "rtl", args.dir))
        for name in names if re.match(args.files, name))
    pool = {"control": [], "data": []}
    for path in files:
        changed = changed_lines(path, args.since) if args.since else None
        for number, kind, old, new in candidate_lines(os.path.join(ROOT, path)):
            if changed is None or number in changed:
                pool[kind].append((path, number, kind, old, new))
    picked = shuffled(pool["control"], args.seed)[:args.control] + \
        shuffled(pool["data"], args.seed)[:args.data]
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for path, number, kind, old, new in picked:
        rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number,
                     "class": kind, "old": old.strip(), "new": new.strip(),
                     "test": args.test, "waiver": ""})
        next_id += 1
    write_table(rows)


def run_one(row, build_root, timeout, build_jobs):
    work = os.path.join(build_root, "m%s" % row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "sw", "syn", "Makefile"):
        source = os.path.join(ROOT, item)
        target = os.path.join(work, item)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(source, target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row, "GONE", "", "line no longer matches the table"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    # The tests run in the order of the row and stop at the first that fails,
    # so a later test builds only when the earlier ones let the mutant through.
    command = [sys.executable, "dv/run_tests.py", "--build-root", "build", "-j", str(build_jobs),
               "--timeout", str(timeout), "--stop-at-failure"]
    for test in row["test"].split(","):
        command += ["--only", test]
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    start = time.monotonic()
    with subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          stdin=subprocess.DEVNULL, env=environment) as process:
        output = process.stdout.read().decode("utf-8", "replace")
        # wait4 gives the CPU time and peak memory of this row alone
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    cost = "%5.0f s %6.0f cpu s %6.0f MB" % (time.monotonic() - start,
                                             usage.ru_utime + usage.ru_stime,
                                             usage.ru_maxrss / 1024)
    failing = re.search(r"^FAIL\s+(\S+)", output, re.M)
    if "BUILD FAIL" in output:
        return row, "NOBUILD", cost, "mutant does not build"
    if "wall-clock timeout" in output:
        return row, "TIMEOUT", cost, "a wall-clock time-out is no kill"
    if process.returncode != 0 and re.search(r"^\s*\d+ passed, [1-9]\d* failed", output, re.M):
        shutil.rmtree(work, ignore_errors=True)
        return row, "KILLED", cost, "by " + failing.group(1) if failing else ""
    if process.returncode == 0:
        return row, "SURVIVED", cost, ""
    return row, "ERROR", cost, output[-400:]


def run(args):
    rows = [r for r in read_table() if not args.only or r["id"] in args.only]
    if not rows:
        print("ERROR: no mutant rows to run")
        return 1
    build_root = os.path.abspath(args.build_root)
    os.makedirs(build_root, exist_ok=True)

    # Rows that may need the top-level testbench start first, because its
    # build is the longest chain of the run.
    builds = {}
    with open(os.path.join(ROOT, "dv", "tests.txt")) as handle:
        for text in handle:
            fields = text.split("#", 1)[0].split()
            if len(fields) >= 2:
                builds[fields[0]] = fields[1]
    rows.sort(key=lambda row: not any(builds.get(test) == "tb"
                                      for test in row["test"].split(",")))

    # Beside a test run, a row waits until that run has built the testbench of
    # its first test, or has ended, so that its copy compiles from the cache.
    def ready(row):
        if not args.wait_for_builds:
            return True
        if args.wait_until and os.path.exists(args.wait_until):
            return True
        target = builds.get(row["test"].split(",")[0], "")
        return os.path.exists(os.path.join(args.wait_for_builds, target, "Vtb"))

    queue = list(rows)
    outcomes = []
    lock = threading.Lock()

    def worker():
        while True:
            with lock:
                if not queue:
                    return
                row = next((candidate for candidate in queue if ready(candidate)), None)
                if row is not None:
                    queue.remove(row)
            if row is None:
                time.sleep(5)
                continue
            row, verdict, cost, detail = run_one(row, build_root, args.timeout, args.build_jobs)
            print("%-8s m%-3s %s" % (verdict, row["id"], cost), flush=True)
            with lock:
                outcomes.append((int(row["id"]), row, verdict, cost, detail))

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    failed = 0
    waived = 0
    for _, row, verdict, cost, detail in sorted(outcomes, key=lambda item: item[0]):
        if verdict == "SURVIVED" and row["waiver"]:
            verdict = "WAIVED"
            waived += 1
        elif verdict != "KILLED":
            failed += 1
        print("%-8s m%-3s %-5s %-32s %s  %s" % (verdict, row["id"], row["unit"],
                                                "%s:%s" % (row["file"], row["line"]), cost,
                                                detail))
    if waived > 2:
        print("ERROR: %d waived survivors, at most 2 are allowed" % waived)
        failed += 1
    killed = sum(1 for o in outcomes if o[2] == "KILLED")
    print("%d passed, %d failed" % (killed + waived, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--unit", required=True)
    drawing.add_argument("--dir", required=True, help="folder under rtl/")
    drawing.add_argument("--files", default=r"mi_.*\.sv$", help="file name pattern")
    drawing.add_argument("--control", type=int, required=True)
    drawing.add_argument("--data", type=int, required=True)
    drawing.add_argument("--test", required=True, help="test names, comma separated")
    drawing.add_argument("--seed", type=int, required=True)
    drawing.add_argument("--since", help="draw only lines changed since this commit")
    running = commands.add_parser("run")
    running.add_argument("--only", action="append")
    running.add_argument("--jobs", type=int, default=os.cpu_count())
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--build-jobs", type=int, default=2,
                         help="compile jobs of each mutant build")
    running.add_argument("--build-root", default="build/mutants")
    running.add_argument("--wait-for-builds", metavar="DIR",
                         help="build folder of a test run going on beside this one")
    running.add_argument("--wait-until", metavar="FILE",
                         help="file that appears when that test run has ended")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
