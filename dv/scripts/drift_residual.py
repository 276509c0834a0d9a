#!/usr/bin/env python3

import argparse
import os
import re
import sys
from concurrent.futures import ThreadPoolExecutor

from sim_runs import read_c_files, run_logged

RESIDUAL_RE = re.compile(r"^drift residual (write DQ|gate): worst ([0-9.]+) taps \((.*), (-?\d+) cycles after "
                         r"dfi_init_complete\), ([0-9.]+) taps at dfi_init_complete, ([0-9.]+) taps over the "
                         r"second half of the run$")
TRAIN_RE = re.compile(r"^training of (\d+) DFI cycles under drift")
SETTINGS_RE = re.compile(r"^set point 0: steps (0x[0-9a-f]+) passes (\d+) settle (\d+) S (\d+) F (\d+)")
SUMMARY_RE = re.compile(r": \d+ check\(s\) failed$")
KINDS = ("write DQ", "gate")
FIGURES = ("at dfi_init_complete", "worst over the run", "second half of the run")
LIMIT = 3.0


def parse_log(log_path):
    """Residuals per kind as (at complete, worst, second half, where), training cycles,
    settings line, and the pass and fail lines."""
    figures = {}
    cycles = None
    settings = None
    passed = failed = False
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = RESIDUAL_RE.match(line)
            if match:
                figures[match.group(1)] = (float(match.group(5)), float(match.group(2)),
                                           float(match.group(6)), match.group(3))
            match = TRAIN_RE.match(line)
            if match:
                cycles = int(match.group(1))
            match = SETTINGS_RE.match(line)
            if match:
                settings = match.groups()
            if line.strip() == "TEST PASSED":
                passed = True
            if "TEST FAILED" in line:
                failed = True
    return figures, cycles, settings, passed, failed


def run_one(seed, args, c_files):
    log_path = os.path.join(args.out, f"drift_residual_{seed}.log")
    if args.reuse and os.path.isfile(log_path):
        figures, _, _, passed, failed = parse_log(log_path)
        if (passed or failed) and len(figures) == len(KINDS):
            return seed, log_path, 0
    command = ["make", "--no-print-directory", "-f", "tools/flow.mk", "sim-run",
               f"RTL_F={args.rtl_f}", f"TB_DIR={args.tb_dir}", f"C_FILES={' '.join(c_files)}",
               "TB=mrw_tb", "NAME=drift_residual", f"SEED={seed}", "RANDINIT=", f"PARAMS={args.params}",
               f"PLUSARGS={args.plusargs}"]
    rc = run_logged(command, log_path, args.timeout)
    return seed, log_path, rc


def judge(seed, log_path, rc):
    """Figures of one run, and the problem that keeps them from counting, if any. A run
    that failed only on a residual above the limit counts with its figures."""
    figures, cycles, settings, passed, failed = parse_log(log_path)
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        # Failed checks of the testbench and failed assertions of the checkers, without the
        # count that the testbench prints at the end
        errors = [line.strip() for line in handle
                  if line.upper().startswith("ERROR:") and not SUMMARY_RE.search(line)]
    residual_errors = [line for line in errors if "drift residual" in line and "above 3" in line]
    if rc is None:
        problem = "wall-clock limit reached"
    elif len(figures) != len(KINDS):
        problem = f"{len(figures)} residual lines, expected {len(KINDS)}"
    elif passed and not failed and rc == 0:
        problem = ""
    elif failed and residual_errors and len(residual_errors) == len(errors):
        problem = ""
    elif errors:
        problem = f"failed on a check other than the residual: {errors[0]}"
    else:
        problem = f"exit code {rc}, no TEST PASSED line"
    return figures, cycles, settings, problem


def spread(values):
    counts = {}
    for value in values:
        counts[value] = counts.get(value, 0) + 1
    return ", ".join(f"{value:.1f}: {counts[value]}" for value in sorted(counts))


def main():
    parser = argparse.ArgumentParser(description="Drift residual of seeded drift_residual runs.")
    parser.add_argument("--runs", type=int, default=32)
    parser.add_argument("--first-seed", type=int, default=7001)
    parser.add_argument("--params", default="", help="parameters of the testbench top, name=value each")
    parser.add_argument("--plusargs", default="", help="plusargs of every run")
    parser.add_argument("--c-list", default="dv/model/model.f")
    parser.add_argument("--rtl-f", default="rtl/mrw.f")
    parser.add_argument("--tb-dir", default="dv")
    parser.add_argument("--out", default="build/drift_residual")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--reuse", action="store_true",
                        help="keep the finished runs already logged in --out")
    args = parser.parse_args()

    try:
        c_files = read_c_files(args.c_list)
    except OSError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    os.makedirs(args.out, exist_ok=True)
    seeds = range(args.first_seed, args.first_seed + args.runs)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda seed: run_one(seed, args, c_files), seeds))

    lines = [f"drift residual: {args.runs} runs from seed {args.first_seed}, parameters "
             f"'{args.params}', plusargs '{args.plusargs}', limit {LIMIT:.0f} taps",
             "",
             "seed    train cycles  settings (steps P SETTLE S F)   write DQ: complete worst half"
             "   gate: complete worst half"]
    values = {(kind, figure): [] for kind in KINDS for figure in range(len(FIGURES))}
    worst_where = {kind: (0.0, "") for kind in KINDS}
    broken = []
    misses = []
    train_cycles = []
    for seed, log_path, rc in results:
        figures, cycles, settings, problem = judge(seed, log_path, rc)
        if problem:
            broken.append(f"run failed: seed {seed}, {problem}, {log_path}")
            continue
        train_cycles.append(cycles)
        row = f"{seed:<7} {cycles if cycles is not None else '?':>12}  {' '.join(settings or ('?',)):30}"
        for kind in KINDS:
            at_complete, worst, settled, where = figures[kind]
            for index, value in enumerate((at_complete, worst, settled)):
                values[(kind, index)].append(value)
            if worst > worst_where[kind][0]:
                worst_where[kind] = (worst, f"seed {seed} {where}")
            if worst > LIMIT:
                misses.append(f"miss: seed {seed}, {kind} {worst:.1f} taps at {where} "
                              f"({at_complete:.1f} at dfi_init_complete)")
            row += f"   {at_complete:8.1f} {worst:5.1f} {settled:4.1f}"
        lines.append(row)

    counted = len(results) - len(broken)
    lines.append("")
    for kind in KINDS:
        for index, figure in enumerate(FIGURES):
            data = values[(kind, index)]
            if data:
                lines.append(f"{kind} {figure}: worst {max(data):.1f} taps, runs per value {spread(data)}")
        if worst_where[kind][1]:
            lines.append(f"{kind} worst: {worst_where[kind][0]:.1f} taps, {worst_where[kind][1]}")
    if train_cycles:
        train_cycles.sort()
        lines.append(f"training time: {train_cycles[0]} to {train_cycles[-1]} DFI cycles over {len(train_cycles)} runs")
    lines.append(f"runs within {LIMIT:.0f} taps: {counted - len({m.split(',')[0] for m in misses})} of {counted} "
                 f"counted, {len(broken)} not counted")
    lines += misses + broken
    report = "\n".join(lines)
    with open(os.path.join(args.out, "drift_residual.txt"), "w", encoding="utf-8") as handle:
        handle.write(report + "\n")
    print(report)

    # A run whose figures cannot be read, or that failed on another check, fails the target
    if broken or misses or counted < args.runs:
        print("drift residual: FAILED")
        return 1
    print("drift residual: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
