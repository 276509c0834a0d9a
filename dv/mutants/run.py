#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "draw", "file", "line", "class", "operator", "old", "new", "tests", "status"]
SUMMARY_RE = re.compile(r"^(PASS|FAIL|XFAIL|XPASS)\s+(\S+) seed (\d+)\s+(\S+)(?: \((.*)\))?$")
REPORT_RE = re.compile(r"^\s*%?(error|fatal)\b", re.IGNORECASE)
LOCATION_RE = re.compile(r"\.s?vh?:\d+")
HEADER = ["# Results of dv/mutants/run.py over the deliberate test bugs of dv/mutants/mutants.tsv,",
          "# each run on a copy of rtl/. Generated, do not edit."]


class RunError(Exception):
    pass


def read_table(path):
    rows, header = [], None
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            text = raw.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if header is None:
                if fields != COLUMNS:
                    raise RunError(f"{path}:{line_no}: header is not {' '.join(COLUMNS)}")
                header = fields
                continue
            if len(fields) != len(COLUMNS):
                raise RunError(f"{path}:{line_no}: {len(fields)} fields, {len(COLUMNS)} expected")
            rows.append(dict(zip(COLUMNS, fields)))
    if header is None:
        raise RunError(f"{path}: no header line")
    return rows


def find_line(lines, old, recorded):
    """Index of the line holding the old text, nearest to the recorded number."""
    hits = [index for index, line in enumerate(lines) if line.strip() == old]
    if not hits:
        return None
    return min(hits, key=lambda index: (abs(index + 1 - recorded), index))


# A row whose old text stands more than once in its file is applied where the recorded
# line is nearest, so its line must be kept on the intended statement when lines move.
def locate_rows(rows):
    """Print where each row applies in the work tree; 1 when some old text is missing."""
    missing = 0
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        lines = []
        if os.path.isfile(path):
            with open(path, encoding="utf-8") as handle:
                lines = handle.read().split("\n")
        index = find_line(lines, row["old"], int(row["line"]))
        if index is None:
            words = " ".join(row["old"].split())
            near = [str(number + 1) for number, line in enumerate(lines)
                    if " ".join(line.split()) == words]
            note = f", the same words with other spacing at {', '.join(near)}" if near else ""
            print(f"{row['id']:4} {row['file']}:{row['line']}  old text not found{note}")
            missing += 1
            continue
        others = [str(number + 1) for number, line in enumerate(lines)
                  if line.strip() == row["old"] and number != index]
        moved = "" if index + 1 == int(row["line"]) else f" (recorded {row['line']})"
        also = f", also at {', '.join(others)}" if others else ""
        print(f"{row['id']:4} {row['file']}:{index + 1}{moved}{also}")
    return 1 if missing else 0


# testbench file lists and C files, replaced when a revision is exported
SETUP = {"tb_dir": "dv", "c_list": "dv/model/model.f"}


def rebase(entry, folder, new_prefix):
    return re.sub(r"(^|\+incdir\+|\s)" + folder + "/", r"\1" + new_prefix + "/", entry)


def copy_rtl(source, copy_dir):
    """Copy of an rtl/ tree under copy_dir, with a file list pointing at it."""
    if os.path.exists(copy_dir):
        shutil.rmtree(copy_dir)
    shutil.copytree(source, os.path.join(copy_dir, "rtl"))
    with open(os.path.join(copy_dir, "rtl", "mrw.f"), encoding="utf-8") as handle:
        entries = handle.read().split("\n")
    prefix = os.path.relpath(os.path.join(copy_dir, "rtl"), ROOT)
    dropped = []
    with open(os.path.join(copy_dir, "mrw.f"), "w", encoding="utf-8") as handle:
        for entry in entries:
            text = entry.strip()
            if text.startswith("rtl/") and not os.path.isfile(os.path.join(copy_dir, text)):
                dropped.append(text)
                continue
            handle.write(rebase(entry, "rtl", prefix) + "\n")
    return dropped


def export_revision(rev, folder):
    """rtl/ and dv/ of a git revision, with testbench file lists pointing at them."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    archive = subprocess.run(["git", "-C", ROOT, "archive", "--format=tar", rev, "rtl", "dv"],
                             capture_output=True, check=False)
    if archive.returncode != 0:
        raise RunError(f"git archive {rev} failed: {archive.stderr.decode().strip()}")
    subprocess.run(["tar", "-x", "-C", folder], input=archive.stdout, check=True)
    prefix = os.path.relpath(os.path.join(folder, "dv"), ROOT)
    tb_dir = os.path.join(folder, "tb_lists")
    os.makedirs(tb_dir)
    for name in os.listdir(os.path.join(folder, "dv")):
        if name.endswith(".f"):
            with open(os.path.join(folder, "dv", name), encoding="utf-8") as handle:
                entries = handle.read().split("\n")
            with open(os.path.join(tb_dir, name), "w", encoding="utf-8") as handle:
                handle.write("\n".join(rebase(entry, "dv", prefix) for entry in entries))
    with open(os.path.join(folder, "dv", "model", "model.f"), encoding="utf-8") as handle:
        entries = handle.read().split("\n")
    c_list = os.path.join(folder, "model.f")
    with open(c_list, "w", encoding="utf-8") as handle:
        handle.write("\n".join(rebase(entry, "dv", prefix) for entry in entries))
    SETUP["tb_dir"] = os.path.relpath(tb_dir, ROOT)
    SETUP["c_list"] = os.path.relpath(c_list, ROOT)
    return os.path.join(folder, "rtl")


def make_copy(row, out_dir, snapshot):
    copy_dir = os.path.join(out_dir, row["id"])
    copy_rtl(snapshot, copy_dir)
    target = os.path.join(copy_dir, row["file"])
    if not os.path.isfile(target):
        return None, f"{row['file']} does not exist"
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row["old"], int(row["line"]))
    if index is None:
        return None, f"old text not in {row['file']}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return (copy_dir, index + 1), None


def row_tests(row):
    """Test lines of a row, without the vlt flag."""
    return [" ".join(word for word in test.split() if word != "vlt")
            for test in row["tests"].split(" ; ")]


def run_list(copy_dir, tests, jobs, timeout, tag):
    """Run test lines on a copy, and return (label, seed, status, log, reason) per run."""
    test_file = os.path.join(copy_dir, f"{tag}tests.txt")
    with open(test_file, "w", encoding="utf-8") as handle:
        handle.write("\n".join(tests) + "\n")
    command = [sys.executable, "tools/run_tests.py", "--tests", os.path.relpath(test_file, ROOT),
               "--c-list", SETUP["c_list"],
               "--rtl-f", os.path.relpath(os.path.join(copy_dir, "mrw.f"), ROOT),
               "--tb-dir", SETUP["tb_dir"], "--out", os.path.relpath(os.path.join(copy_dir, f"{tag}run"), ROOT),
               "--jobs", str(jobs), "--timeout", str(timeout)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=False)
    with open(os.path.join(copy_dir, f"{tag}run.log"), "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    runs = []
    for line in result.stdout.split("\n"):
        match = SUMMARY_RE.match(line.strip())
        if match:
            status, label, seed, log_path, reason = match.groups()
            runs.append((label, seed, status, os.path.join(ROOT, log_path), reason or ""))
    return runs


# VERDICTS
# A run is killed by TEST FAILED (the cycle watchdogs included) or by an assertion or
# error report that names a source line. A run that never printed its test name did
# not build. A wall-clock time-out or a stop without a failing check is no kill.
def judge_run(name, status, log_path, reason):
    """Verdict of one test run and its message."""
    try:
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().split("\n")
    except OSError:
        lines = []
    if status == "PASS":
        return "pass", ""
    if reason == "wall-clock limit reached":
        return "timeout", reason
    name_re = re.compile(r"\b" + re.escape(name) + r"\b")
    started = any(name_re.search(line) and not line.startswith("#") and "+TEST=" not in line
                  for line in lines)
    if not started:
        first = next((line.strip() for line in lines
                      if line.strip() and not line.startswith("#") and "error" in line.lower()), "")
        return "no-build", first or reason
    reports = [line.strip() for line in lines if REPORT_RE.match(line)]
    if any(line.strip() == "TEST FAILED" for line in lines):
        return "killed", reports[0] if reports else "TEST FAILED"
    located = [line for line in reports if LOCATION_RE.search(line)]
    if located:
        return "killed", located[0]
    return "crash", reason or "stopped without a failing check"


# A test line that fails on the unmutated snapshot is not run against any mutant,
# because its failure would say nothing about the fault. A row is found by its old
# text nearest to the recorded line, since the RTL may have moved since the draw.
def run_row(row, out_dir, snapshot, baseline, timeout):
    prepared, problem = make_copy(row, out_dir, snapshot)
    if prepared is None:
        return {"verdict": "line-gone", "test": "-", "message": problem}
    copy_dir, line_no = prepared

    tests = [test for test in row_tests(row) if baseline.get(test)]
    skipped = [test for test in row_tests(row) if not baseline.get(test)]
    note = f" (failing on the unmutated copy, not run: {' ; '.join(skipped)})" if skipped else ""
    if not tests:
        return {"verdict": "no-baseline", "test": "-", "line": line_no,
                "message": "every test of the row fails on the unmutated copy"}

    outcomes = []
    for label, seed, status, log_path, reason in run_list(copy_dir, tests, 1, timeout, ""):
        verdict, message = judge_run(label, status, log_path, reason)
        outcomes.append((verdict, f"{label} {seed}", message))
    if len(outcomes) != len(tests):
        return {"verdict": "crash", "test": "-", "line": line_no,
                "message": f"runner reported {len(outcomes)} of {len(tests)} runs, see "
                           f"{os.path.relpath(copy_dir, ROOT)}/run.log"}
    for wanted in ("killed", "no-build", "timeout", "crash"):
        for verdict, test, message in outcomes:
            if verdict == wanted:
                return {"verdict": verdict, "test": test, "message": message, "line": line_no}
    # a row is a survivor only when every one of its tests ran and passed
    if skipped:
        return {"verdict": "no-baseline", "test": " ; ".join(test for _, test, _ in outcomes),
                "message": "passed" + note, "line": line_no}
    return {"verdict": "survived", "test": " ; ".join(test for _, test, _ in outcomes),
            "message": "survived", "line": line_no}


def mark_table(path, marks):
    """Set the status of rows that did not build or whose line is gone."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    for index, text in enumerate(lines):
        fields = text.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in marks and fields[-1] == "active":
            fields[-1] = marks[fields[0]]
            lines[index] = "\t".join(fields)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--results", default=None, help="results file, <out>/results.tsv by default")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run in s")
    parser.add_argument("--ids", default="", help="comma-separated ids, all active rows by default")
    parser.add_argument("--mark", action="store_true",
                        help="write no-build and line-gone into the status column of the table")
    parser.add_argument("--dispositions", help="accepted survivors, none by default")
    parser.add_argument("--locate", action="store_true",
                        help="print the line each row's old text is taken from, and stop")
    parser.add_argument("--rev", default="",
                        help="take rtl/ and dv/ from this git revision instead of the work tree")
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.rev and args.mark:
        print("error: --mark judges the work tree and cannot be used with --rev", file=sys.stderr)
        return 2

    try:
        rows = read_table(args.table)
    except (RunError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        print("mutants: 0 killed, table not read")
        return 2
    wanted = {text.strip() for text in args.ids.split(",") if text.strip()}
    unknown = wanted - {row["id"] for row in rows}
    if unknown:
        print(f"error: no row {', '.join(sorted(unknown))} in {args.table}", file=sys.stderr)
        return 2
    active = [row for row in rows if row["status"] == "active" and (not wanted or row["id"] in wanted)]
    retired = [row for row in rows if row["status"] != "active"]
    if args.locate:
        return locate_rows(active)
    if not active:
        print(f"error: no active row to run in {args.table}", file=sys.stderr)
        print("mutants: 0 killed, nothing run")
        return 2

    # snapshot and baseline
    os.makedirs(args.out, exist_ok=True)
    base_dir = os.path.join(args.out, "baseline")
    source = os.path.join(ROOT, "rtl")
    if args.rev:
        try:
            source = export_revision(args.rev, os.path.join(args.out, "revision"))
        except (RunError, subprocess.CalledProcessError, OSError) as error:
            print(f"error: {error}", file=sys.stderr)
            print("mutants: 0 killed, revision not exported")
            return 2
        print(f"source: rtl/ and dv/ of {args.rev}")
    for missing in copy_rtl(source, base_dir):
        print(f"source: {missing} is listed in rtl/mrw.f but absent, left out of the build")
    snapshot = os.path.join(base_dir, "rtl")
    distinct = sorted({test for row in active for test in row_tests(row)})
    runs = run_list(base_dir, distinct, args.jobs, args.timeout, "")
    if len(runs) != len(distinct):
        print(f"error: the baseline reported {len(runs)} of {len(distinct)} runs, see "
              f"{os.path.relpath(base_dir, ROOT)}/run.log", file=sys.stderr)
        print("mutants: 0 killed, baseline not run")
        return 2
    baseline = {}
    by_key = {(label, seed): (status, reason) for label, seed, status, _, reason in runs}
    for test in distinct:
        words = test.split()
        label, seed = words[0], words[2]
        status, reason = by_key.get((label, seed), ("FAIL", "not reported"))
        baseline[test] = status == "PASS"
        if status != "PASS":
            print(f"baseline: {label} seed {seed} fails on the unmutated copy ({reason}), "
                  f"not run against mutants")

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, row, args.out, snapshot, baseline, args.timeout)
                   for row in active]
        results = [future.result() for future in futures]

    counts = {}
    lines = []
    for row, result in zip(active, results):
        counts[result["verdict"]] = counts.get(result["verdict"], 0) + 1
        message = result["message"].replace("\t", " ")[:240]
        lines.append("\t".join([row["id"], result["verdict"], result["test"], message]))
        print(f"{row['id']:4} {result['verdict']:9} {row['class']:8} {row['file']}:"
              f"{result.get('line', row['line'])}  {result['test']}  {message}")
    for row in retired:
        print(f"{row['id']:4} {row['status']:9} left the table")

    results_path = args.results or os.path.join(args.out, "results.tsv")
    with open(results_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(["id", "verdict", "test", "message"]) + "\n")
        handle.write("\n".join(lines) + "\n")

    if args.mark:
        marks = {row["id"]: result["verdict"] for row, result in zip(active, results)
                 if result["verdict"] in ("no-build", "line-gone")}
        if marks:
            mark_table(args.table, marks)

    total = len(active)
    summary = ", ".join(f"{counts[key]} {key}" for key in
                        ("killed", "survived", "no-build", "line-gone", "timeout", "crash",
                         "no-baseline")
                        if key in counts)
    print(f"mutants: {counts.get('killed', 0)} of {total} killed ({summary}), results in {results_path}")
    accepted = load_dispositions(args.dispositions)
    waived = [key for key, (kind, _) in accepted.items() if kind == "waived"]
    failed = False
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 are allowed")
        failed = True
    setup_dir = os.path.join(ROOT, "dv", "mutants", "eqy")
    if args.rev:
        setup_dir = os.path.join(args.out, "revision", "dv", "mutants", "eqy")
    for row, result in zip(active, results):
        verdict = result["verdict"]
        if verdict == "killed":
            continue
        kind, reason = accepted.get(row["id"], ("", ""))
        if verdict == "survived" and kind == "equivalent":
            proved, message = prove_equivalent(row["id"], setup_dir, args.out, args.jobs,
                                               max(args.timeout, 600))
            if not proved:
                print(f"mutants: {row['id']} survived, listed as equivalent, but {message}")
                failed = True
                continue
            print(f"mutants: {row['id']} survived, equivalent, {message}: {reason}")
            continue
        # An open row may also wait on a test that cannot pass before its feature lands.
        if (verdict == "survived" and kind) or (verdict == "no-baseline" and kind == "open"):
            print(f"mutants: {row['id']} {verdict}, {kind}: {reason}")
            continue
        print(f"mutants: {row['id']} {verdict} with no disposition")
        failed = True
    return 1 if failed else 0


# EQUIVALENCE PROOFS
# The eqy setup of a row, dv/mutants/eqy/<id>.eqy, reads the unmutated copy as
# ../baseline and the mutant's copy as ../<id>, so it runs in <out>/eqy with the other
# files of dv/mutants/eqy beside it. A missing tool or setup, an error, a time-out or a
# partition left unproved leaves the row without its disposition.
def prove_equivalent(row_id, setup_dir, out_dir, jobs, timeout):
    """Whether the eqy setup of a row proves it, and a message."""
    config = os.path.join(setup_dir, f"{row_id}.eqy")
    if not os.path.isfile(config):
        return False, f"{os.path.relpath(config, ROOT)} does not exist"
    if shutil.which("eqy") is None:
        return False, "eqy is not installed"
    work = os.path.join(out_dir, "eqy")
    os.makedirs(work, exist_ok=True)
    for name in os.listdir(setup_dir):
        shutil.copy(os.path.join(setup_dir, name), work)
    log_path = os.path.join(work, f"{row_id}.log")
    command = ["eqy", "-f", "-j", str(max(1, jobs)), "-d", row_id, f"{row_id}.eqy"]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return False, f"eqy ran past {timeout} s"
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    last = next((line.strip() for line in reversed(result.stdout.split("\n")) if line.strip()), "")
    where = os.path.relpath(log_path, ROOT)
    if result.returncode == 0 and os.path.isfile(os.path.join(work, row_id, "PASS")):
        return True, f"proved by eqy ({where})"
    return False, f"eqy did not prove it ({last}, see {where})"


def load_dispositions(path):
    accepted = {}
    if not path:
        return accepted
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, start=1):
            if raw.startswith("#") or not raw.strip():
                continue
            words = raw.rstrip("\n").split("\t")
            if words[0] == "id":
                continue
            if len(words) != 3 or words[1] not in ("equivalent", "waived", "open"):
                sys.exit(f"{path}:{line_no}: expected '<id> equivalent|waived|open <reason>'")
            accepted[words[0]] = (words[1], words[2])
    return accepted


if __name__ == "__main__":
    sys.exit(main())
