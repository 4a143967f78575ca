#!/usr/bin/env python3
# =============================================================================
# run.py : Runs the proofs of proofs.list and tabulates them
# =============================================================================
"""Runs every proof task of dv/formal/proofs.list in its own folder. Only a
PASS counts. A failed, undecided, crashed or timed-out task fails the run."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))


def read_list(path):
    proofs = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 3:
                sys.exit(f"{path}:{number}: expected name, SymbiYosys file and task")
            proofs.append(tuple(words))
    return proofs


def options_of(config, task):
    """Mode and depth of one task, from the [options] section."""
    mode, depth, section = None, None, None
    with open(config, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section != "[options]" or not line:
                continue
            prefix, colon, rest = line.partition(":")
            if colon:
                if task not in prefix.split():
                    continue
                line = rest.strip()
            words = line.split()
            if words[0] == "mode":
                mode = words[1]
            elif words[0] == "depth":
                depth = int(words[1])
    return mode, depth


def run(proof, args):
    name, config, task = proof
    folder = os.path.join(args.out, name)
    log_path = folder + ".log"
    if not os.path.isfile(config):
        return name, "FAIL", f"{config} is missing", 0.0, "-"
    mode, depth = options_of(config, task)
    if mode == "prove":
        kind = "unbounded proof"
    elif mode == "bmc":
        kind = f"bounded, depth {depth}"
    elif mode == "cover":
        kind = f"cover, depth {depth}"
    else:
        return name, "FAIL", f"mode of task {task} not found", 0.0, "-"
    command = shlex.split(args.sby.format(folder=folder, config=config)) + [task]
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            return name, "FAIL", f"cannot start: {error.strerror}", 0.0, kind
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, "FAIL", f"time-out after {args.timeout:.0f} s", \
                time.monotonic() - start, kind
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if not done:
        return name, "FAIL", f"no result line (log {log_path})", seconds, kind
    status = done[-1][0]
    if status != "PASS" or code != 0:
        lines = [line.split("summary: ", 1)[1] for line in text.splitlines()
                 if "summary:" in line and ("failed" in line or "unreached" in line
                                            or "  mpsn" in line)]
        detail = "; ".join(lines[:3]) or f"exit code {code}"
        return name, "FAIL", f"{status}: {detail} (log {log_path})", seconds, kind
    return name, "PASS", "", seconds, kind


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="proofs to run (all if none)")
    parser.add_argument("--list", default=os.path.join(HERE, "proofs.list"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--sby", required=True, help="command with {folder} and {config}")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=1200.0, help="seconds for each task")
    args = parser.parse_args()

    proofs = read_list(args.list)
    if args.names:
        unknown = set(args.names) - {proof[0] for proof in proofs}
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(sorted(unknown))}")
        proofs = [proof for proof in proofs if proof[0] in args.names]
    if not proofs:
        print("formal: no proofs selected")
        return 1
    os.makedirs(args.out, exist_ok=True)

    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, status, detail, seconds, kind in pool.map(lambda p: run(p, args), proofs):
            rows.append((name, kind, status, seconds, detail))
            print(f"{status:<6} {name} ({kind}, {seconds:.0f} s){': ' + detail if detail else ''}")
            sys.stdout.flush()

    width = max(len(row[0]) for row in rows)
    table = [f"{'Proof':<{width}}  {'Kind':<18}  {'Result':<6}  {'Seconds':>7}",
             f"{'-' * width}  {'-' * 18}  {'-' * 6}  {'-' * 7}"]
    table += [f"{name:<{width}}  {kind:<18}  {status:<6}  {seconds:>7.0f}"
              for name, kind, status, seconds, _ in rows]
    failed = [row for row in rows if row[2] != "PASS"]
    table.append(f"{len(rows) - len(failed)} passed, {len(failed)} failed")
    text = "\n".join(table) + "\n"
    with open(os.path.join(args.out, "formal.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print()
    print(text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
