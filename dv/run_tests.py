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

The build with the most work behind it (its own time and that of its tests)
is the critical path of the run. It and its tests run at normal priority and
everything else at a lower one, so the other builds fill the cores it leaves
idle without slowing it. Tests start longest first. The CPU times come from
<build root>/logs/times.txt of the previous run, or in a fresh tree from
dv/test_times.txt. A build or test that neither holds counts as the longest.
"""

import argparse
import heapq
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests.txt"
TIMES = ROOT / "dv" / "test_times.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
SEED = re.compile(r"^\+verilator\+seed\+\d+$")
FAILURE_LINE = re.compile(r"ERROR|FATAL|%Error|%Fatal")
RUN_PLUSARGS = ["+verilator+rand+reset+2"]
LOW_PRIORITY = 10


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


def load_times(path):
    """Returns {build or test: seconds} from lines "build|test name [wall] seconds",
    the CPU seconds of a previous run, or {} if there is no such file."""
    times = {}
    try:
        for line in path.read_text(encoding="utf-8").splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) in (3, 4) and fields[0] in ("build", "test"):
                times[(fields[0], fields[1])] = float(fields[-1])
    except (OSError, ValueError):
        return {}
    return times


def execute(command, log, niceness, timeout=None):
    """Runs a command with its output to a log file.

    Returns (exit code or None on a time-out, wall seconds, CPU seconds). The
    CPU seconds are user plus system time of the command and everything it
    waited for, such as the compiler under make or tshark under a test."""
    if niceness:
        command = ["nice", "-n", str(niceness), *command]
    start = time.monotonic()
    with log.open("wb") as output:
        process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        timer = None
        expired = threading.Event()
        if timeout:
            def stop():
                expired.set()
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            timer = threading.Timer(timeout, stop)
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), seconds, cpu


def build(target, build_root, jobs, log_dir, niceness=0):
    """Returns (built, log, wall seconds, CPU seconds)."""
    log = log_dir / f"build_{target.replace('/', '_')}.log"
    command = ["make", "--no-print-directory", f"BUILD={build_root}", f"JOBS={jobs}", target]
    code, seconds, cpu = execute(command, log, niceness)
    binary = ROOT / build_root / target / "Vtb"
    return code == 0 and binary.exists(), log, seconds, cpu


def run(name, target, plusargs, build_root, log_dir, coverage_dir, timeout, niceness=0):
    """Returns (passed, reason, wall seconds, CPU seconds)."""
    binary = ROOT / build_root / target / "Vtb"
    log = log_dir / f"{name.replace('/', '_')}.log"
    coverage = coverage_dir / f"{name.replace('/', '_')}.dat"
    coverage.unlink(missing_ok=True)
    command = [str(binary), *RUN_PLUSARGS, f"+verilator+coverage+file+{coverage}", *plusargs]
    code, seconds, cpu = execute(command, log, niceness, timeout)
    output = log.read_bytes().decode("utf-8", "replace")

    lines = output.splitlines()
    failures = [line for line in lines if FAILURE_LINE.search(line)]
    if code is None:
        return False, f"wall-clock timeout after {timeout} s", seconds, cpu
    if failures:
        return False, failures[0].strip(), seconds, cpu
    if code != 0:
        return False, f"exit code {code}", seconds, cpu
    if "TEST PASSED" not in (line.strip() for line in lines):
        return False, "no TEST PASSED line", seconds, cpu
    return True, "", seconds, cpu


def run_in_order(selected, tests, args, log_dir, coverage_dir):
    """Cheapest first, one at a time, stopping at the first failure: a mutant
    is killed by its first failing test, so the later builds are not needed."""
    built = {}
    results = {}
    for name in selected:
        target, plusargs = tests[name]
        if target not in built:
            ok, _, _, _ = build(target, args.build_root, args.jobs, log_dir)
            built[target] = ok
            print(f"BUILD {'OK  ' if ok else 'FAIL'} {target}", flush=True)
        if not built[target]:
            results[name] = (False, f"build {target} failed", 0.0, 0.0)
            break
        results[name] = run(name, target, plusargs, args.build_root, log_dir, coverage_dir,
                            args.timeout)
        ok, reason, _, _ = results[name]
        if not ok and not reason.startswith("wall-clock timeout"):
            break
    return built, results, {}


def run_scheduled(selected, tests, args, log_dir, coverage_dir):
    """Runs every build and test, with the critical path first."""
    previous = load_times(log_dir / "times.txt") or load_times(TIMES)
    longest = max(previous.values(), default=0.0)
    by_target = {}
    for name in selected:
        by_target.setdefault(tests[name][0], []).append(name)

    # Work behind each build: its own time and that of its tests
    def test_cost(name):
        return previous.get(("test", name), longest)

    # Without any times, the build with the most tests goes first
    def target_cost(target):
        if not previous:
            return float(len(by_target[target]))
        return previous.get(("build", target), longest) + sum(map(test_cost, by_target[target]))

    targets = sorted(by_target, key=lambda target: -target_cost(target))
    rank = {target: position for position, target in enumerate(targets)}
    critical = targets[0] if targets else None
    order = {name: position for position, name in enumerate(selected)}

    def niceness(target):
        return 0 if target == critical else LOW_PRIORITY

    builds_at_once = args.builds_at_once or max(2, args.jobs // 2)
    built = {}
    results = {}
    build_cpu = {}
    lock = threading.Condition()
    queue = []
    start = time.monotonic()

    def stamp():
        return f"[{time.monotonic() - start:6.0f} s]"

    # Tests of the critical build first, then the longest
    def enqueue(name):
        target = tests[name][0]
        key = (0 if target == critical else 1, -test_cost(name), rank[target], order[name])
        heapq.heappush(queue, (key, name))

    def builder(target_list):
        while True:
            with lock:
                if not target_list:
                    return
                target = target_list.pop(0)
            ok, log, seconds, cpu = build(target, args.build_root, args.jobs, log_dir,
                                          niceness(target))
            with lock:
                built[target] = ok
                build_cpu[target] = (seconds, cpu)
                print(f"{stamp()} BUILD {'OK  ' if ok else 'FAIL'} {target} ({seconds:.0f} s, "
                      f"cpu {cpu:.0f} s)" + ("" if ok else f" (see {log})"), flush=True)
                for name in by_target[target]:
                    if ok:
                        enqueue(name)
                    else:
                        results[name] = (False, f"build {target} failed", 0.0, 0.0)
                lock.notify_all()

    def runner():
        while True:
            with lock:
                while not queue and len(built) < len(targets):
                    lock.wait()
                if not queue:
                    return
                _, name = heapq.heappop(queue)
            target, plusargs = tests[name]
            result = run(name, target, plusargs, args.build_root, log_dir, coverage_dir,
                         args.timeout, niceness(target))
            with lock:
                results[name] = result
                ok, _, seconds, cpu = result
                print(f"{stamp()} {'RAN ' if ok else 'FAIL'}  {name} ({seconds:.0f} s, "
                      f"cpu {cpu:.0f} s)", flush=True)

    pending_targets = list(targets)
    threads = [threading.Thread(target=builder, args=(pending_targets,))
               for _ in range(builds_at_once)]
    threads += [threading.Thread(target=runner) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return built, results, build_cpu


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

    start = time.monotonic()
    if args.stop_at_failure:
        built, results, build_cpu = run_in_order(selected, tests, args, log_dir, coverage_dir)
        selected = [name for name in selected if name in results]
    else:
        built, results, build_cpu = run_scheduled(selected, tests, args, log_dir, coverage_dir)
    wall = time.monotonic() - start

    passed = failed = known_fail = known_pass = 0
    verdicts = []
    for name in selected:
        ok, reason, seconds, _ = results[name]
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

    # Times of this run, which order the next one. A partial run updates the
    # times of the builds and tests it ran and keeps the others.
    if not args.stop_at_failure:
        path = log_dir / "times.txt"
        lines = {}
        if path.exists():
            for line in path.read_text(encoding="utf-8").splitlines():
                lines[tuple(line.split()[:2])] = line
        for target, (seconds, cpu) in build_cpu.items():
            lines[("build", target)] = f"build {target} {seconds:.1f} {cpu:.1f}"
        for name in selected:
            _, _, seconds, cpu = results[name]
            lines[("test", name)] = f"test {name} {seconds:.1f} {cpu:.1f}"
        path.write_text("".join(f"{lines[key]}\n" for key in sorted(lines)), encoding="utf-8")
        build_total = sum(cpu for _, cpu in build_cpu.values())
        test_total = sum(results[name][3] for name in selected)
        print(f"cpu: builds {build_total / 60:.1f} min, tests {test_total / 60:.1f} min, "
              f"wall {wall / 60:.1f} min")

    print(f"known failures: {known_fail} known-fail, {known_pass} known-pass")
    print(f"{passed} passed, {failed} failed")
    ran = sum(1 for name in selected if built.get(tests[name][0]))
    return 1 if failed or not all(built.values()) or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
