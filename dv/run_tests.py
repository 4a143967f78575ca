#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Parallel test runner over dv/tests.list
# =============================================================================
"""Runs the tests of a test list in parallel and prints one closing line."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"


CLASSES = ("ci", "long", "known-ci", "known-long")


@dataclass
class Test:
    name: str
    top: str
    filelist: str
    duts: list
    seed: int
    plusargs: list
    group: str
    known: bool
    reason: str = ""


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 7:
                sys.exit(f"{path}:{number}: expected name, top, file list, dut, seed, "
                         "plusargs and class")
            name, top, filelist, duts, seed, plusargs, kind = words[:7]
            if kind not in CLASSES:
                sys.exit(f"{path}:{number}: class '{kind}' is none of {', '.join(CLASSES)}")
            if not seed.isdigit():
                sys.exit(f"{path}:{number}: seed '{seed}' is not a number")
            tests.append(Test(name, top, filelist,
                              [] if duts == "-" else duts.split(","), int(seed),
                              [] if plusargs == "-" else plusargs.split(","),
                              kind.removeprefix("known-"), kind.startswith("known-"),
                              " ".join(words[7:])))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"{path}: tests named twice: {' '.join(duplicates)}")
    return tests


def command_of(test, args):
    dut_opts = " ".join(args.dut.format(dut=dut) for dut in test.duts)
    text = args.sim.format(filelist=test.filelist, top=test.top, seed=test.seed,
                           dut_opts=dut_opts, plusargs=" ".join(test.plusargs))
    return shlex.split(text)


def run(test, args):
    """Returns (test, failure reason or None, seconds)."""
    log_path = os.path.join(args.out, test.name + ".log")
    command = command_of(test, args)
    start = time.monotonic()
    if not os.path.isfile(test.filelist):
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"file list {test.filelist} is missing\n")
        return test, "file list missing", 0.0
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            log.write(f"{error}\n")
            return test, f"cannot start: {error.strerror}", 0.0
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            # The simulator may have started children of its own
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    if code is None:
        return test, f"time-out after {args.timeout} s", seconds

    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = log.read().splitlines()[1:]
    fail_pattern = re.compile(args.fail_pattern)
    reasons = []
    if code != 0:
        reasons.append(f"exit code {code}")
    errors = [line for line in lines if fail_pattern.search(line)]
    if errors:
        reasons.append(f"{len(errors)} error lines, first: {errors[0].strip()}")
    if FAIL_LINE in (line.strip() for line in lines):
        reasons.append(FAIL_LINE)
    elif PASS_LINE not in (line.strip() for line in lines):
        reasons.append(f"no {PASS_LINE} line")
    return test, "; ".join(reasons) or None, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="tests to run (all of the group if none)")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--group", default="ci", choices=("ci", "long"),
                        help="tests of this class and its known issues")
    parser.add_argument("--out", required=True, help="folder for the logs")
    parser.add_argument("--sim", required=True,
                        help="simulator command, with the fields {filelist}, {top}, {seed}, "
                        "{dut_opts} and {plusargs}")
    parser.add_argument("--dut", required=True,
                        help="options for one DUT module {dut}, repeated into {dut_opts}")
    parser.add_argument("--fail-pattern", required=True,
                        help="regular expression of log lines that fail a test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds for each test")
    args = parser.parse_args()

    tests = read_list(args.list)
    if args.names:
        unknown = set(args.names) - {test.name for test in tests}
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test.name in args.names]
    else:
        tests = [test for test in tests if test.group == args.group]
    os.makedirs(args.out, exist_ok=True)

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, reason, seconds in pool.map(lambda test: run(test, args), tests):
            if test.known:
                known += 1
                if reason is None:
                    print(f"PASS   {test.name} ({seconds:.1f} s), a known issue that now "
                          "passes: remove its known mark")
                else:
                    print(f"KNOWN  {test.name}: {reason} (listed: {test.reason or 'no reason'})")
            elif reason is None:
                passed += 1
                print(f"PASS   {test.name} ({seconds:.1f} s)")
            else:
                failed += 1
                print(f"FAIL   {test.name}: {reason} "
                      f"(log {os.path.join(args.out, test.name + '.log')})")
            sys.stdout.flush()

    summary = f"{passed} passed, {failed} failed"
    if known:
        summary += f", {known} known"
    print(summary)
    if failed or not tests:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
