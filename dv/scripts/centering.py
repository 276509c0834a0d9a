#!/usr/bin/env python3

import argparse
import os
import re
import sys
from concurrent.futures import ThreadPoolExecutor

from sim_runs import read_c_files, run_logged

LINE_RE = re.compile(r"^centring: channel seed (\d+)\s+(hit|miss)\s+worst ([0-9.]+) taps(?: at (.*))?$")
JOB_RE = re.compile(r"^set point 0: job of (\d+) DFI cycles")
TARGET = 0.95
WITHIN = 2.0


def parse_log(log_path):
    channels = []
    passed = False
    cycles = None
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = LINE_RE.match(line)
            if match:
                channels.append((int(match.group(1)), float(match.group(3)), match.group(4) or ""))
            match = JOB_RE.match(line)
            if match:
                cycles = int(match.group(1))
            if line.strip() == "TEST PASSED":
                passed = True
    return channels, passed, cycles


def run_one(index, args, c_files):
    seed = args.first_seed + index
    channel_seed = args.first_channel_seed + args.channels_per_run * index
    log_path = os.path.join(args.out, f"train_centring_{seed}.log")
    # A finished, passing run of an earlier call is taken as it is
    if args.reuse and os.path.isfile(log_path):
        channels, passed, cycles = parse_log(log_path)
        if passed and len(channels) == args.channels_per_run:
            return seed, log_path, channels, cycles, ""
    command = ["make", "--no-print-directory", "-f", "tools/flow.mk", "sim-run",
               f"RTL_F={args.rtl_f}", f"TB_DIR={args.tb_dir}", f"C_FILES={' '.join(c_files)}",
               "TB=mrw_tb", "NAME=train_centring", f"SEED={seed}", "RANDINIT=", "PARAMS=",
               f"PLUSARGS=+CENTRING_SEED={channel_seed} {args.plusargs}".strip()]
    rc = run_logged(command, log_path, args.timeout)
    channels, passed, cycles = parse_log(log_path)
    if rc is None:
        problem = "wall-clock limit reached"
    elif rc != 0:
        problem = f"exit code {rc}"
    elif not passed:
        problem = "no TEST PASSED line"
    elif len(channels) != args.channels_per_run:
        problem = f"{len(channels)} centring lines, expected {args.channels_per_run}"
    else:
        problem = ""
    return seed, log_path, channels, cycles, problem


def main():
    parser = argparse.ArgumentParser(description="Centring statistic of seeded channels.")
    parser.add_argument("--runs", type=int, default=100)
    parser.add_argument("--channels-per-run", type=int, default=2,
                        help="NUM_CH of the default build")
    parser.add_argument("--first-seed", type=int, default=5001)
    parser.add_argument("--first-channel-seed", type=int, default=100000)
    parser.add_argument("--c-list", default="dv/model/model.f")
    parser.add_argument("--rtl-f", default="rtl/mrw.f")
    parser.add_argument("--tb-dir", default="dv")
    parser.add_argument("--out", default="build/centering")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--plusargs", default="", help="extra plusargs of every run")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the passing runs already logged in --out")
    args = parser.parse_args()

    try:
        c_files = read_c_files(args.c_list)
    except OSError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    os.makedirs(args.out, exist_ok=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda index: run_one(index, args, c_files), range(args.runs)))

    total = 0
    hits = 0
    misses = []
    broken = []
    job_cycles = []
    for seed, log_path, channels, cycles, problem in results:
        if cycles is not None:
            job_cycles.append(cycles)
        if problem:
            broken.append((seed, log_path, problem))
        for channel_seed, worst, where in channels:
            total += 1
            if worst <= WITHIN:
                hits += 1
            else:
                misses.append((channel_seed, worst, where, seed))

    expected = args.runs * args.channels_per_run
    lines = [f"centering: {hits} of {total} channels within {WITHIN:.0f} taps "
             f"({100.0 * hits / total if total else 0.0:.1f}%), target {100 * TARGET:.0f}% "
             f"of {expected}"]
    # Training time of each run, from the rise of dfi_init_start to dfi_init_complete
    if job_cycles:
        job_cycles.sort()
        count = len(job_cycles)
        middle = count // 2
        median = job_cycles[middle] if count % 2 else (job_cycles[middle - 1] + job_cycles[middle]) / 2
        lines.append(f"training time: {job_cycles[0]} to {job_cycles[-1]} DFI cycles, median "
                     f"{median:.0f}, over {count} runs")
    for channel_seed, worst, where, seed in sorted(misses):
        lines.append(f"miss: channel seed {channel_seed} (run seed {seed}), worst {worst:.1f} taps at {where}")
    for seed, log_path, problem in broken:
        lines.append(f"run failed: seed {seed}, {problem}, {log_path}")
    report = "\n".join(lines)
    with open(os.path.join(args.out, "centering.txt"), "w", encoding="utf-8") as handle:
        handle.write(report + "\n")
    print(report)

    # Channels of a failed run are not counted, so a failed run fails the target
    if broken or total < expected or hits < TARGET * expected:
        print("centering: FAILED")
        return 1
    print("centering: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
