#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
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
    vlt: bool = False
    randinit: bool = False
    macros: bool = False
    plusargs: list = field(default_factory=list)
    params: list = field(default_factory=list)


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
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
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
            test = TestLine(line_no, name, tb, int(seed_text))
            if test.seed > SEED_MAX:
                raise ListError(f"{where}: seed {test.seed} is above {SEED_MAX}")
            for flag in words[3:]:
                if flag == "xfail":
                    test.xfail = True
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
            # Verilator takes seed 0 as a request for a fresh random seed
            if test.vlt and test.seed == 0:
                raise ListError(f"{where}: a vlt line needs a seed above 0 to be repeatable")
            # The coverage runs build every vlt line without the SRAM model, so a macro
            # line runs under the simulator only
            if test.vlt and test.macros:
                raise ListError(f"{where}: a macros line cannot also be a vlt line")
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


def flow_make(target, variables, log_path, append, timeout):
    command = ["make", "--no-print-directory", "-f", "tools/flow.mk", target]
    command += [f"{key}={value}" for key, value in variables.items()]
    mode = "a" if append else "w"
    with open(log_path, mode, encoding="utf-8") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=make_env(),
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            log.write(f"\n# wall-clock limit of {timeout} s reached, run stopped\n")
            return None
    return result.returncode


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
    if run.test.xfail:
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
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one run in s")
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
            label = f"{test.name}.vlt"
            runs.append(Run(test, label, os.path.join(args.out, f"{label}_{test.seed}.log"), True))

    # Verilator models, one per testbench top and parameter set
    builds = {}
    for run in runs:
        if run.verilator:
            key = (run.test.tb, tuple(run.test.params))
            if key not in builds:
                tag = run.test.tb if not run.test.params else \
                    run.test.tb + "_" + re.sub(r"[^A-Za-z0-9]+", "_", "_".join(run.test.params))
                builds[key] = os.path.join(args.out, "vlt", tag)
    build_ok = {}
    lock = threading.Lock()

    def build(item):
        (tb, params), directory = item
        os.makedirs(directory, exist_ok=True)
        log = directory + ".build.log"
        if not os.path.isfile(f"{args.tb_dir}/{tb}.f"):
            with open(log, "w", encoding="utf-8") as handle:
                handle.write(f"# testbench file list {args.tb_dir}/{tb}.f does not exist\n")
            rc = 1
        else:
            rc = flow_make("vlt-build", {**common, "TB": tb, "VLT_DIR": directory,
                                         "PARAMS": " ".join(params)}, log, False, args.timeout)
        with lock:
            build_ok[(tb, params)] = (rc == 0, log)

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
        if run.verilator:
            key = (test.tb, tuple(test.params))
            ok, build_log = build_ok[key]
            if not ok:
                with open(run.log, "w", encoding="utf-8") as handle:
                    handle.write(f"# Verilator build failed, see {build_log}\n")
                run.status, run.reason = ("XFAIL" if test.xfail else "FAIL"), "Verilator build failed"
                return
            variables["VLT_DIR"] = builds[key]
            rc = flow_make("vlt-run", variables, run.log, False, args.timeout)
        else:
            rc = flow_make("sim-run", variables, run.log, False, args.timeout)
        judge(run, rc)

    # A Verilator run is queued only once its model is built, so no worker sits
    # waiting for a build while simulator runs are pending.
    vlt_runs = {key: [] for key in builds}
    for run in runs:
        if run.verilator:
            vlt_runs[(run.test.tb, tuple(run.test.params))].append(run)
    run_futures = []

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        def build_then_queue(key, directory):
            build((key, directory))
            for run in vlt_runs[key]:
                with lock:
                    run_futures.append(pool.submit(execute, run))

        build_futures = [pool.submit(build_then_queue, key, directory)
                         for key, directory in builds.items()]
        for run in runs:
            if not run.verilator:
                with lock:
                    run_futures.append(pool.submit(execute, run))
        for future in build_futures:
            future.result()
        with lock:
            pending = list(run_futures)
        for future in pending:
            future.result()

    passed = failed = xfailed = 0
    for run in runs:
        note = f" ({run.reason})" if run.reason and run.status in ("FAIL", "XFAIL") else ""
        print(f"{run.status:5} {run.label} seed {run.test.seed}  {run.log}{note}")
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
