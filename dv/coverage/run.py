#!/usr/bin/env python3
# =============================================================================
# run.py : Line and branch coverage of the RTL over the CI tests
# =============================================================================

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

RTL_LISTS = ("rtl/mpsn_ctrl.f", "rtl/mpsn_node.f", "rtl/mpsn_wlock.f", "rtl/mpsn_lsafe.f", "rtl/mpsn_adcseq.f")
LEFT_OUT = "dv/coverage/left_out.txt"
FAIL_PATTERN = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:)")
BUILD_THREADS = 2
TYPES = ("line", "branch")

# =============================================================================
# Files
# =============================================================================

def read_rows(path, form):
    """Rows of a file of lines split by ' | ', each with its row number last."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split(" | ")]
            if len(parts) != form.count("|") + 1 or not all(parts):
                sys.exit(f"{path}:{number}: expected '{form}'")
            rows.append((*parts, number))
    return rows


def sources(path, found=None):
    """Source files of a file list, following nested lists."""
    found = [] if found is None else found
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            word = line.split("//", 1)[0].strip()
            if word.startswith("-f "):
                sources(word[3:].strip(), found)
            elif word.endswith((".sv", ".v")) and word not in found:
                found.append(word)
    return found


def read_points(path):
    """Yields (fields, count) of every point of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                sys.exit(f"{path}:{number}: line not understood: {line[:80]}")
            yield dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:]), \
                int(match.group(2))


# =============================================================================
# Builds and runs
# =============================================================================

def run_logged(command, log_path, timeout):
    """Returns the exit code, or None after a time-out."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            return process.wait(timeout=timeout)
        except OSError as error:
            log.write(f"{error}\n")
            return -1
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def folder_of(top, filelist, args):
    return os.path.join(args.out, "obj", top + "__" + os.path.basename(filelist).replace(".", "_"))


def data_of(test, args):
    return os.path.join(args.out, "data", test.name + ".dat")


def build(key, args, binds):
    """Builds one testbench with the bind files whose module and packages it
    compiles. Returns (key, failure or None, seconds)."""
    top, filelist = key
    folder = folder_of(top, filelist, args)
    os.makedirs(folder, exist_ok=True)
    if not os.path.isfile(filelist):
        return key, "file list missing", 0.0
    names = set()
    for source in filter(os.path.isfile, sources(filelist)):
        with open(source, encoding="utf-8", errors="replace") as handle:
            names.update(re.findall(r"^\s*(?:module|package)\s+(\w+)", handle.read(), re.MULTILINE))
    with open(folder + ".f", "w", encoding="utf-8") as handle:
        handle.write(f"-f {filelist}\n")
        handle.writelines(path + "\n" for path, needs in binds if needs <= names)

    start = time.monotonic()
    log_path = folder + ".build.log"
    command = args.build.format(top=top, filelist=folder + ".f", obj=folder, threads=BUILD_THREADS)
    code = run_logged(shlex.split(command), log_path, args.build_timeout)
    seconds = time.monotonic() - start
    if code is None:
        return key, f"build time-out after {args.build_timeout} s (log {log_path})", seconds
    if code != 0 or not os.path.isfile(os.path.join(folder, "sim")):
        return key, f"build failed with exit code {code} (log {log_path})", seconds
    return key, None, seconds


def run(test, args):
    """Runs one test. Returns (test, failure or None, seconds)."""
    data = data_of(test, args)
    log_path = os.path.join(args.out, "logs", test.name + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = args.run.format(binary=os.path.join(folder_of(test.top, test.filelist, args), "sim"),
                              seed=test.seed, reset=2, data=data, plusargs=" ".join(test.plusargs))
    start = time.monotonic()
    code = run_logged(shlex.split(command), log_path, args.timeout)
    seconds = time.monotonic() - start
    if code is None:
        return test, f"time-out after {args.timeout} s", seconds

    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.strip() for line in log.read().splitlines()[1:]]
    errors = [line for line in lines if FAIL_PATTERN.search(line)]
    reasons = [f"exit code {code}"] if code else []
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
# Figures
# =============================================================================

def fold(merged, exclusions, files):
    """Folds the points of every instance onto their source line, hit where
    any instance of any build hit it. Returns the table per file, the missed
    points and the exclusions that matched nothing."""
    hits = {}
    for fields, count in read_points(merged):
        path, kind = fields.get("f", ""), fields.get("t", "")
        if not path.startswith("rtl/") or kind not in TYPES:
            continue
        if kind == "branch":
            keys = [(path, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))]
        else:
            # A line point stands for a block, and its span (109-111,116) names the lines
            lines = []
            for part in filter(None, fields.get("S", "").split(",")):
                span = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
                if not span:
                    sys.exit(f"coverage span not understood: {fields.get('S')}")
                lines.extend(range(int(span[1]), int(span[2] or span[1]) + 1))
            keys = [(path, line, "", kind, "") for line in lines or [int(fields.get("l", "0"))]]
        for key in keys:
            hits[key] = max(hits.get(key, 0), count)

    texts = {}
    used = set()
    table = {path: collections.Counter() for path in files}
    missed = []
    for (path, line, _, kind, _), count in sorted(hits.items()):
        if path not in texts:
            with open(path, encoding="utf-8", errors="replace") as handle:
                texts[path] = handle.read().splitlines()
        text = texts[path][line - 1] if 0 < line <= len(texts[path]) else ""
        row = table.setdefault(path, collections.Counter())
        rule = next((rule for rule in exclusions if fnmatch.fnmatch(path, rule[0])
                     and rule[1] in (0, line) and (rule[2] == "*" or rule[2] in text)), None)
        if rule:
            used.add(rule[3])
            row["excluded"] += 1
            continue
        row[kind] += 1
        row[kind + " hit"] += bool(count)
        if not count:
            missed.append(f"{path}:{line}: {kind}: {text.strip()}")
    return table, missed, [rule for rule in exclusions if rule[3] not in used]


def cover_points(args, points, waivers, passed):
    """Rows of the cover table, the failures and the counts of hit and waived
    points, and the counts of the RTL's own cover statements."""
    reasons = {point: reason for point, reason, _ in waivers}
    failures = [f"{args.cover_waivers}:{number}: {point} is no cover point"
                for point, _, number in waivers if point not in points]
    total = collections.Counter()
    in_rtl = collections.Counter()
    tests_of = collections.defaultdict(list)
    for test in passed:
        counts = collections.Counter()
        for fields, count in read_points(data_of(test, args)):
            label, where = fields.get("o", ""), fields.get("f", "")
            if fields.get("t") != "user":
                continue
            if where.startswith(os.path.join(args.covers, "")):
                counts[label if points.get(label) == where else f"{where}: {label}"] += count
            elif where.startswith("rtl/"):
                in_rtl[f"{where}: {label}"] += count
        total.update(counts)
        for label in (label for label, count in counts.items() if count):
            tests_of[label].append(test.name)
    failures += [f"cover point {label} is counted but is not in the bind files"
                 for label in sorted(set(total) - set(points))]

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
    in_rtl = [f"{name}: {count}" for name, count in sorted(in_rtl.items())]
    return rows, failures, hit, waived, in_rtl


def percent(row, kind):
    return 100.0 * row[kind + " hit"] / row[kind] if row[kind] else 100.0


def cells(row, kind):
    return f"{row[kind + ' hit']:>6} /{row[kind]:>6} {percent(row, kind):5.1f}%"


# =============================================================================
# Main
# =============================================================================

def main():
    # The commands take the fields in braces that build, run and main fill in
    parser = argparse.ArgumentParser(description="Line, branch and cover point coverage.")
    parser.add_argument("names", nargs="*", help="tests to run (all CI tests if none)")
    for name in ("--list", "--out", "--exclusions", "--covers", "--cover-waivers", "--build",
                 "--run", "--merge", "--annotate"):
        parser.add_argument(name, required=True)
    for name in ("--target", "--timeout", "--build-timeout"):
        parser.add_argument(name, type=float, required=True)
    parser.add_argument("--jobs", type=int, required=True)
    args = parser.parse_args()

    # The named tests, or the CI tests less the known issues and those left out
    start = time.monotonic()
    tests = read_list(args.list)
    skipped = []
    left_out = {}
    if args.names:
        unknown = set(args.names) - {test.name for test in tests}
        tests = [test for test in tests if test.name in args.names]
    else:
        skipped = [test for test in tests if test.group == "ci" and test.known]
        tests = [test for test in tests if test.group == "ci" and not test.known]
        left_out = {test: reason for test, reason, _ in read_rows(LEFT_OUT, "test | reason")}
        unknown = set(left_out) - {test.name for test in tests}
        tests = [test for test in tests if test.name not in left_out]
    if unknown:
        sys.exit(f"not CI tests of {args.list}: {' '.join(sorted(unknown))}")
    if not tests:
        sys.exit("coverage: no tests selected")

    # Bind files with the modules and packages that each needs, and their points
    binds = []
    points = {}
    for path in sorted(glob.glob(os.path.join(args.covers, "*.sv"))):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        targets = set(re.findall(r"^\s*bind\s+(\w+)", text, re.MULTILINE))
        if not targets:
            sys.exit(f"{path}: no bind statement")
        binds.append((path, targets | set(re.findall(r"\bimport\s+(\w+)::", text))))
        for label in re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", text, re.MULTILINE):
            if label in points:
                sys.exit(f"{path}: cover point {label} is also in {points[label]}")
            points[label] = path
    if not points:
        sys.exit(f"no cover points found in {args.covers}")

    # Exclusions and waivers
    exclusions = []
    for where, text, _, number in read_rows(args.exclusions, "file[:line] | source text | reason"):
        where, colon, at = where.partition(":")
        if colon and not at.isdigit():
            sys.exit(f"{args.exclusions}:{number}: line number '{at}' is not a number")
        exclusions.append((where, int(at) if colon else 0, text, number))
    waivers = read_rows(args.cover_waivers, "cover point | reason")
    for folder in ("obj", "data", "logs"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)

    # Each test starts as soon as its build is done. The testbenches that take
    # longest to build or hold the longest tests go first, in this order.
    failures = []
    passed = []
    failed = []
    first = ("dv/unit/node/", "dv/tb/", "dv/adcseq/tb/", "dv/wlock/tb/", "dv/lsafe/tb/")
    keys = sorted({(test.top, test.filelist) for test in tests},
                  key=lambda key: (next((rank for rank, folder in enumerate(first)
                                         if key[1].startswith(folder)), len(first)), key))
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // BUILD_THREADS)) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as run_pool:
        runs = []
        for done in concurrent.futures.as_completed(
                [build_pool.submit(build, key, args, binds) for key in keys]):
            key, reason, seconds = done.result()
            if reason:
                failures.append(f"build {key[0]} ({key[1]}): {reason}")
                print(f"FAIL   build {key[0]} ({key[1]}): {reason}", flush=True)
                continue
            print(f"BUILT  {key[0]} ({key[1]}, {seconds:.0f} s)", flush=True)
            runs += [run_pool.submit(run, test, args) for test in tests
                     if (test.top, test.filelist) == key]
        for done in concurrent.futures.as_completed(runs):
            test, reason, seconds = done.result()
            if reason:
                failed.append(test)
                failures.append(f"{test.name}: {reason}")
                print(f"FAIL   {test.name}: {reason} "
                      f"(log {os.path.join(args.out, 'logs', test.name + '.log')})", flush=True)
            else:
                passed.append(test)
                print(f"PASS   {test.name} ({seconds:.1f} s)", flush=True)
    built = {(test.top, test.filelist) for test in passed + failed}
    failures += [f"{test.name}: not run, its build failed" for test in tests
                 if (test.top, test.filelist) not in built]
    passed.sort(key=tests.index)
    failed.sort(key=tests.index)
    if not passed:
        print("coverage: no test passed, so no figures")
        return 1

    # Merge, annotate and fold
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    inputs = " ".join(sorted(data_of(test, args) for test in passed))
    if run_logged(shlex.split(args.merge.format(merged=merged, inputs=inputs)),
                  os.path.join(args.out, "merged.log"), 600) != 0 or not os.path.isfile(merged):
        print(f"coverage: merge failed (log {os.path.join(args.out, 'merged.log')})")
        return 1
    run_logged(shlex.split(args.annotate.format(folder=os.path.join(args.out, "annotated"),
                                                merged=merged)),
               os.path.join(args.out, "annotate.log"), 600)
    rtl = []
    for path in RTL_LISTS:
        if not os.path.isfile(path):
            sys.exit(f"file list {path} is missing")
        rtl += [source for source in sources(path) if source.endswith(".sv") and source not in rtl]
    table, missed, stale = fold(merged, exclusions, rtl)

    # Every module of the shipped builds must be read by a build whose test
    # passed. One without points there holds instances only.
    read = set()
    for test in passed:
        for path in glob.glob(os.path.join(folder_of(test.top, test.filelist, args), "*__ver.d")):
            with open(path, encoding="utf-8") as handle:
                read.update(word for word in handle.read().split() if word.startswith("rtl/"))
    structural = []
    for path in rtl:
        if sum(table[path].values()):
            continue
        with open(path, encoding="utf-8") as handle:
            if not re.search(r"^\s*module\b", handle.read(), re.MULTILINE):
                continue
        if path in read:
            structural.append(path)
        else:
            failures.append(f"{path}: no test that passed builds it")
    failures += [f"{args.exclusions}:{rule[3]}: exclusion matches no point" for rule in stale]

    # Table per file and the verdicts
    total = sum(table.values(), collections.Counter())
    width = max(len(path) for path in table)
    rule = f"{'-' * width}  {'-' * 18}  {'-' * 18}  {'-' * 4}"
    rows = [f"{'Unit':<{width}}  {'Lines':>18}  {'Branches':>18}  {'Excl':>4}", rule]
    for path, row in sorted(table.items()):
        if sum(row.values()):
            rows.append(f"{path:<{width}}  {cells(row, 'line')}  {cells(row, 'branch')}  "
                        f"{row['excluded']:>4}")
    rows += [rule, f"{'Total':<{width}}  {cells(total, 'line')}  {cells(total, 'branch')}  "
             f"{total['excluded']:>4}"]
    verdicts = []
    for kind in TYPES:
        figure = percent(total, kind)
        verdicts.append(f"MISS   {kind} coverage {figure:.1f}% is below the target of "
                        f"{args.target:.0f}%" if figure < args.target else
                        f"MET    {kind} coverage {figure:.1f}% meets the target of "
                        f"{args.target:.0f}%")

    # Cover points of the test plan, from the same passing tests
    cover_rows, cover_failures, hit, waived, in_rtl = cover_points(args, points, waivers, passed)
    failures += cover_failures
    verdicts.append(f"{'MET ' if not cover_failures else 'MISS'}   cover points {hit} of "
                    f"{len(points)} hit, {waived} unhit and waived, "
                    f"{len(points) - hit - waived} unhit and not waived")
    cover_report = [f"{'Cover point':<36} {'State':<13} {'Count':>9}  Tests, or the waiver",
                    *cover_rows]

    # Report and lists
    report = ["Tests passed from a random start: " + " ".join(test.name for test in passed),
              "Tests failed from a random start: " +
              (" ".join(test.name for test in failed) or "none"),
              "CI tests not run (known issues): " +
              (" ".join(test.name for test in skipped) or "none"),
              "CI tests left out of the coverage run: " +
              ("; ".join(f"{name} ({reason})" for name, reason in left_out.items()) or "none"),
              "Modules without points (instances only): " + (" ".join(structural) or "none"),
              "", "Figures from the tests that passed from a random start:", "", *rows, "",
              *cover_report, "", *verdicts]
    if failures:
        report += ["", "Failures:", *failures]
    outputs = {"coverage.txt": report, "missed.txt": missed,
               "covers.txt": [*cover_report, "", "Cover statements of the RTL, not part of the "
                              "target:", "\n".join(in_rtl)]}
    for name, lines in outputs.items():
        with open(os.path.join(args.out, name), "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines) + "\n")
    print()
    print("\n".join(report))
    print(f"coverage: {len(missed)} points missed, listed in "
          f"{os.path.join(args.out, 'missed.txt')}; {time.monotonic() - start:.0f} s")
    return 1 if failures or any(verdict.startswith("MISS") for verdict in verdicts) else 0


if __name__ == "__main__":
    sys.exit(main())
