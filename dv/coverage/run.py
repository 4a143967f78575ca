#!/usr/bin/env python3
# =============================================================================
# run.py : Line and branch coverage of the RTL over the CI tests
# =============================================================================
"""Builds every CI testbench with coverage, runs its tests, merges the data
and reports line and branch coverage of the RTL per unit and in total."""

import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import FAIL_LINE, PASS_LINE, read_list  # noqa: E402

RTL_LISTS = ("rtl/mpsn_ctrl.f", "rtl/mpsn_node.f")
TYPES = ("line", "branch")


# =============================================================================
# Builds and runs
# =============================================================================

def run_logged(command, log_path, timeout, cwd=None):
    """Returns the exit code, or None after a time-out."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True, cwd=cwd)
        except OSError as error:
            log.write(f"{error}\n")
            return -1
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def build(key, args):
    """Builds one testbench. Returns (key, failure or None, seconds)."""
    top, filelist = key
    folder = os.path.join(args.out, "obj", top + "__" + os.path.basename(filelist).replace(".", "_"))
    os.makedirs(folder, exist_ok=True)
    log_path = folder + ".build.log"
    start = time.monotonic()
    if not os.path.isfile(filelist):
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"file list {filelist} is missing\n")
        return key, "file list missing", 0.0
    build_list = cover_list(filelist, folder, args)
    command = shlex.split(args.build.format(top=top, filelist=build_list, obj=folder,
                                            threads=args.build_threads))
    code = run_logged(command, log_path, args.build_timeout)
    seconds = time.monotonic() - start
    if code is None:
        return key, f"build time-out after {args.build_timeout} s (log {log_path})", seconds
    if code != 0 or not os.path.isfile(os.path.join(folder, "sim")):
        return key, f"build failed with exit code {code} (log {log_path})", seconds
    return key, None, seconds


def binary_of(test, args):
    folder = os.path.join(args.out, "obj",
                          test.top + "__" + os.path.basename(test.filelist).replace(".", "_"))
    return os.path.join(folder, "sim")


# Register start states of the runs, as the run command's {reset} value
RANDOM_START = 2
ZERO_START = 0


def data_of(test, args, reset):
    suffix = "" if reset == RANDOM_START else ".zero"
    return os.path.join(args.out, "data", test.name + suffix + ".dat")


def run(test, args, reset=RANDOM_START):
    """Runs one test. Returns (test, failure or None, seconds)."""
    data = data_of(test, args, reset)
    suffix = "" if reset == RANDOM_START else ".zero"
    log_path = os.path.join(args.out, "logs", test.name + suffix + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = shlex.split(args.run.format(binary=binary_of(test, args), seed=test.seed,
                                          reset=reset, data=data,
                                          plusargs=" ".join(test.plusargs)))
    start = time.monotonic()
    code = run_logged(command, log_path, args.timeout)
    seconds = time.monotonic() - start
    if code is None:
        return test, f"time-out after {args.timeout} s", seconds

    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.strip() for line in log.read().splitlines()[1:]]
    reasons = []
    if code != 0:
        reasons.append(f"exit code {code}")
    errors = [line for line in lines if re.search(args.fail_pattern, line)]
    if errors:
        reasons.append(f"{len(errors)} error lines, first: {errors[0]}")
    if FAIL_LINE in lines:
        reasons.append(FAIL_LINE)
    elif PASS_LINE not in lines:
        reasons.append(f"no {PASS_LINE} line")
    if not os.path.isfile(data):
        reasons.append("no coverage data written")
    return test, "; ".join(reasons) or None, seconds


# =============================================================================
# Cover points
# =============================================================================

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


def list_sources(path, found=None):
    """Source files of a file list, following nested lists."""
    found = [] if found is None else found
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            word = line.split("//", 1)[0].strip()
            if word.startswith("-f "):
                list_sources(word[3:].strip(), found)
            elif word.endswith((".sv", ".v")) and word not in found:
                found.append(word)
    return found


def cover_files(args):
    """Bind files with the module each binds into and the packages each
    imports."""
    files = []
    for path in sorted(glob.glob(os.path.join(args.covers, "*.sv"))):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        targets = set(re.findall(r"^\s*bind\s+(\w+)", text, re.MULTILINE))
        packages = set(re.findall(r"\bimport\s+(\w+)::", text))
        if not targets:
            sys.exit(f"{path}: no bind statement")
        files.append((path, targets, packages))
    return files


def cover_list(filelist, folder, args):
    """Writes the file list of a coverage build: the test's own list and the
    bind files whose module and packages the build holds."""
    names = set()
    for source in list_sources(filelist):
        if os.path.isfile(source):
            with open(source, encoding="utf-8", errors="replace") as handle:
                names.update(re.findall(r"^\s*(?:module|package)\s+(\w+)", handle.read(),
                                        re.MULTILINE))
    path = folder + ".f"
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"-f {filelist}\n")
        for cover, targets, packages in cover_files(args):
            if targets <= names and packages <= names:
                handle.write(cover + "\n")
    return path


def cover_points(args):
    """Every cover point of the bind files, as {label: file}."""
    points = {}
    for path, _, _ in cover_files(args):
        with open(path, encoding="utf-8") as handle:
            for label in COVER_LABEL.findall(handle.read()):
                if label in points:
                    sys.exit(f"{path}: cover point {label} is also in {points[label]}")
                points[label] = path
    if not points:
        sys.exit(f"no cover points found in {args.covers}")
    return points


def read_pairs(path, form):
    """Rows of (first, second, row number) of a file of 'first | second' lines."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split(" | ")]
            if len(parts) != 2 or not all(parts):
                sys.exit(f"{path}:{number}: expected '{form}'")
            rows.append((parts[0], parts[1], number))
    return rows


def read_left_out(path):
    """Tests of the CI group that the coverage run leaves out, with reasons."""
    return {test: reason for test, reason, _ in read_pairs(path, "test | reason")}


def read_waivers(path):
    """Rows of (point, reason, row number)."""
    return read_pairs(path, "cover point | reason")


def cover_hits(path, points):
    """Counts of the cover points in one data file, and the user points of
    the RTL's own cover statements."""
    counts = collections.Counter()
    foreign = collections.Counter()
    for fields, count in read_points(path):
        if fields.get("t") != "user":
            continue
        label = fields.get("o", "")
        where = fields.get("f", "")
        if where in points.values() or where.startswith("dv/coverage/"):
            counts[label if points.get(label) == where else f"{where}: {label}"] += count
        elif where.startswith("rtl/"):
            foreign[f"{where}: {label}"] += count
    return counts, foreign


def summarize_covers(args, points, passed):
    """Rows of the cover table, the failures and the counts of hit, waived
    and total points."""
    waivers = read_waivers(args.cover_waivers)
    reasons = {}
    failures = []
    for point, reason, number in waivers:
        if point not in points:
            failures.append(f"{args.cover_waivers}:{number}: {point} is no cover point")
        reasons[point] = reason
    total = collections.Counter()
    rtl_points = collections.Counter()
    tests_of = collections.defaultdict(list)
    for test in passed:
        counts, foreign = cover_hits(data_of(test, args, RANDOM_START), points)
        total.update(counts)
        rtl_points.update(foreign)
        for label, count in counts.items():
            if count:
                tests_of[label].append(test.name)
    for label in sorted(set(total) - set(points)):
        failures.append(f"cover point {label} is counted but is not in the bind files")
    rows = []
    hit = waived = 0
    for label in sorted(points, key=lambda name: (points[name], name)):
        count = total[label]
        if count and label in reasons:
            failures.append(f"cover point {label} is hit but waived in {args.cover_waivers}")
            state = "HIT, WAIVED"
        elif count:
            state = "HIT"
            hit += 1
        elif label in reasons:
            state = "UNHIT, WAIVED"
            waived += 1
        else:
            state = "UNHIT"
            failures.append(f"cover point {label} ({points[label]}) not hit")
        tests = " ".join(tests_of[label][:4]) + (" ..." if len(tests_of[label]) > 4 else "")
        rows.append(f"{label:<36} {state:<13} {count:>9}  {tests or reasons.get(label, '')}")
    extra = [f"{name}: {count}" for name, count in sorted(rtl_points.items())]
    return rows, failures, (hit, waived, len(points)), extra


# =============================================================================
# Coverage data
# =============================================================================

def read_points(path):
    """Yields (fields, count) for every point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"{path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            yield fields, int(match.group(2))


def rtl_files():
    """Source files of the shipped builds, from their file lists."""
    files = []

    def walk(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                word = line.split("//", 1)[0].strip()
                if not word or word.startswith("+"):
                    continue
                if word.startswith("-f "):
                    walk(word[3:].strip())
                elif word.endswith(".sv") and word not in files:
                    files.append(word)

    for path in RTL_LISTS:
        if not os.path.isfile(path):
            sys.exit(f"file list {path} is missing")
        walk(path)
    return files


def read_exclusions(path):
    """Rows of (file pattern, source line or 0, source text or *, reason,
    row number)."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split(" | ")]
            if len(parts) != 3 or not all(parts):
                sys.exit(f"{path}:{number}: expected 'file[:line] | source text | reason'")
            where, colon, at = parts[0].partition(":")
            if colon and not at.isdigit():
                sys.exit(f"{path}:{number}: line number '{at}' is not a number")
            rows.append((where, int(at) if colon else 0, parts[1], parts[2], number))
    return rows


def excluded_by(exclusions, path, line, text):
    for rule in exclusions:
        where, at, pattern = rule[:3]
        if not fnmatch.fnmatch(path, where) or (at and at != line):
            continue
        if pattern == "*" or pattern in text:
            return rule
    return None


def source_line(path, number, cache={}):
    if path not in cache:
        with open(path, encoding="utf-8", errors="replace") as handle:
            cache[path] = handle.read().splitlines()
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def lines_of(span, first):
    """Source lines of a span such as 109-111,116."""
    lines = []
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            sys.exit(f"coverage span not understood: {span}")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines or [first]


def summarize(merged, exclusions, files):
    """Folds the points of every instance onto their source location. A point
    counts as hit where any instance of any build hit it."""
    hits = {}
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if not path.startswith("rtl/") or kind not in TYPES:
            continue
        if kind == "line":
            # A line point stands for a block, and its span names the lines
            for line in lines_of(fields.get("S", ""), int(fields.get("l", "0"))):
                key = (path, line, "", kind, "")
                hits[key] = max(hits.get(key, 0), count)
        else:
            key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind,
                   fields.get("o", ""))
            hits[key] = max(hits.get(key, 0), count)

    used = collections.Counter()
    table = {path: {kind: [0, 0] for kind in TYPES} | {"excluded": 0} for path in files}
    missed = []
    for (path, line, _column, kind, _what), count in sorted(hits.items()):
        row = table.setdefault(path, {kind: [0, 0] for kind in TYPES} | {"excluded": 0})
        text = source_line(path, line)
        rule = excluded_by(exclusions, path, line, text)
        if rule:
            used[rule[4]] += 1
            row["excluded"] += 1
            continue
        row[kind][1] += 1
        if count:
            row[kind][0] += 1
        else:
            missed.append(f"{path}:{line}: {kind}: {text.strip()}")
    stale = [rule for rule in exclusions if not used[rule[4]]]
    return table, missed, stale, used


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="tests to run (all CI tests if none)")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--build", required=True,
                        help="build command with {top}, {filelist}, {obj} and {threads}")
    parser.add_argument("--run", required=True,
                        help="run command with {binary}, {seed}, {reset}, {data} and {plusargs}")
    parser.add_argument("--merge", required=True, help="merge command with {merged} and {inputs}")
    parser.add_argument("--annotate", default="", help="annotate command with {folder} and {merged}")
    parser.add_argument("--fail-pattern", default=r"^(%Error|%Fatal|ERROR:|FATAL:)")
    parser.add_argument("--target", type=float, required=True, help="percent of lines and branches")
    parser.add_argument("--covers", default="dv/coverage", help="folder of the cover bind files")
    parser.add_argument("--cover-waivers", default="dv/coverage/cover_waivers.txt")
    parser.add_argument("--left-out", default="dv/coverage/left_out.txt",
                        help="CI tests not run by the coverage run, each with its reason")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-threads", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--build-timeout", type=float, default=900.0)
    args = parser.parse_args()

    start = time.monotonic()
    tests = read_list(args.list)
    if args.names:
        unknown = set(args.names) - {test.name for test in tests}
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test.name in args.names]
    else:
        tests = [test for test in tests if test.group == "ci" and not test.known]
    skipped = [] if args.names else [t for t in read_list(args.list) if t.group == "ci" and t.known]
    left_out = {} if args.names else read_left_out(args.left_out)
    unknown = set(left_out) - {test.name for test in tests}
    if unknown:
        sys.exit(f"{args.left_out}: not CI tests of {args.list}: {' '.join(sorted(unknown))}")
    tests = [test for test in tests if test.name not in left_out]
    if not tests:
        print("coverage: no tests selected")
        return 1
    points = cover_points(args)
    read_waivers(args.cover_waivers)
    for folder in ("obj", "data", "logs"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)

    # Builds, with the tests of each build started as soon as it is built.
    # The top-level, node and wlock testbenches take longest to build, so
    # they go first.
    failures = []
    keys = sorted({(test.top, test.filelist) for test in tests},
                  key=lambda key: (not key[1].startswith(("dv/tb/", "dv/unit/node/", "dv/wlock/tb/")),
                                   key))
    built = set()
    passed = []
    failed = []
    seconds_of = {}
    workers = max(1, args.jobs // max(1, args.build_threads))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as run_pool:
        builds = [build_pool.submit(build, key, args) for key in keys]
        runs = []
        for done in concurrent.futures.as_completed(builds):
            key, reason, seconds = done.result()
            if reason:
                failures.append(f"build {key[0]} ({key[1]}): {reason}")
                print(f"FAIL   build {key[0]} ({key[1]}): {reason}")
            else:
                built.add(key)
                print(f"BUILT  {key[0]} ({key[1]}, {seconds:.0f} s)")
                runs += [run_pool.submit(run, test, args) for test in tests
                         if (test.top, test.filelist) == key]
            sys.stdout.flush()
        for done in concurrent.futures.as_completed(runs):
            test, reason, seconds = done.result()
            seconds_of[test.name] = seconds
            if reason:
                failed.append(test)
                failures.append(f"{test.name}: {reason}")
                print(f"FAIL   {test.name}: {reason} "
                      f"(log {os.path.join(args.out, 'logs', test.name + '.log')})")
            else:
                passed.append(test)
                print(f"PASS   {test.name} ({seconds:.1f} s)")
            sys.stdout.flush()

    for test in tests:
        if (test.top, test.filelist) not in built:
            failures.append(f"{test.name}: not run, its build failed")
    order = {test.name: index for index, test in enumerate(tests)}
    passed.sort(key=lambda test: order[test.name])
    failed.sort(key=lambda test: order[test.name])

    # A test that fails from a random start is run once more from an all-zero
    # start. Its figures are shown apart and never count toward the target.
    rerun = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, reason, seconds in pool.map(lambda test: run(test, args, ZERO_START), failed):
            if reason:
                print(f"FAIL   {test.name} from a zero start: {reason}")
            else:
                rerun.append(test)
                print(f"PASS   {test.name} from a zero start ({seconds:.1f} s)")
            sys.stdout.flush()

    # Merge and fold
    files = rtl_files()
    exclusions = read_exclusions(args.exclusions)
    data_files = [data_of(test, args, RANDOM_START) for test in passed]
    if not data_files:
        print("coverage: no coverage data, so no figures")
        return 1
    merged = merge(args, "merged", data_files)
    if not merged:
        return 1
    if args.annotate:
        command = shlex.split(args.annotate.format(folder=os.path.join(args.out, "annotated"),
                                                   merged=merged))
        run_logged(command, os.path.join(args.out, "annotate.log"), 600)
    table, missed, stale, _ = summarize(merged, exclusions, files)

    # Every module of the shipped builds must be read by a build whose test
    # passed. One without points there is structural (instances only).
    read = files_read(args, passed)
    structural = []
    for path in files:
        row = table[path]
        if row["line"][1] + row["branch"][1] + row["excluded"] == 0:
            with open(path, encoding="utf-8") as handle:
                if not re.search(r"^\s*module\b", handle.read(), re.MULTILINE):
                    continue
            if path in read:
                structural.append(path)
            else:
                failures.append(f"{path}: no test that passed builds it")

    rows, total = format_table(table)
    verdicts = []
    for kind in TYPES:
        figure = percent(total[kind])
        if figure < args.target:
            verdicts.append(f"MISS   {kind} coverage {figure:.1f}% is below the target of "
                            f"{args.target:.0f}%")
        else:
            verdicts.append(f"MET    {kind} coverage {figure:.1f}% meets the target of "
                            f"{args.target:.0f}%")
    for rule in stale:
        failures.append(f"{args.exclusions}:{rule[4]}: exclusion matches no point")

    # Cover points of the test plan, from the same passing tests
    cover_rows, cover_failures, (hit, waived, count), rtl_covers = \
        summarize_covers(args, points, passed)
    failures += cover_failures
    verdicts.append(f"{'MET ' if not cover_failures else 'MISS'}   cover points {hit} of {count} hit, "
                    f"{waived} unhit and waived, {count - hit - waived} unhit and not waived")
    cover_report = [f"{'Cover point':<36} {'State':<13} {'Count':>9}  Tests, or the waiver",
                    *cover_rows]
    with open(os.path.join(args.out, "covers.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(cover_report) + "\n\nCover statements of the RTL, "
                     "not part of the target:\n" + "\n".join(rtl_covers) + "\n")

    report = ["Tests passed from a random start: " + " ".join(t.name for t in passed),
              "Tests failed from a random start: " + (" ".join(t.name for t in failed) or "none"),
              "CI tests not run (known issues): " +
              (" ".join(test.name for test in skipped) or "none"),
              "CI tests left out of the coverage run: " +
              ("; ".join(f"{name} ({reason})" for name, reason in left_out.items()) or "none"),
              "Modules without points (instances only): " + (" ".join(structural) or "none"),
              "", "Figures from the tests that passed from a random start:", "", *rows, "",
              *cover_report, "", *verdicts]

    if rerun:
        extra = merge(args, "merged_zero", data_files +
                      [data_of(test, args, ZERO_START) for test in rerun])
        if extra:
            extra_table, _, _, _ = summarize(extra, exclusions, files)
            extra_rows, _ = format_table(extra_table)
            report += ["", "Figures with the reruns from a zero start of " +
                       " ".join(test.name for test in rerun) + ", outside the target:", "",
                       *extra_rows]
    if failures:
        report += ["", "Failures:", *failures]
    report_text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "coverage.txt"), "w", encoding="utf-8") as handle:
        handle.write(report_text)
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    print()
    print(report_text, end="")
    print(f"coverage: {len(missed)} points missed, listed in "
          f"{os.path.join(args.out, 'missed.txt')}; {time.monotonic() - start:.0f} s")
    if failures or any(verdict.startswith("MISS") for verdict in verdicts):
        return 1
    return 0


def files_read(args, tests):
    """Sources read by the builds of the given tests, from the dependency
    files that the builds leave."""
    read = set()
    for test in tests:
        folder = os.path.dirname(binary_of(test, args))
        for path in glob.glob(os.path.join(folder, "*__ver.d")):
            with open(path, encoding="utf-8") as handle:
                read.update(word for word in handle.read().split() if word.startswith("rtl/"))
    return read


def merge(args, name, data_files):
    """Merges coverage data files. Returns the merged file, or None."""
    merged = os.path.join(args.out, name + ".dat")
    log_path = os.path.join(args.out, name + ".log")
    command = shlex.split(args.merge.format(merged=merged, inputs=" ".join(sorted(data_files))))
    if os.path.exists(merged):
        os.remove(merged)
    if run_logged(command, log_path, 600) != 0 or not os.path.isfile(merged):
        print(f"coverage: merge failed (log {log_path})")
        return None
    return merged


def format_table(table):
    """Rows of the per-unit table and the totals."""
    total = {kind: [sum(row[kind][i] for row in table.values()) for i in (0, 1)]
             for kind in TYPES}
    width = max(len(path) for path in table)
    rule = f"{'-' * width}  {'-' * 18}  {'-' * 18}  {'-' * 4}"
    rows = [f"{'Unit':<{width}}  {'Lines':>18}  {'Branches':>18}  {'Excl':>4}", rule]

    def cells(pair):
        return f"{pair[0]:>6} /{pair[1]:>6} {percent(pair):5.1f}%"

    for path in sorted(table):
        row = table[path]
        if row["line"][1] + row["branch"][1] + row["excluded"] == 0:
            continue
        rows.append(f"{path:<{width}}  {cells(row['line'])}  {cells(row['branch'])}  "
                    f"{row['excluded']:>4}")
    rows += [rule, f"{'Total':<{width}}  {cells(total['line'])}  {cells(total['branch'])}  "
             f"{sum(row['excluded'] for row in table.values()):>4}"]
    return rows, total


if __name__ == "__main__":
    sys.exit(main())
