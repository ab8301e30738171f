#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the simulation tests
# =============================================================================
"""Runs the tests of dv/tests.txt and judges each one.

A test line is "name  build  [plusargs...]" and must give a fixed seed as
+verilator+seed+N. A build is a Makefile target that leaves a Verilator
binary at <build root>/<build>/Vtb. A test passes only if the binary exits 0,
prints a line "TEST PASSED" and prints no line with ERROR, FATAL, %Error or
%Fatal. Tests named in dv/known_failures.txt still run and are reported as
KNOWN-FAIL or KNOWN-PASS without failing the run.

Every build is made once. A test starts as soon as its own build is done, so
the unit tests run while the top-level testbench is still compiling. Each
test writes its coverage data to <build root>/coverage/<name>.dat, and the
verdicts go to <build root>/logs/results.txt for the coverage check.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
SEED = re.compile(r"^\+verilator\+seed\+\d+$")
FAILURE_LINE = re.compile(r"ERROR|FATAL|%Error|%Fatal")
RUN_PLUSARGS = ["+verilator+rand+reset+2"]


class ConfigError(Exception):
    pass


def read_table(path, min_fields):
    """Returns (line number, fields) for each line that is not blank or a comment."""
    rows = []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) < min_fields:
            raise ConfigError(f"{path.name}:{number}: cannot parse '{line}'")
        rows.append((number, fields))
    return rows


def load_tests():
    tests = {}
    for number, fields in read_table(TESTS, 2):
        name, build, plusargs = fields[0], fields[1], fields[2:]
        if name in tests:
            raise ConfigError(f"tests.txt:{number}: test {name} given twice")
        if sum(1 for arg in plusargs if SEED.match(arg)) != 1:
            raise ConfigError(f"tests.txt:{number}: test {name} needs one +verilator+seed+N")
        if any(not arg.startswith("+") for arg in plusargs):
            raise ConfigError(f"tests.txt:{number}: test {name} has an argument that is not a plusarg")
        tests[name] = (build, plusargs)
    return tests


def load_known_failures(tests):
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for number, fields in read_table(KNOWN_FAILURES, 2):
        name = fields[0]
        if name not in tests:
            raise ConfigError(f"known_failures.txt:{number}: {name} is not in tests.txt")
        known[name] = " ".join(fields[1:])
    return known


def build(target, build_root, jobs, log_dir):
    """Returns (built, log, seconds)."""
    log = log_dir / f"build_{target.replace('/', '_')}.log"
    command = ["make", "--no-print-directory", f"BUILD={build_root}", f"JOBS={jobs}", target]
    start = time.monotonic()
    with log.open("w", encoding="utf-8") as output:
        result = subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    binary = ROOT / build_root / target / "Vtb"
    return result.returncode == 0 and binary.exists(), log, time.monotonic() - start


def run(name, target, plusargs, build_root, log_dir, coverage_dir, timeout):
    """Returns (passed, reason, seconds)."""
    binary = ROOT / build_root / target / "Vtb"
    log = log_dir / f"{name.replace('/', '_')}.log"
    coverage = coverage_dir / f"{name.replace('/', '_')}.dat"
    coverage.unlink(missing_ok=True)
    command = [str(binary), *RUN_PLUSARGS, f"+verilator+coverage+file+{coverage}", *plusargs]
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout,
                                stdin=subprocess.DEVNULL)
        output = result.stdout.decode("utf-8", "replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode("utf-8", "replace")
        code = None
    seconds = time.monotonic() - start
    log.write_text(output, encoding="utf-8")

    lines = output.splitlines()
    failures = [line for line in lines if FAILURE_LINE.search(line)]
    if code is None:
        return False, f"wall-clock timeout after {timeout} s", seconds
    if failures:
        return False, failures[0].strip(), seconds
    if code != 0:
        return False, f"exit code {code}", seconds
    if "TEST PASSED" not in (line.strip() for line in lines):
        return False, "no TEST PASSED line", seconds
    return True, "", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--only", action="append", metavar="NAME", help="run only this test")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 1, dest="jobs",
                        help="tests run in parallel, and compile jobs of each build")
    parser.add_argument("--builds-at-once", type=int, default=0,
                        help="builds made in parallel (default half of -j, at least 2)")
    parser.add_argument("--build-root", default="build", help="folder holding the builds")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per test (s)")
    parser.add_argument("--stop-at-failure", action="store_true",
                        help="run one test at a time and stop at the first failure")
    args = parser.parse_args()

    try:
        tests = load_tests()
        known = load_known_failures(tests)
    except (ConfigError, OSError) as error:
        print(f"ERROR: {error}")
        print("0 passed, 1 failed")
        return 1

    selected = list(tests)
    if args.only:
        unknown = [name for name in args.only if name not in tests]
        if unknown:
            print(f"ERROR: unknown test {', '.join(unknown)}")
            print("0 passed, 1 failed")
            return 1
        selected = args.only if args.stop_at_failure else \
            [name for name in tests if name in args.only]

    log_dir = ROOT / args.build_root / "logs"
    coverage_dir = ROOT / args.build_root / "coverage"
    log_dir.mkdir(parents=True, exist_ok=True)
    coverage_dir.mkdir(parents=True, exist_ok=True)

    # Builds with the most tests start first, so the top-level testbench,
    # whose build is by far the longest, is never left to the end.
    by_target = {}
    for name in selected:
        by_target.setdefault(tests[name][0], []).append(name)
    targets = sorted(by_target, key=lambda target: -len(by_target[target]))
    builds_at_once = args.builds_at_once or max(2, args.jobs // 2)
    if args.stop_at_failure:
        builds_at_once = 1

    built = {}
    results = {}
    lock = threading.Lock()
    start = time.monotonic()

    def stamp():
        return f"[{time.monotonic() - start:6.0f} s]"

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runners, \
            concurrent.futures.ThreadPoolExecutor(max_workers=builds_at_once) as builders:
        pending = []

        def finish_build(target, future):
            ok, log, seconds = future.result()
            with lock:
                built[target] = ok
                print(f"{stamp()} BUILD {'OK  ' if ok else 'FAIL'} {target} ({seconds:.0f} s)"
                      + ("" if ok else f" (see {log})"), flush=True)
            for name in by_target[target]:
                if not ok:
                    results[name] = (False, f"build {target} failed", 0.0)
                    continue
                _, plusargs = tests[name]
                running = runners.submit(run, name, target, plusargs, args.build_root,
                                         log_dir, coverage_dir, args.timeout)
                running.add_done_callback(lambda done, name=name: finish_run(name, done))
                pending.append(running)

        def finish_run(name, future):
            with lock:
                results[name] = future.result()
                ok, _, seconds = results[name]
                print(f"{stamp()} {'RAN ' if ok else 'FAIL'}  {name} ({seconds:.0f} s)",
                      flush=True)

        if args.stop_at_failure:
            # Cheapest first, one at a time: a mutant is killed by its first
            # failing test, so the later builds are not needed.
            for name in selected:
                target, plusargs = tests[name]
                if target not in built:
                    ok, log, _ = build(target, args.build_root, args.jobs, log_dir)
                    built[target] = ok
                    print(f"BUILD {'OK  ' if ok else 'FAIL'} {target}", flush=True)
                if not built[target]:
                    results[name] = (False, f"build {target} failed", 0.0)
                    break
                results[name] = run(name, target, plusargs, args.build_root, log_dir,
                                    coverage_dir, args.timeout)
                ok, reason, _ = results[name]
                if not ok and not reason.startswith("wall-clock timeout"):
                    break
            selected = [name for name in selected if name in results]
        else:
            futures = []
            for target in targets:
                future = builders.submit(build, target, args.build_root, args.jobs, log_dir)
                future.add_done_callback(lambda done, target=target: finish_build(target, done))
                futures.append(future)
            concurrent.futures.wait(futures)
            # Every build is done, so pending holds every test run
            concurrent.futures.wait(pending)

    passed = failed = known_fail = known_pass = 0
    verdicts = []
    for name in selected:
        ok, reason, seconds = results[name]
        if name in known:
            verdict = "KNOWN-PASS" if ok else "KNOWN-FAIL"
            known_pass += ok
            known_fail += not ok
            reason = f"{reason} [known: {known[name]}]" if reason else known[name]
        else:
            verdict = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
        detail = f" ({seconds:.1f} s)" + (f": {reason}" if reason else "")
        print(f"{verdict:10} {name}{detail}")
        verdicts.append(f"{name} {'pass' if ok else 'fail'}\n")
    (log_dir / "results.txt").write_text("".join(verdicts), encoding="utf-8")

    print(f"known failures: {known_fail} known-fail, {known_pass} known-pass")
    print(f"{passed} passed, {failed} failed")
    ran = sum(1 for name in selected if built.get(tests[name][0]))
    return 1 if failed or not all(built.values()) or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
