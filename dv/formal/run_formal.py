#!/usr/bin/env python3
"""Run the SymbiYosys tasks of proofs.txt in parallel and print one line per task."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

DONE_RE = re.compile(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)[,)]")
KINDS = ("induction", "pdr", "bounded", "cover", "exhaustive")


def parse_list(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            xfail = words[-1] == "xfail"
            if xfail:
                words = words[:-1]
            if len(words) != 5:
                sys.exit(f"{path}:{line_no}: expected '<name> <sby file> <task> <kind> <depth> [xfail]'")
            name, sby, task, kind, depth = words
            if kind not in KINDS:
                sys.exit(f"{path}:{line_no}: unknown kind '{kind}'")
            if not depth.isdigit():
                sys.exit(f"{path}:{line_no}: depth '{depth}' is not a number")
            rows.append((name, os.path.join(os.path.dirname(path), sby), task, kind, int(depth), xfail))
    return rows


def check_depth(sby, task, depth):
    # The depth printed must be the one the .sby file sets for the task.
    with open(sby, encoding="utf-8") as handle:
        text = handle.read()
    found = re.search(rf"^(?:{task}:\s*)?depth\s+(\d+)\s*$", text, re.MULTILINE)
    return found is not None and int(found.group(1)) == depth


def run_one(row, out, timeout):
    name, sby, task, kind, depth, _ = row
    work = os.path.join(out, f"{name}_{task}")
    log = work + ".log"
    start = time.monotonic()
    if not check_depth(sby, task, depth):
        return name, task, kind, depth, "ERROR", 0.0, f"depth {depth} not set in {sby}"
    try:
        with open(log, "w", encoding="utf-8") as handle:
            proc = subprocess.run(["sby", "-f", "-d", work, sby, task], stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout, check=False)
        rc = proc.returncode
    except subprocess.TimeoutExpired:
        return name, task, kind, depth, "TIMEOUT", time.monotonic() - start, log
    elapsed = time.monotonic() - start
    with open(log, encoding="utf-8") as handle:
        found = DONE_RE.findall(handle.read())
    status = found[-1] if found else "ERROR"
    if status == "PASS" and rc != 0:
        status = "ERROR"
    return name, task, kind, depth, status, elapsed, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/formal/proofs.txt")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=540, help="wall-clock limit of one task in s")
    args = parser.parse_args()

    rows = parse_list(args.list)
    if not rows:
        sys.exit(f"{args.list}: no proofs listed")
    os.makedirs(args.out, exist_ok=True)
    os.environ.setdefault("TMPDIR", "/tmp")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.out, args.timeout), rows))

    failed = 0
    known = 0
    for row, (name, task, kind, depth, status, elapsed, where) in zip(rows, results):
        xfail = row[5]
        shown = "unbounded" if kind in ("pdr", "exhaustive") else f"depth {depth}"
        if kind == "induction":
            shown = f"k = {depth}"
        # A known failing task must keep failing with a trace, and never errors or times out.
        if xfail and status == "FAIL":
            status = "XFAIL"
            known += 1
        elif xfail and status == "PASS":
            status = "XPASS"
        print(f"formal: {name:<12} {task:<6} {kind:<10} {shown:<10} {status:<8} {elapsed:6.0f} s")
        if status not in ("PASS", "XFAIL"):
            failed += 1
            print(f"formal:   see {where}")
        elif status == "XFAIL":
            print(f"formal:   known issue, trace in {where[:-len('.log')]}/engine_0")
    if failed:
        print(f"formal: FAILED, {failed} of {len(results)} tasks did not pass")
        return 1
    print(f"formal: {len(results) - known} tasks passed, {known} known failing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
