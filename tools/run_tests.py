#!/usr/bin/env python3

import argparse
import fcntl
import heapq
import os
import re
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field

NAME_RE = re.compile(r"^[A-Za-z0-9_][A-Za-z0-9_.-]*$")
TB_RE = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
PLUSARG_RE = re.compile(r"^\+[A-Za-z_][A-Za-z0-9_]*(=\S*)?$")
PARAM_RE = re.compile(r"^-G([A-Za-z_][A-Za-z0-9_]*=\S+)$")
SEED_MAX = 2**31 - 1


@dataclass
class TestLine:
    line_no: int
    name: str
    tb: str
    seed: int
    xfail: bool = False
    xfail_vlt: bool = False
    vlt: bool = False
    randinit: bool = False
    macros: bool = False
    plusargs: list = field(default_factory=list)
    params: list = field(default_factory=list)
    path: str = ""
    reason: str = ""  # comment block directly above the line


@dataclass
class Run:
    test: TestLine
    label: str  # name printed in the summary
    log: str
    verilator: bool
    status: str = "FAIL"
    reason: str = ""


class ListError(Exception):
    pass


def test_label(test):
    """Name of a line in the summary; a macro-build run carries a suffix."""
    return f"{test.name}.macros" if test.macros else test.name


def parse_list(path, seen=None):
    tests = []
    if seen is None:
        seen = set()
    comment = []
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.strip()
            if text.startswith("#"):
                comment.append(text.lstrip("#").strip())
                continue
            above = " ".join(word for word in comment if word)
            comment = []
            if not text:
                continue
            words = text.split()
            where = f"{path}:{line_no}"
            # "include <list>" reads another list, named from the repository root
            if words[0] == "include":
                if len(words) != 2:
                    raise ListError(f"{where}: expected 'include <list>'")
                if not os.path.isfile(words[1]):
                    raise ListError(f"{where}: included list {words[1]} does not exist")
                tests.extend(parse_list(words[1], seen))
                continue
            if len(words) < 3:
                raise ListError(f"{where}: expected '<test-name> <tb-top> <seed> [flags]'")
            name, tb, seed_text = words[:3]
            if not NAME_RE.match(name):
                raise ListError(f"{where}: bad test name '{name}'")
            if not TB_RE.match(tb):
                raise ListError(f"{where}: bad testbench top '{tb}'")
            if not re.fullmatch(r"[0-9]+", seed_text):
                raise ListError(f"{where}: seed '{seed_text}' is not a decimal number")
            test = TestLine(line_no, name, tb, int(seed_text), path=path, reason=above)
            if test.seed > SEED_MAX:
                raise ListError(f"{where}: seed {test.seed} is above {SEED_MAX}")
            for flag in words[3:]:
                if flag == "xfail":
                    test.xfail = True
                elif flag == "xfail-vlt":
                    test.xfail_vlt = True
                elif flag == "vlt":
                    test.vlt = True
                elif flag == "randinit":
                    test.randinit = True
                elif flag == "macros":
                    test.macros = True
                elif PLUSARG_RE.match(flag):
                    test.plusargs.append(flag)
                elif PARAM_RE.match(flag):
                    test.params.append(PARAM_RE.match(flag).group(1))
                else:
                    raise ListError(f"{where}: unknown flag '{flag}'")
            # An expected failure under Verilator alone carries its reason in the comment
            # directly above the line, so that the summaries can print it
            if test.xfail_vlt and test.xfail:
                raise ListError(f"{where}: xfail already covers the Verilator run, drop xfail-vlt")
            if test.xfail_vlt and not test.reason:
                raise ListError(f"{where}: an xfail-vlt line needs its reason in a comment directly above it")
            # Verilator takes seed 0 as a request for a fresh random seed
            if test.vlt and test.seed == 0:
                raise ListError(f"{where}: a vlt line needs a seed above 0 to be repeatable")
            key = (test_label(test), test.seed)
            if key in seen:
                raise ListError(f"{where}: '{key[0]}' with seed {test.seed} is listed twice")
            seen.add(key)
            tests.append(test)
    return tests


def read_c_files(path):
    if not os.path.exists(path):
        return []
    files = []
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            if not os.path.isfile(text):
                raise ListError(f"{path}:{line_no}: C file '{text}' does not exist")
            files.append(text)
    return files


def make_env():
    # The runner is started by make, whose job-server settings must not reach the
    # single-run calls.
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def flow_make(target, variables, log_path, append, timeout, makefile="tools/flow.mk"):
    command = ["make", "--no-print-directory", "-f", makefile, target]
    command += [f"{key}={value}" for key, value in variables.items()]
    mode = "a" if append else "w"
    with open(log_path, mode, encoding="utf-8") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        # The whole process group is stopped at the limit, because the compilers
        # started by make would otherwise run on.
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=make_env(),
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\n# wall-clock limit of {timeout} s reached, run stopped\n")
            return None


# VERILATOR MODELS
# One model per testbench top, parameter set and RAM build, kept in a folder that the
# test and coverage targets share.
def model_key(test):
    return (test.tb, tuple(test.params), test.macros)


def model_tag(key):
    tb, params, macros = key
    tag = tb if not params else tb + "_" + re.sub(r"[^A-Za-z0-9]+", "_", "_".join(params))
    return tag + "_macros" if macros else tag


def build_model(key, directory, common, vlt_opts, jobs, timeout):
    """Build or bring up to date one model; returns (ok, log)."""
    tb, params, macros = key
    os.makedirs(directory, exist_ok=True)
    log = directory + ".build.log"
    if not os.path.isfile(f"{common['TB_DIR']}/{tb}.f"):
        with open(log, "w", encoding="utf-8") as handle:
            handle.write(f"# testbench file list {common['TB_DIR']}/{tb}.f does not exist\n")
        return False, log
    # Two targets may build the same model at once, so the second waits for the first
    # and then finds every file up to date.
    with open(directory + ".lock", "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        start = time.monotonic()
        rc = flow_make("vlt-build", {**common, "TB": tb, "VLT_DIR": directory,
                                     "PARAMS": " ".join(params), "MACROS": "1" if macros else "",
                                     "VLT_USER_OPTS": vlt_opts, "VLT_BUILD_JOBS": str(jobs)},
                       log, False, timeout)
        with open(log, "a", encoding="utf-8") as handle:
            handle.write(f"# build ended with exit code {rc} after {time.monotonic() - start:.0f} s\n")
    return rc == 0, log


# RUN ORDER
# Runs start longest first, from the times of an earlier run, so that no long run is
# left to start last. A run with no recorded time starts before every timed run.
def read_times(paths):
    times = {}
    for path in paths:
        if not path or not os.path.isfile(path):
            continue
        with open(path, encoding="utf-8") as handle:
            for raw in handle:
                words = raw.split()
                if len(words) == 3 and not raw.startswith("#"):
                    try:
                        times[(words[0], words[1])] = float(words[2])
                    except ValueError:
                        continue
    return times


def write_times(path, times, note):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"# {note}\n")
        for (label, seed), seconds in sorted(times.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"{label} {seed} {seconds:.1f}\n")


class LongestFirst:
    """A pool of workers that always takes the queued job with the longest estimate."""

    def __init__(self, workers):
        self.heap = []
        self.count = 0
        self.pending = 0
        self.cond = threading.Condition()
        self.errors = []
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(max(1, workers))]
        for thread in self.threads:
            thread.start()

    def submit(self, estimate, job):
        with self.cond:
            heapq.heappush(self.heap, (-estimate, self.count, job))
            self.count += 1
            self.pending += 1
            self.cond.notify()

    def work(self):
        while True:
            with self.cond:
                while not self.heap:
                    self.cond.wait()
                _, _, job = heapq.heappop(self.heap)
            if job is None:
                return
            try:
                job()
            except Exception as error:  # noqa: BLE001  reported after the pool ends
                with self.cond:
                    self.errors.append(error)
            with self.cond:
                self.pending -= 1
                self.cond.notify_all()

    def join(self):
        with self.cond:
            while self.pending:
                self.cond.wait()
            for _ in self.threads:
                heapq.heappush(self.heap, (float("inf"), self.count, None))
                self.count += 1
            self.cond.notify_all()
        for thread in self.threads:
            thread.join()
        if self.errors:
            raise self.errors[0]


def expected_failure(test, verilator):
    """A line flagged xfail, or xfail-vlt for a run under Verilator, is known to fail."""
    return test.xfail or (verilator and test.xfail_vlt)


def judge(run, rc):
    if rc is None:
        run.status, run.reason = "FAIL", "wall-clock limit reached"
        return
    with open(run.log, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    passed_line = any(line.strip() == "TEST PASSED" for line in lines)
    failed_line = any("TEST FAILED" in line for line in lines)
    if rc != 0:
        ok, reason = False, f"exit code {rc}"
    elif failed_line:
        ok, reason = False, "TEST FAILED printed"
    elif not passed_line:
        ok, reason = False, "no TEST PASSED line"
    else:
        ok, reason = True, ""
    if expected_failure(run.test, run.verilator):
        run.status = "XPASS" if ok else "XFAIL"
    else:
        run.status = "PASS" if ok else "FAIL"
    run.reason = reason


def main():
    parser = argparse.ArgumentParser(description="Run the test list through tools/flow.mk.")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--c-list", default="dv/model/model.f")
    parser.add_argument("--rtl-f", default="rtl/mrw.f")
    parser.add_argument("--tb-dir", default="dv", help="folder of the <tb-top>.f lists")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one run in s")
    parser.add_argument("--models", default="build/vlt", help="folder of the Verilator models")
    parser.add_argument("--vlt-opts", default="", help="Verilator options added to every model build")
    parser.add_argument("--times", action="append", default=[],
                        help="run times of an earlier run, to start the longest runs first")
    args = parser.parse_args()

    try:
        if not os.path.isfile(args.tests):
            raise ListError(f"test list {args.tests} does not exist")
        if not os.path.isfile(args.rtl_f):
            raise ListError(f"file list {args.rtl_f} does not exist")
        tests = parse_list(args.tests)
        c_files = read_c_files(args.c_list)
    except (ListError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        print("test: 0 passed, 0 failed")
        return 2
    if not tests:
        print(f"error: {args.tests} has no runnable line", file=sys.stderr)
        print("test: 0 passed, 0 failed")
        return 2

    os.makedirs(args.out, exist_ok=True)
    common = {"RTL_F": args.rtl_f, "TB_DIR": args.tb_dir, "C_FILES": " ".join(c_files)}

    runs = []
    for test in tests:
        label = test_label(test)
        runs.append(Run(test, label, os.path.join(args.out, f"{label}_{test.seed}.log"), False))
        if test.vlt:
            label = f"{label}.vlt"
            runs.append(Run(test, label, os.path.join(args.out, f"{label}_{test.seed}.log"), True))

    # Verilator models, one per testbench top, parameter set and RAM build
    builds = {}
    for run in runs:
        if run.verilator:
            key = model_key(run.test)
            builds.setdefault(key, os.path.join(os.path.normpath(args.models), model_tag(key)))
    build_ok = {}
    times = read_times(args.times)
    recorded = {}
    lock = threading.Lock()

    def execute(run):
        test = run.test
        variables = {**common, "TB": test.tb, "NAME": test.name, "SEED": str(test.seed),
                     "RANDINIT": "1" if test.randinit else "", "MACROS": "1" if test.macros else "",
                     "PLUSARGS": " ".join(test.plusargs),
                     "PARAMS": " ".join(test.params)}
        tb_list = f"{args.tb_dir}/{test.tb}.f"
        if not os.path.isfile(tb_list):
            with open(run.log, "w", encoding="utf-8") as handle:
                handle.write(f"# testbench file list {tb_list} does not exist\n")
            run.status, run.reason = ("XFAIL" if test.xfail else "FAIL"), f"{tb_list} missing"
            return
        start = time.monotonic()
        if run.verilator:
            key = model_key(test)
            ok, build_log = build_ok[key]
            if not ok:
                with open(run.log, "w", encoding="utf-8") as handle:
                    handle.write(f"# Verilator build failed, see {build_log}\n")
                run.status, run.reason = ("XFAIL" if test.xfail else "FAIL"), "Verilator build failed"
                return
            # A model built with coverage writes its counts here, where the coverage
            # target can take them instead of running the line again
            data = os.path.splitext(run.log)[0] + ".dat"
            if os.path.exists(data):
                os.remove(data)
            variables["VLT_DIR"] = builds[key]
            variables["PLUSARGS"] = " ".join(test.plusargs + [f"+verilator+coverage+file+{data}"])
            rc = flow_make("vlt-run", variables, run.log, False, args.timeout)
        else:
            rc = flow_make("sim-run", variables, run.log, False, args.timeout)
        judge(run, rc)
        with lock:
            recorded[(run.label, str(test.seed))] = time.monotonic() - start

    # With no recorded time a Verilator run goes ahead of a simulator run, because the
    # Verilator runs were the long ones.
    def estimate(run):
        return times.get((run.label, str(run.test.seed)), float("inf") if run.verilator else 1e9)

    # A Verilator run is queued only once its model is built, so no worker sits
    # waiting for a build while simulator runs are pending. Builds go first, since
    # every Verilator run waits for one.
    vlt_runs = {key: [] for key in builds}
    for run in runs:
        if run.verilator:
            vlt_runs[model_key(run.test)].append(run)
    pool = LongestFirst(args.jobs)

    def build_then_queue(key):
        ok, log = build_model(key, builds[key], common, args.vlt_opts, args.jobs, args.timeout)
        with lock:
            build_ok[key] = (ok, log)
        for run in vlt_runs[key]:
            pool.submit(estimate(run), lambda run=run: execute(run))

    for key in builds:
        pool.submit(float("inf"), lambda key=key: build_then_queue(key))
    for run in runs:
        if not run.verilator:
            pool.submit(estimate(run), lambda run=run: execute(run))
    pool.join()
    write_times(os.path.join(args.out, "run_times.txt"), recorded,
                f"wall time in s of each run of {args.tests}, written by tools/run_tests.py")

    for key, directory in builds.items():
        ok, log = build_ok.get(key, (False, directory + ".build.log"))
        print(f"{'built' if ok else 'FAILED'} model {model_tag(key)}  {log}")
    passed = failed = xfailed = 0
    for run in runs:
        note = f" ({run.reason})" if run.reason and run.status in ("FAIL", "XFAIL") else ""
        print(f"{run.status:5} {run.label} seed {run.test.seed}  {run.log}{note}")
        if run.status in ("XFAIL", "XPASS"):
            print(f"      expected to fail ({run.test.path}:{run.test.line_no}): {run.test.reason or 'no reason given'}")
        if run.status in ("PASS", "XPASS"):
            passed += 1
        elif run.status == "XFAIL":
            xfailed += 1
        else:
            failed += 1
    print(f"xfail: {xfailed} known failing")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
