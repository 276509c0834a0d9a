#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys
import threading
import time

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
    # of the list that uses one of those builds runs against it. A macro-build line
    # runs on the same build with the SRAM model, which is one more model.
    measured = {(test.tb, tuple(test.params)) for test in tests if test.vlt or all_builds}
    runs = [test for test in tests if (test.tb, tuple(test.params)) in measured]
    builds = {}
    for test in runs:
        key = run_tests.model_key(test)
        builds.setdefault(key, run_tests.model_tag(key))
    return builds, runs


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
    # the same points. A covergroup bin keeps it, because there it names the
    # coverpoint and bin and holds no instance.
    with open(source, encoding="latin-1") as handle:
        text = handle.read()
    if "C '" not in text:
        raise CoverageError(f"{source} holds no coverage point")
    lines = [line if "\x01t\x02covergroup" in line else HIER_KEY.sub("", line)
             for line in text.splitlines(keepends=True)]
    with open(target, "w", encoding="latin-1") as handle:
        handle.write("".join(lines))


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


# COVER POINTS
def cover_name(fields):
    """Name of a user point: a cover property by its label, a covergroup bin by
    covergroup, coverpoint and bin."""
    if fields["t"] == "covergroup":
        group = fields.get("page", "").split("/", 1)[-1]
        return f"{fields['f']}:{group}.{fields.get('h', fields.get('bin', fields['l']))}"
    return f"{fields['f']}:{fields.get('o') or fields['l']}"


def read_cover_waivers(path):
    waivers = {}
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            if ":" not in words[0]:
                raise CoverageError(f"{path}:{line_no}: expected '<file>:<cover name> <reason>'")
            if len(words) < 2 or len(words[1].split()) < 3:
                raise CoverageError(f"{path}:{line_no}: cover waiver without a reason")
            if words[0] in waivers:
                raise CoverageError(f"{path}:{line_no}: {words[0]} is waived twice")
            waivers[words[0]] = {"where": f"{path}:{line_no}", "reason": words[1]}
    return waivers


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
    parser.add_argument("--cover-waivers", default="dv/coverage/cover_waivers")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one build or run in s")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--models", default="build/vlt", help="folder of the Verilator models, shared with make test")
    parser.add_argument("--vlt-opts", default="--coverage-line --coverage-user dv/coverage/verilator.vlt",
                        help="Verilator options of every model build")
    parser.add_argument("--test-out", default="",
                        help="output folder of make test, whose vlt runs on the same models are taken as they are")
    parser.add_argument("--times", action="append", default=[],
                        help="run times of an earlier run, to start the longest runs first")
    parser.add_argument("--build-only", action="store_true",
                        help="build the models and stop, so that a later run finds them up to date")
    parser.add_argument("--all-builds", action="store_true",
                        help="also build the parameter sets that have no vlt line")
    args = parser.parse_args()

    try:
        for path in (args.tests, args.rtl_f, args.exclusions, args.cover_waivers):
            if not os.path.isfile(path):
                raise CoverageError(f"{path} does not exist")
        tests = run_tests.parse_list(args.tests)
        c_files = run_tests.read_c_files(args.c_list)
        exclusions = read_exclusions(args.exclusions)
        waivers = read_cover_waivers(args.cover_waivers)
        rtl = rtl_files(args.rtl_f)
    except (CoverageError, run_tests.ListError, OSError) as error:
        print(f"coverage: error: {error}", file=sys.stderr)
        return 2

    out = os.path.abspath(args.out)
    for folder in ("runs", "data"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
    builds, runs = select_runs(tests, args.all_builds)
    if not runs:
        print("coverage: error: no test line has a vlt build", file=sys.stderr)
        return 2
    common = {"RTL_F": args.rtl_f, "TB_DIR": args.tb_dir, "C_FILES": " ".join(c_files)}
    models = os.path.normpath(args.models)
    times = run_tests.read_times(args.times)
    recorded = {}
    lock = threading.Lock()

    # RUNS
    # Each model is built, or found up to date, in the folder that make test uses. A
    # vlt line whose test run passed on the current model is taken from that run.
    def reused(test, key):
        if not args.test_out or not test.vlt:
            return None
        label = f"{run_tests.test_label(test)}.vlt_{test.seed}"
        log = os.path.join(args.test_out, label + ".log")
        data = os.path.join(args.test_out, label + ".dat")
        model = os.path.join(models, builds[key], test.tb)
        if not (os.path.isfile(log) and os.path.isfile(data) and os.path.isfile(model)):
            return None
        if os.path.getmtime(data) < os.path.getmtime(model) or not passed(log, 0):
            return None
        return log, data

    def execute(test):
        key = run_tests.model_key(test)
        label = f"{builds[key]}.{test.name}_{test.seed}"
        earlier = reused(test, key)
        if earlier:
            log, data = earlier
            return test, label, True, log + " (make test run)", data, False
        log = os.path.join(out, "runs", label + ".log")
        data = os.path.join(out, "runs", label + ".dat")
        if os.path.exists(data):
            os.remove(data)
        start = time.monotonic()
        rc = run_tests.flow_make("vlt-run",
                                 {**common, "TB": test.tb, "NAME": test.name, "SEED": str(test.seed),
                                  "RANDINIT": "1" if test.randinit else "",
                                  "PLUSARGS": " ".join(test.plusargs + [f"+verilator+coverage+file+{data}"]),
                                  "VLT_DIR": os.path.join(models, builds[key])},
                                 log, False, args.timeout)
        with lock:
            recorded[(label, str(test.seed))] = time.monotonic() - start
        return test, label, passed(log, rc) and os.path.isfile(data), log, data, rc is None

    build_ok = {}
    results = []
    pool = run_tests.LongestFirst(args.jobs)

    def build_then_queue(key):
        ok, log = run_tests.build_model(key, os.path.join(models, builds[key]), common, args.vlt_opts,
                                        args.jobs, args.timeout)
        with lock:
            build_ok[key] = ok
            print(f"{'built' if ok else 'FAILED'} {builds[key]}  {log}", flush=True)
        if not ok or args.build_only:
            return
        for test in runs:
            if run_tests.model_key(test) == key:
                label = f"{builds[key]}.{test.name}_{test.seed}"

                def job(test=test):
                    result = execute(test)
                    with lock:
                        results.append(result)
                pool.submit(times.get((label, str(test.seed)), float("inf")), job)

    for key in builds:
        pool.submit(float("inf"), lambda key=key: build_then_queue(key))
    pool.join()
    run_tests.write_times(os.path.join(out, "run_times.txt"), recorded,
                          "wall time in s of each coverage run, written by dv/scripts/coverage.py")
    if not all(build_ok.values()):
        print("coverage: error: a coverage build failed", file=sys.stderr)
        return 1
    if args.build_only:
        print(f"coverage: {len(builds)} models built or up to date")
        return 0
    order = {id(test): index for index, test in enumerate(runs)}
    results.sort(key=lambda result: order[id(result[0])])

    # A testbench that instantiates no RTL (the model self-test) writes a data file without
    # points, so such a run counts by its pass rule only and is left out of the merge.
    # Every run must pass, vlt or not. A line flagged xfail, or xfail-vlt for a failure
    # under Verilator alone, is reported with the reason written above it and left out.
    merged_inputs = []
    failed_runs = []
    expected = []
    for test, label, ok, log, data, timed_out in results:
        # A run stopped at the wall-clock limit fails, expected failure or not
        known = run_tests.expected_failure(test, True) and not timed_out
        if ok and not has_points(data):
            status = "XPASS" if known else "PASS"
            print(f"note: {label} holds no coverage point and is left out of the merge")
        elif ok:
            status = "XPASS" if known else "PASS"
            merged_inputs.append(data)
        elif known:
            status = "XFAIL"
        else:
            status = "FAIL"
            failed_runs.append(label + (" (wall-clock limit reached)" if timed_out else ""))
        print(f"{status:5} {label}  {log}")
        if known:
            flag = "xfail" if test.xfail else "xfail-vlt"
            expected.append(f"expected failure ({flag}, {test.path}:{test.line_no}): {label} {status}, "
                            f"{test.reason or 'no reason given'}")
            print(f"      {expected[-1]}")
    print(f"coverage: {len(merged_inputs)} of {len(results)} runs merged, {len(failed_runs)} failed, "
          f"{len(expected)} flagged as expected failures")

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
    for (tb, _, _), tag in builds.items():
        read |= files_read(os.path.join(models, tag), tb)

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
    # Every cover property and covergroup bin is one point, summed over the runs and
    # instances. A point without a hit fails the target unless it is waived.
    covers = {}
    lines_of = {}
    for fields, count in points:
        if fields["t"] in ("user", "covergroup"):
            name = cover_name(fields)
            covers[name] = covers.get(name, 0) + count
            lines_of[name] = fields["l"]
    report.append("")
    report.append(f"cover point{'':59} hits")
    for name, count in sorted(covers.items()):
        report.append(f"{name:70} {count:10}")
    not_hit = [name for name, count in sorted(covers.items()) if count == 0]
    waived = [name for name in not_hit if name in waivers]
    unwaived = [name for name in not_hit if name not in waivers]
    report.append("")
    report.append(f"cover points: {len(covers) - len(not_hit)} of {len(covers)} hit, "
                  f"{len(waived)} not hit and waived, {len(unwaived)} not hit")
    for name in not_hit:
        note = f"waived ({waivers[name]['where']}): {waivers[name]['reason']}" if name in waivers else "not waived"
        report.append(f"not hit: {name} (line {lines_of[name]}), {note}")
    stale = [name for name in waivers if covers.get(name, 0) > 0 or name not in covers]
    for name in stale:
        why = "was hit" if name in covers else "names no cover point"
        report.append(f"error: cover waiver {waivers[name]['where']} for {name} {why}")

    unused = [entry for entry in exclusions if not entry["used"]]
    for entry in unused:
        report.append(f"error: exclusion {entry['where']} matches no coverage point")
    report.append("")
    report.append(f"runs: {len(merged_inputs)} of {len(results)} merged, {len(failed_runs)} failed, "
                  f"{len(expected)} flagged as expected failures")
    report += [f"failed under Verilator: {label}" for label in failed_runs]
    report += expected
    report.append(f"annotated sources in {os.path.join(args.out, 'annotated')}, "
                  f"uncovered points in {os.path.join(args.out, 'uncovered.txt')}")

    with open(os.path.join(out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(uncovered) + "\n")
    with open(os.path.join(out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    failures = []
    if failed_runs:
        failures.append(f"{len(failed_runs)} runs failed under Verilator and are not merged, "
                        "so the figures above leave them out")
    if line_total is None or branch_total is None:
        failures.append("no line or branch point of the RTL was found in the merged data")
    else:
        if line_total < args.min_line:
            failures.append(f"line coverage {line_total:.2f}% is below {args.min_line}%")
        if branch_total < args.min_branch:
            failures.append(f"branch coverage {branch_total:.2f}% is below {args.min_branch}%")
    if not covers:
        failures.append("no cover point was found in the merged data")
    failures += [f"cover point {name} was never hit and is not waived" for name in unwaived]
    if stale:
        failures.append("a cover waiver names a point that was hit or does not exist")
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
