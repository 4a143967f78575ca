#!/usr/bin/env python3
# =============================================================================
# run.py : Runs the mutant table against the unit tests
# =============================================================================
"""Applies each mutant of dv/mutants/mutants.tsv to its own copy of the tree
and runs the row's test there, with the simulator command of the test runner.

A mutant is killed when its test fails by its own checks, an assertion or its
cycle watchdog. It survives when the test passes. A run that ends with neither
verdict (the copy does not build, or the simulation stops without a pass or
fail line) is a build error, and a run past the wall-clock limit is a time-out.
Neither is a kill. Every test is first run on an unchanged copy, and a test
that fails there kills nothing.
"""

import argparse
import concurrent.futures
import fnmatch
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(HERE, "mutants.tsv")
ENABLED = os.path.join(HERE, "enabled.txt")
TREE = ("rtl", "dv", "tools", "Makefile")
MAX_WAIVERS = 2
# A survivor proved equal to the RTL names its proof in the waiver column and
# is not counted against the waivers
PROVED = "equivalent, proved by "

spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "dv", "run_tests.py"))
run_tests = importlib.util.module_from_spec(spec)
spec.loader.exec_module(run_tests)

# =============================================================================
# Table
# =============================================================================


def read_table():
    rows = []
    columns = None
    with open(TABLE, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("# id\t"):
                columns = line[2:].split("\t")
                continue
            if not line.strip() or line.startswith("#"):
                continue
            if columns is None:
                sys.exit(f"{TABLE}:{number}: row before the column line")
            fields = line.split("\t")
            if len(fields) != len(columns):
                sys.exit(f"{TABLE}:{number}: {len(fields)} fields, expected {len(columns)}")
            row = dict(zip(columns, fields))
            row["number"] = number
            rows.append(row)
    noted = [row for row in rows if row["waiver"] != "-"]
    waived = [row for row in noted if not row["waiver"].startswith(PROVED)]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{TABLE}: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
    for row in noted:
        if len(row["waiver"].split()) < 4:
            sys.exit(f"{TABLE}: waiver of {row['id']} gives no written reason")
    return rows


def read_enabled():
    if not os.path.isfile(ENABLED):
        sys.exit(f"{ENABLED} is missing, so no unit is known to be enabled")
    units = []
    with open(ENABLED, encoding="utf-8") as handle:
        for line in handle:
            word = line.split("#", 1)[0].strip()
            if word:
                units.append(word)
    return units


def record(results):
    """Writes the killing test into the test column of each killed row, and
    the line where a moved row was found into its line column."""
    killers = {row["id"]: test for row, outcome, test, _ in results if outcome == "killed"}
    moved = {row["id"]: str(row["at"]) for row, _, _, _ in results if "at" in row}
    with open(TABLE, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith("#") or fields[0] not in moved:
            continue
        fields[5] = moved[fields[0]]
        if fields[0] in killers:
            fields[-2] = killers[fields[0]]
        lines[index] = "\t".join(fields)
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


# =============================================================================
# Runs
# =============================================================================


def copy_tree(folder):
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in TREE:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name),
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, folder)


def locate(row, root):
    """Returns the line number that holds the row's old text, or None when the
    line is gone. A line that moved is found by its text when the text occurs
    exactly once in the file."""
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index + 1
    hits = [number for number, line in enumerate(lines, 1) if line.strip() == row["old"]]
    return hits[0] if len(hits) == 1 else None


def apply(row, folder, number):
    """Changes line number of the row's file in the copy."""
    path = os.path.join(folder, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = number - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def simulate(test, folder, log_path, args, timeout):
    """Returns (outcome, seconds): passed, failed, no verdict or time-out."""
    command = run_tests.command_of(test, args)
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            return "time-out", time.monotonic() - start
        except OSError as error:
            log.write(f"{error}\n")
            return "no verdict", 0.0
    seconds = time.monotonic() - start
    fail_pattern = re.compile(args.fail_pattern)
    check_failed = passed_line = False
    with open(log_path, encoding="utf-8", errors="replace") as log:
        next(log, None)
        for line in log:
            text = line.strip()
            if fail_pattern.search(line) or text.startswith(run_tests.FAIL_LINE):
                check_failed = True
                break
            if text == run_tests.PASS_LINE:
                passed_line = True
    if check_failed:
        return "failed", seconds
    if code == 0 and passed_line:
        return "passed", seconds
    return "no verdict", seconds


def tests_of(row, registered):
    """Registered tests that the row's test column names, in list order."""
    patterns = row["test"].split(",")
    return [test for test in registered
            if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in patterns)]


def run_row(row, tests, baseline, args):
    """Returns (row, outcome, test, seconds)."""
    folder = os.path.join(args.out, row["id"])
    tree = os.path.join(folder, "tree")
    start = time.monotonic()
    copy_tree(tree)
    number = locate(row, tree)
    if number is None:
        return row, "line gone", "-", 0.0
    row["at"] = number
    apply(row, tree, number)
    if not tests:
        return row, "no test", "-", 0.0
    outcomes = []
    for test in tests:
        if baseline[test.name][0] != "passed":
            outcomes.append(("baseline fails", test.name))
            continue
        timeout = max(args.timeout, 5.0 * baseline[test.name][1])
        outcome, _ = simulate(test, tree, os.path.join(folder, test.name + ".log"), args, timeout)
        if outcome == "failed":
            shutil.rmtree(tree)
            return row, "killed", test.name, time.monotonic() - start
        outcomes.append(({"passed": "survived", "no verdict": "build error"}.get(outcome, outcome),
                         test.name))
        if outcome == "no verdict":
            break
    shutil.rmtree(tree)
    order = ("build error", "time-out", "baseline fails", "survived")
    outcome = min((name for name, _ in outcomes), key=order.index)
    names = ",".join(name for kind, name in outcomes if kind == outcome)
    return row, outcome, names, time.monotonic() - start


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (the enabled units' rows if none)")
    parser.add_argument("--all", action="store_true", help="run every row of the table")
    parser.add_argument("--list", action="append",
                        help="test list, given once for each (dv/tests.list and the mutant "
                        "tests if none)")
    parser.add_argument("--out", required=True, help="build folder of the copies and logs")
    parser.add_argument("--sim", required=True, help="simulator command template")
    parser.add_argument("--dut", required=True, help="template for each DUT module")
    parser.add_argument("--fail-pattern", required=True,
                        help="regular expression of log lines that fail a test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=60.0,
                        help="least wall-clock seconds of one run (five baselines if longer)")
    parser.add_argument("--tests", help="test patterns to run in place of the test column")
    parser.add_argument("--record", action="store_true",
                        help="write each killing test into the table's test column")
    args = parser.parse_args()

    rows = read_table()
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"not in the table: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in args.ids]
    elif not args.all:
        enabled = read_enabled()
        known_units = {row["unit"] for row in rows}
        for unit in enabled:
            if unit not in known_units:
                sys.exit(f"{ENABLED}: unit {unit} has no rows in the table")
        rows = [row for row in rows if row["unit"] in enabled]
        if not enabled:
            print(f"no unit is listed in {os.path.relpath(ENABLED, ROOT)}")

    # Tests of class ci that are no known issue
    lists = args.list or ["dv/tests.list", "dv/mutants/tests/tests.list"]
    registered = [test for path in lists for test in run_tests.read_list(os.path.join(ROOT, path))
                  if test.group == "ci" and not test.known]
    names = [test.name for test in registered]
    twice = sorted({name for name in names if names.count(name) > 1})
    if twice:
        sys.exit(f"tests named twice in {', '.join(lists)}: {' '.join(twice)}")
    if args.tests:
        for row in rows:
            row["test"] = args.tests
    work = [(row, tests_of(row, registered)) for row in rows]
    os.makedirs(args.out, exist_ok=True)

    # Baselines on an unchanged copy
    needed = {test.name: test for _, tests in work for test in tests}
    baseline = {}
    if needed:
        folder = os.path.join(args.out, "baseline")
        copy_tree(os.path.join(folder, "tree"))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {name: pool.submit(simulate, test, os.path.join(folder, "tree"),
                                         os.path.join(folder, name + ".log"), args,
                                         10 * args.timeout)
                       for name, test in needed.items()}
            for name, future in futures.items():
                baseline[name] = future.result()
                if baseline[name][0] != "passed":
                    print(f"BASELINE {name} does not pass unchanged ({baseline[name][0]}), "
                          "so it kills nothing")

    passed = failed = waived = proved = 0
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome, names, seconds in pool.map(
                lambda item: run_row(item[0], item[1], baseline, args), work):
            results.append((row, outcome, names, seconds))
            where = f"{row['unit']} {row['file']}:{row.get('at', row['line'])}"
            if row.get("at", int(row["line"])) != int(row["line"]):
                where += f" (moved from {row['line']})"
            if outcome == "killed":
                passed += 1
                print(f"KILLED    {row['id']} {where} by {names} ({seconds:.1f} s)")
            elif row["waiver"] != "-" and outcome == "survived":
                if row["waiver"].startswith(PROVED):
                    proved += 1
                    label = "PROVED"
                else:
                    waived += 1
                    label = "WAIVED"
                print(f"{label:9} {row['id']} {where} survived {names}: {row['waiver']}")
            else:
                failed += 1
                detail = f" ({names})" if names != "-" else ""
                print(f"{outcome.upper():9} {row['id']} {where}{detail} "
                      f"(logs in {os.path.join(args.out, row['id'])})")
            sys.stdout.flush()

    if args.record:
        record(results)
    summary = f"{passed} passed, {failed} failed"
    if waived:
        summary += f", {waived} waived"
    if proved:
        summary += f", {proved} proved equivalent"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
