#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} does not exist")
    return path.read_text()


def number(text):
    try:
        return float(text)
    except ValueError as err:
        raise ReportError(f"'{text}' is not a number") from err


# FIGURES OF THE FINAL HOOK
def read_figures(path, corners):
    figures = {"slack": {}, "unrouted_names": []}
    ended = False
    for line in read(path).splitlines():
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key == "slack" and len(words) == 10:
            fields = dict(zip(words[2::2], (number(w) for w in words[3::2])))
            if set(fields) != {"setup_wns", "setup_tns", "hold_wns", "hold_tns"}:
                raise ReportError(f"{path}: unknown slack fields in '{line}'")
            figures["slack"][words[1]] = fields
        elif key == "unrouted_net" and len(words) == 2:
            figures["unrouted_names"].append(words[1])
        elif key == "clocks" and len(words) >= 2:
            figures["clocks"] = words[1:]
        elif key == "end" and len(words) == 1:
            ended = True
        elif key in ("recovery_removal_checks", "cells", "macros", "physical_cells", "signal_nets", "unrouted_nets",
                     "drc_report_lines", "drc_violations") and len(words) == 2:
            figures[key] = int(number(words[1]))
        elif key == "area" and len(words) == 2:
            figures[key] = number(words[1])
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    if not ended:
        raise ReportError(f"{path} was cut short (no end line)")
    for key in ("recovery_removal_checks", "clocks", "cells", "macros", "physical_cells", "area", "signal_nets", "unrouted_nets",
                "drc_report_lines", "drc_violations"):
        if key not in figures:
            raise ReportError(f"{path} has no {key} line")
    for corner in corners:
        if corner not in figures["slack"]:
            raise ReportError(f"{path} has no slack line for corner {corner}")
    if figures["recovery_removal_checks"] != 1:
        raise ReportError(f"{path}: the recovery and removal checks were off in the final timing")
    if figures["signal_nets"] == 0:
        raise ReportError(f"{path} counts no signal net")
    return figures


# DETAILED ROUTER VIOLATIONS
# An empty report means no violation. A report with text must give every violation
# its type line and its box line.
def count_violations(path):
    text = read(path)
    types = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    boxes = len(re.findall(r"^\s*bbox\s*=", text, re.MULTILINE))
    if text.strip() and (types == 0 or types != boxes):
        raise ReportError(f"{path}: {types} violation lines and {boxes} boxes, not parsed")
    return types


# SECOND OPINION OF THE OPEN TIMER
def read_sta(path, corners):
    slack = {}
    ended = False
    for line in read(path).splitlines():
        words = line.split()
        if len(words) == 6 and words[0] == "sta" and words[2] == "setup_wns" and words[4] == "hold_wns":
            slack[words[1]] = {"setup_wns": number(words[3]), "hold_wns": number(words[5])}
        elif words == ["end"]:
            ended = True
        elif words:
            raise ReportError(f"{path}: cannot parse '{line}'")
    if not ended:
        raise ReportError(f"{path} was cut short (no end line)")
    for corner in corners:
        if corner not in slack:
            raise ReportError(f"{path} has no line for corner {corner}")
    return slack


# FAILING PATHS
# Start, end, slack, corner and kind of every path in the report.
def read_failing(path):
    paths = []
    text = read(path)
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.MULTILINE):
        if not block.startswith("Startpoint: "):
            if block.strip() and "No paths found." not in block:
                raise ReportError(f"{path}: cannot parse '{block.strip().splitlines()[0]}'")
            continue
        start = re.match(r"Startpoint: (\S+)", block)
        end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
        kind = re.search(r"^Path Type: (min|max)$", block, re.MULTILINE)
        corner = re.search(r"^Corner: (\S+)$", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((?:VIOLATED|MET)\)$", block, re.MULTILINE)
        if not (start and end and kind and corner and slack):
            raise ReportError(f"{path}: cannot parse the path from {start.group(1) if start else '?'}")
        paths.append((corner.group(1), "setup" if kind.group(1) == "max" else "hold",
                      number(slack.group(1)), start.group(1), end.group(1)))
    return paths


# CONSTRAINT GAPS
# Each gap is a warning line with its ports or pins below it, indented.
def count_constraint_gaps(path):
    gaps = []
    for line in read(path).splitlines():
        if not line.strip():
            continue
        if line.startswith("Warning:"):
            gaps.append(line)
        elif not line[0].isspace() or not gaps:
            raise ReportError(f"{path}: cannot parse '{line}'")
    return gaps


# SECTIONS OF THE FLOW'S FINAL REPORT
def section(text, title, pattern, path):
    match = re.search(r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?:\n=+\n|\Z)", text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise ReportError(f"{path} has no section '{title}'")
    value = re.search(pattern, match.group(1), re.MULTILINE)
    if not value:
        raise ReportError(f"{path}: section '{title}' does not match '{pattern}'")
    return number(value.group(1))


def main():
    parser = argparse.ArgumentParser(description="Figures of one layout run, checked")
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--corners", required=True)
    parser.add_argument("--macros", required=True, type=int)
    parser.add_argument("--clocks", required=True)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    corners = args.corners.split()

    misses = []
    lines = []
    try:
        figures = read_figures(args.reports / "6_figures.rpt", corners)
        sta = read_sta(args.reports / "6_sta.rpt", corners)
        failing = read_failing(args.reports / "6_failing.rpt")
        gaps = count_constraint_gaps(args.reports / "6_constraints.rpt")
        route_drc = count_violations(args.reports / "5_route_drc.rpt")
        final_drc = count_violations(args.reports / "6_drc.rpt")
        if final_drc != figures["drc_violations"]:
            raise ReportError(f"6_drc.rpt holds {final_drc} violations, the figures "
                              f"{figures['drc_violations']}")

        finish_path = args.reports / "6_finish.rpt"
        finish = read(finish_path)
        worst = section(finish, "report_worst_slack", r"^worst slack max (-?[0-9.]+)$",
                        finish_path)
        section(finish, "report_tns", r"^tns max (-?[0-9.]+)$", finish_path)
        section(finish, "report_wns", r"^wns max (-?[0-9.]+)$", finish_path)
        corner_worst = min(figures["slack"][c]["setup_wns"] for c in corners)
        if abs(worst - corner_worst) > 0.01:
            raise ReportError(f"worst setup slack {worst} of 6_finish.rpt differs from "
                              f"{corner_worst} over the corners")

        log_path = args.logs / "6_report.log"
        area_match = re.search(r"^Design area ([0-9.]+) um\^2 ", read(log_path), re.MULTILINE)
        if not area_match:
            raise ReportError(f"{log_path} has no design area line")
        if abs(number(area_match.group(1)) - figures["area"]) > 1.0:
            raise ReportError(f"design area {area_match.group(1)} of {log_path} differs from "
                              f"{figures['area']}")
    except ReportError as err:
        print(f"check_reports: FAILED, {err}", file=sys.stderr)
        return 2

    # FIGURES AND MISSES
    lines.append(f"cells {figures['cells']} (and {figures['macros']} macros, "
                 f"{figures['physical_cells']} taps and fillers)")
    lines.append(f"area {figures['area']:.1f} um2")
    lines.append(f"clocks {' '.join(figures['clocks'])}, constraint gaps {len(gaps)}")
    if gaps:
        misses.append("constraint gaps: " + " ".join(gaps))
    if set(figures["clocks"]) != set(args.clocks.split()):
        misses.append(f"clocks {' '.join(figures['clocks'])}, {args.clocks} expected")
    for corner in corners:
        slack = figures["slack"][corner]
        lines.append(f"{corner} setup WNS {slack['setup_wns']:.2f} ps TNS {slack['setup_tns']:.2f} ps, "
                     f"hold WNS {slack['hold_wns']:.2f} ps TNS {slack['hold_tns']:.2f} ps")
        if slack["setup_wns"] < 0:
            misses.append(f"negative setup slack at {corner}")
        if slack["hold_wns"] < 0:
            misses.append(f"negative hold slack at {corner}")
        second = sta[corner]
        lines.append(f"{corner} open timer: setup WNS {second['setup_wns']:.2f} ps, "
                     f"hold WNS {second['hold_wns']:.2f} ps")
        if second["setup_wns"] < 0:
            misses.append(f"negative setup slack at {corner} by the open timer")
        if second["hold_wns"] < 0:
            misses.append(f"negative hold slack at {corner} by the open timer")
    negative = [c for c in corners
                if figures["slack"][c]["setup_wns"] < 0 or figures["slack"][c]["hold_wns"] < 0]
    if negative and not failing:
        print(f"check_reports: FAILED, negative slack at {' '.join(negative)} but no "
              "failing path in 6_failing.rpt", file=sys.stderr)
        return 2
    for corner, kind, slack_ps, start, end in failing:
        lines.append(f"failing {kind} {corner} {slack_ps:.2f} ps from {start} to {end}")
    lines.append(f"router DRC violations {route_drc}, on the final layout {final_drc}")
    lines.append(f"unrouted nets {figures['unrouted_nets']} of {figures['signal_nets']}")
    if route_drc or final_drc:
        misses.append("DRC violations")
    if figures["unrouted_nets"]:
        misses.append("unrouted nets: " + " ".join(figures["unrouted_names"]))
    if figures["macros"] != args.macros:
        misses.append(f"{figures['macros']} macros, {args.macros} expected")
    lines.append("report check " + ("FAILED: " + "; ".join(misses) if misses else "pass"))

    args.out.write_text("".join(line + "\n" for line in lines))
    print("".join(line + "\n" for line in lines), end="")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
