#!/usr/bin/env python3

import argparse
import os
import re
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tools"))
import run_tests  # noqa: E402  test list parser and pass rule shared with make test

HIER_KEY = re.compile("\x01h\x02[^\x01']*")
RANGE_RE = re.compile(r"^(?P<path>[^\s:@]+)(:((?P<first>[0-9]+)(-(?P<last>[0-9]+))?|(?P<function>[A-Za-z_][A-Za-z0-9_]*)))?"
                      r"(@(?P<kind>line|branch))?$")


class CoverageError(Exception):
    pass


# TEST SELECTION
def select_runs(tests, all_builds):
    # Every testbench and parameter set with a vlt line is built once, and every line
    # of the list that uses one of those builds runs against it.
    builds = {}
    for test in tests:
        if test.vlt or all_builds:
            key = (test.tb, tuple(test.params))
            if key not in builds:
                tag = test.tb if not test.params else \
                    test.tb + "_" + re.sub(r"[^A-Za-z0-9]+", "_", "_".join(test.params))
                builds[key] = tag
    runs = [test for test in tests if (test.tb, tuple(test.params)) in builds]
    return builds, runs


def flow_make(makefile, target, variables, log_path, timeout):
    command = ["make", "--no-print-directory", "-f", makefile, target]
    command += [f"{key}={value}" for key, value in variables.items()]
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        # The whole process group is stopped at the limit, because the compilers
        # started by make would otherwise run on.
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=run_tests.make_env(),
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\n# wall-clock limit of {timeout} s reached, run stopped\n")
            return None


def passed(log_path, rc):
    if rc is None or rc != 0:
        return False
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    return any(line.strip() == "TEST PASSED" for line in lines) and \
        not any("TEST FAILED" in line for line in lines)


# DATA FILES
def strip_hierarchy(source, target):
    # Points of one source line carry the instance path of the build they came from.
    # The path is dropped so that the unit testbenches and the top level merge onto
    # the same points.
    with open(source, encoding="latin-1") as handle:
        text = handle.read()
    if "C '" not in text:
        raise CoverageError(f"{source} holds no coverage point")
    with open(target, "w", encoding="latin-1") as handle:
        handle.write(HIER_KEY.sub("", text))


def has_points(path):
    with open(path, encoding="latin-1") as handle:
        return "C '" in handle.read()


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line_no, raw in enumerate(handle, start=1):
            if raw.startswith("#") or not raw.strip():
                continue
            match = re.fullmatch(r"C '(.*)' ([0-9]+)\n?", raw)
            if not match:
                raise CoverageError(f"{path}:{line_no}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise CoverageError(f"{path}:{line_no}: point without '{key}'")
            points.append((fields, int(match.group(2))))
    return points


def read_info(path):
    # Per file, the hit count of every line (DA) and of every branch (BRDA), in the
    # order the tool wrote them.
    files = {}
    current = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.strip()
            where = f"{path}:{line_no}"
            if text.startswith("SF:"):
                current = files.setdefault(os.path.normpath(text[3:]), {"lines": {}, "branches": []})
            elif text == "end_of_record":
                current = None
            elif text.startswith("DA:"):
                match = re.fullmatch(r"DA:([0-9]+),([0-9]+)", text)
                if not match or current is None:
                    raise CoverageError(f"{where}: line record not understood: {text}")
                number, count = int(match.group(1)), int(match.group(2))
                current["lines"][number] = max(count, current["lines"].get(number, 0))
            elif text.startswith("BRDA:"):
                match = re.fullmatch(r"BRDA:([0-9]+),([0-9]+),([^,]*),([0-9]+|-)", text)
                if not match or current is None:
                    raise CoverageError(f"{where}: branch record not understood: {text}")
                count = 0 if match.group(4) == "-" else int(match.group(4))
                current["branches"].append((int(match.group(1)), match.group(3), count))
            elif text.startswith(("TN:", "BRF:", "BRH:", "LF:", "LH:", "FN", "FNF", "FNH")) or not text:
                continue
            else:
                raise CoverageError(f"{where}: record not understood: {text}")
    return files


# EXCLUSIONS
def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            match = RANGE_RE.match(words[0])
            if not match:
                raise CoverageError(f"{path}:{line_no}: expected '<file>[:<first>[-<last>]|:<function>][@line|@branch] <reason>'")
            if len(words) < 2 or len(words[1].split()) < 3:
                raise CoverageError(f"{path}:{line_no}: exclusion without a reason")
            first = int(match.group("first")) if match.group("first") else None
            last = int(match.group("last")) if match.group("last") else first
            if match.group("function"):
                first, last = function_lines(match.group("path"), match.group("function"),
                                             f"{path}:{line_no}")
            if first is not None and last < first:
                raise CoverageError(f"{path}:{line_no}: line range runs backwards")
            entries.append({"where": f"{path}:{line_no}", "path": os.path.normpath(match.group("path")),
                            "first": first, "last": last, "kind": match.group("kind"),
                            "reason": words[1], "used": False})
    return entries


def function_lines(source, name, where):
    # First and last line of a function, so that an exclusion follows it when the
    # file is edited
    if not os.path.isfile(source):
        raise CoverageError(f"{where}: {source} does not exist")
    first = None
    with open(source, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            if first is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
                first = number
            elif first is not None and re.search(r"\bendfunction\b", text):
                return first, number
    raise CoverageError(f"{where}: no function {name} in {source}")


def excluded(entries, path, line, kind):
    hit = False
    for entry in entries:
        if entry["path"] != path or entry["kind"] not in (None, kind):
            continue
        if entry["first"] is None or entry["first"] <= line <= entry["last"]:
            entry["used"] = True
            hit = True
    return hit


# RTL FILES
def files_read(model_dir, tb):
    # Source files Verilator read for one model, from the list it keeps for make
    names = set()
    path = os.path.join(model_dir, f"V{tb}__verFiles.dat")
    if not os.path.isfile(path):
        return names
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = re.match(r'^S\s.*"([^"]+)"\s*$', raw)
            if match:
                names.add(os.path.normpath(match.group(1)))
    return names


def rtl_files(rtl_f):
    files = []
    with open(rtl_f, encoding="utf-8") as handle:
        for raw in handle:
            text = raw.strip()
            if not text or text.startswith(("#", "+", "-")):
                continue
            files.append(os.path.normpath(text))
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else None


def fmt(value):
    return "   n/a" if value is None else f"{value:6.2f}"


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL under Verilator.")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--c-list", default="dv/model/model.f")
    parser.add_argument("--rtl-f", default="rtl/mrw.f")
    parser.add_argument("--tb-dir", default="dv")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--makefile", default="Makefile", help="makefile holding vlt-cov-build and vlt-run")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one build or run in s")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--reuse-builds", action="store_true",
                        help="run against a model left in the output folder instead of building it again")
    parser.add_argument("--leave-out", action="append", default=[],
                        help="a test list whose lines are not run for coverage")
    parser.add_argument("--all-builds", action="store_true",
                        help="also build the parameter sets that have no vlt line")
    args = parser.parse_args()

    try:
        for path in (args.tests, args.rtl_f, args.exclusions, args.makefile):
            if not os.path.isfile(path):
                raise CoverageError(f"{path} does not exist")
        tests = run_tests.parse_list(args.tests)
        for path in args.leave_out:
            if not os.path.isfile(path):
                raise CoverageError(f"{path} does not exist")
            left_out = {(test.name, test.seed) for test in run_tests.parse_list(path)}
            tests = [test for test in tests if (test.name, test.seed) not in left_out]
        c_files = run_tests.read_c_files(args.c_list)
        exclusions = read_exclusions(args.exclusions)
        rtl = rtl_files(args.rtl_f)
    except (CoverageError, run_tests.ListError, OSError) as error:
        print(f"coverage: error: {error}", file=sys.stderr)
        return 2

    out = os.path.abspath(args.out)
    for folder in ("vlt", "runs", "data"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
    builds, runs = select_runs(tests, args.all_builds)
    if not runs:
        print("coverage: error: no test line has a vlt build", file=sys.stderr)
        return 2
    common = {"RTL_F": args.rtl_f, "TB_DIR": args.tb_dir, "C_FILES": " ".join(c_files)}

    # BUILD, ONE MODEL PER TESTBENCH AND PARAMETER SET
    # The top-level build is the long one, so every build may use every job.
    build_jobs = max(1, args.jobs)

    def build(item):
        (tb, params), tag = item
        log = os.path.join(out, "vlt", tag + ".build.log")
        if args.reuse_builds and os.path.isfile(os.path.join(out, "vlt", tag, tb)):
            return (tb, params), True, log + " (model reused)"
        rc = flow_make(args.makefile, "vlt-cov-build",
                       {**common, "TB": tb, "PARAMS": " ".join(params),
                        "VLT_DIR": os.path.join(out, "vlt", tag), "VLT_BUILD_JOBS": str(build_jobs)},
                       log, args.timeout)
        return (tb, params), rc == 0, log

    with ThreadPoolExecutor(max_workers=max(1, len(builds))) as pool:
        build_ok = {}
        for key, ok, log in pool.map(build, builds.items()):
            build_ok[key] = ok
            print(f"{'built' if ok else 'FAILED'} {builds[key]}  {log}")
    if not all(build_ok.values()):
        print("coverage: error: a coverage build failed", file=sys.stderr)
        return 1

    # RUNS
    def execute(test):
        key = (test.tb, tuple(test.params))
        label = f"{builds[key]}.{test.name}_{test.seed}"
        log = os.path.join(out, "runs", label + ".log")
        data = os.path.join(out, "runs", label + ".dat")
        if os.path.exists(data):
            os.remove(data)
        rc = flow_make(args.makefile, "vlt-run",
                       {**common, "TB": test.tb, "NAME": test.name, "SEED": str(test.seed),
                        "RANDINIT": "1" if test.randinit else "",
                        "PLUSARGS": " ".join(test.plusargs + [f"+verilator+coverage+file+{data}"]),
                        "VLT_DIR": os.path.join(out, "vlt", builds[key])},
                       log, args.timeout)
        return test, label, passed(log, rc) and os.path.isfile(data), log, data

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(execute, runs))

    # A testbench that instantiates no RTL (the model self-test) writes a data file without
    # points, so such a run counts by its pass rule only and is left out of the merge.
    merged_inputs = []
    missing = 0
    for test, label, ok, log, data in results:
        if ok and not has_points(data):
            status = "PASS"
            print(f"note: {label} holds no coverage point and is left out of the merge")
        elif ok:
            status = "PASS"
            merged_inputs.append(data)
        elif test.xfail:
            status = "XFAIL"
        elif test.vlt:
            status = "FAIL"
            missing += 1
        else:
            status = "SKIP"
        print(f"{status:5} {label}  {log}")
    print(f"coverage: {len(merged_inputs)} of {len(results)} runs merged; FAIL is a vlt line that failed, "
          "SKIP a line without vlt that failed under Verilator and is left out")
    if missing:
        print(f"coverage: error: {missing} vlt runs failed, the data set is incomplete", file=sys.stderr)
        return 1

    # MERGE AND ANNOTATE
    try:
        normalized = []
        for data in merged_inputs:
            target = os.path.join(out, "data", os.path.basename(data))
            strip_hierarchy(data, target)
            normalized.append(target)
        merged = os.path.join(out, "merged.dat")
        info = os.path.join(out, "merged.info")
        annotated = os.path.join(out, "annotated")
        for command in (["verilator_coverage", "--write", merged] + normalized,
                        ["verilator_coverage", "--write-info", info, merged],
                        ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged]):
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, check=False)
            if result.returncode != 0:
                raise CoverageError(f"{' '.join(command[:2])} exited with {result.returncode}:\n{result.stdout}")
        files = read_info(info)
        points = read_points(merged)
    except (CoverageError, OSError) as error:
        print(f"coverage: error: {error}", file=sys.stderr)
        return 1

    read = set()
    for (tb, _), tag in builds.items():
        read |= files_read(os.path.join(out, "vlt", tag), tb)

    # FIGURES PER MODULE
    rows = []
    uncovered = []
    totals = [0, 0, 0, 0]
    for path in rtl:
        record = files.get(path)
        counts = [0, 0, 0, 0]  # lines hit, lines, branches hit, branches
        if record is not None:
            for number, count in sorted(record["lines"].items()):
                if excluded(exclusions, path, number, "line"):
                    continue
                counts[1] += 1
                counts[0] += count > 0
                if count == 0:
                    uncovered.append(f"{path}:{number} line")
            for number, name, count in record["branches"]:
                if excluded(exclusions, path, number, "branch"):
                    continue
                counts[3] += 1
                counts[2] += count > 0
                if count == 0:
                    uncovered.append(f"{path}:{number} branch {name}")
        elif excluded(exclusions, path, 0, None):
            pass
        for index in range(4):
            totals[index] += counts[index]
        rows.append((os.path.splitext(os.path.basename(path))[0], counts, record is not None, path in read))

    report = ["module                 lines hit/total      %   branches hit/total      %"]
    unmeasured = []
    for name, counts, seen, in_model in rows:
        if not seen and in_model:
            report.append(f"{name:22} read by the build, no line or branch point")
            continue
        if not seen:
            report.append(f"{name:22} in no coverage model")
            unmeasured.append(name)
            continue
        if counts[1] == 0 and counts[3] == 0:
            report.append(f"{name:22} every point excluded")
            continue
        report.append(f"{name:22} {counts[0]:9}/{counts[1]:<6} {fmt(percent(counts[0], counts[1]))}"
                      f"   {counts[2]:12}/{counts[3]:<6} {fmt(percent(counts[2], counts[3]))}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f"{'total':22} {totals[0]:9}/{totals[1]:<6} {fmt(line_total)}"
                  f"   {totals[2]:12}/{totals[3]:<6} {fmt(branch_total)}")

    # COVER POINTS OF THE CHECKERS
    covers = {}
    for fields, count in points:
        if fields["t"] == "user":
            name = f"{fields['f']}:{fields['l']} {fields.get('o', '')}".strip()
            covers[name] = covers.get(name, 0) + count
    report.append("")
    report.append("cover point                                            hits")
    for name, count in sorted(covers.items()):
        report.append(f"{name:50} {count:10}")

    unused = [entry for entry in exclusions if not entry["used"]]
    for entry in unused:
        report.append(f"error: exclusion {entry['where']} matches no coverage point")
    report.append(f"annotated sources in {os.path.join(args.out, 'annotated')}, "
                  f"uncovered points in {os.path.join(args.out, 'uncovered.txt')}")

    with open(os.path.join(out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(uncovered) + "\n")
    with open(os.path.join(out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    failures = []
    if line_total is None or branch_total is None:
        failures.append("no line or branch point of the RTL was found in the merged data")
    else:
        if line_total < args.min_line:
            failures.append(f"line coverage {line_total:.2f}% is below {args.min_line}%")
        if branch_total < args.min_branch:
            failures.append(f"branch coverage {branch_total:.2f}% is below {args.min_branch}%")
    if not covers:
        failures.append("no cover point was found in the merged data")
    failures += [f"cover point {name} was never hit" for name, count in covers.items() if count == 0]
    if unused:
        failures.append("an exclusion matches nothing")
    failures += [f"{name} is in no coverage model" for name in unmeasured]
    for failure in failures:
        print(f"coverage: FAILED, {failure}")
    if not failures:
        print(f"coverage: passed, lines {line_total:.2f}%, branches {branch_total:.2f}%")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
