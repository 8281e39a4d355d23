#!/usr/bin/env python3
"""Summarize a finished layout of one unit from the flow's final reports.

Usage: pnr_report.py <work folder> <unit> [reduction ...]

Setup and hold are taken at both corners from 6_corners.rpt, which syn/pnr_corners.tcl writes from
the final database; setup at the slow corner (WC) and hold at the fast corner (BC) come first. Run
time and peak memory come from the step logs, and the reductions of a reduced build are checked
against the work folder. The script exits with status 1 when a report or log is missing or holds a
line it cannot read, and with status 2 when the layout misses its sign-off rule (an unrouted net, a
router DRC violation or a negative setup or hold slack).
"""
import json
import os
import re
import sys
from pathlib import Path

SETUP_CORNER = "WC"
HOLD_CORNER = "BC"
# steps whose logs a finished layout must have
STEPS = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route",
         "6_report")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path):
    """Metrics file of a step; a key written once per corner keeps every value in order."""
    def pairs(items):
        table = {}
        for key, value in items:
            table.setdefault(key, []).append(value)
        return table
    try:
        return json.loads(read_text(path), object_pairs_hook=pairs)
    except json.JSONDecodeError as err:
        raise ReportError(f"{path}: {err}") from err


def metric(table, key, path, last=False):
    if key not in table:
        raise ReportError(f"{path}: no metric {key}")
    values = table[key]
    if last:
        return values[-1]
    if any(value != values[0] for value in values):
        raise ReportError(f"{path}: metric {key} written with different values {values}")
    return values[0]


def read_corners(path):
    pattern = re.compile(r"(setup|hold) (\S+) worst_slack_ps (-?[0-9.]+) tns_ps (-?[0-9.]+) "
                         r"failing_endpoints ([0-9]+)$")
    corners = {}
    routed = None
    for line in read_text(path).splitlines():
        if line in ("routed yes", "routed no"):
            routed = line == "routed yes"
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        check, corner, worst, tns, failing = match.groups()
        corners[(check, corner)] = (float(worst), float(tns), int(failing))
    for check in ("setup", "hold"):
        for corner in (SETUP_CORNER, HOLD_CORNER):
            if (check, corner) not in corners:
                raise ReportError(f"{path}: no {check} figures at corner {corner}")
    if routed is None:
        raise ReportError(f"{path}: no routing check")
    return corners, routed


def read_power(path):
    """Total power of each corner from the report_power tables of the final report."""
    power = {}
    corner = None
    in_power = False
    for line in read_text(path).splitlines():
        if "report_power" in line:
            in_power = True
            continue
        if not in_power:
            continue
        match = re.match(r"Corner: (\S+)$", line)
        if match:
            corner = match.group(1)
            continue
        if line.startswith("Total"):
            fields = line.split()
            if corner is None or len(fields) != 6:
                raise ReportError(f"{path}: unparsed power line '{line}'")
            power[corner] = float(fields[4])
    if SETUP_CORNER not in power:
        raise ReportError(f"{path}: no power table for corner {SETUP_CORNER}")
    return power


def read_steps(logs):
    """Run time and peak memory of every flow step, from the line that ends each step log."""
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*"
                         r"Peak memory: (\d+)KB\.$")
    # 6_corners.log is the timing run of pnr_corners.tcl, which the flow does not time
    paths = sorted(path for path in logs.glob("[1-6]_*.log")
                   if not path.name.endswith(".tmp.log") and path.name != "6_corners.log")
    for step in STEPS:
        read_text(logs / f"{step}.log")
    seconds = 0.0
    peak_kb = 0
    for path in paths:
        lines = [line for line in read_text(path).splitlines() if line.startswith("Elapsed time:")]
        if not lines:
            raise ReportError(f"{path}: no elapsed time line")
        for line in lines:
            match = pattern.match(line)
            if not match:
                raise ReportError(f"{path}: unparsed line '{line}'")
            hours, minutes, secs, memory = match.groups()
            seconds += 3600 * int(hours or 0) + 60 * int(minutes) + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb, len(paths)


def read_build(work, reductions):
    """The reductions that pnr.mk passed on, checked against those of the work folder."""
    path = work / "reduction.txt"
    # a stage of mh_idft laid out alone has its stage after the name
    reduced_folder = re.search(r"_reduced(_[0-9]+)?$", work.name) is not None
    if path.is_file():
        recorded = path.read_text().split()
    elif reductions or reduced_folder:
        raise ReportError(f"missing report {path}")
    else:
        recorded = []
    if recorded != reductions:
        raise ReportError(f"{path}: built with '{' '.join(recorded)}', "
                          f"reported as '{' '.join(reductions)}'")
    if reduced_folder != bool(reductions):
        raise ReportError(f"{work}: folder name does not match the reductions "
                          f"'{' '.join(reductions)}'")
    for item in reductions:
        if "." in item:
            read_text(work / "reduced" / (item.split(".")[0] + ".sv"))
    return "build " + ("reduced " + " ".join(reductions) if reductions else "full size")


def summarize(work, unit, reductions):
    build = read_build(work, reductions)
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"

    corners, routed = read_corners(reports / "6_corners.rpt")
    power = read_power(reports / "6_finish.rpt")

    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    read_text(reports / "5_route_drc.rpt")

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    # The cell usage report writes the instance count and area with the fill cells first, and the
    # design area report writes them again without, last.
    values = {key: metric(finish, f"finish__{key}", finish_path, last=True) for key in (
        "design__core__area",
        "design__instance__utilization",
        "design__instance__count__stdcell",
        "design__instance__count__macros",
        "design__instance__area",
    )}

    seconds, peak_kb, steps = read_steps(logs)

    lines = [f"unit {unit}", build]
    if os.environ.get("MH_PARAMS", "").strip():
        lines.append("parameters " + " ".join(os.environ["MH_PARAMS"].split()))
    misses = []
    # setup at the slow corner and hold at the fast one first, then the other two
    for check, corner in (("setup", SETUP_CORNER), ("hold", HOLD_CORNER),
                          ("setup", HOLD_CORNER), ("hold", SETUP_CORNER)):
        worst, tns, failing = corners[(check, corner)]
        lines += [f"{check}_{corner}_worst_slack_ps {worst:.1f}",
                  f"{check}_{corner}_tns_ps {tns:.1f}",
                  f"{check}_{corner}_failing_endpoints {failing}"]
        if failing or worst < 0:
            misses.append(f"{check}_{corner}")
    lines += [
        f"drc_errors {drc}",
        f"every_net_routed {'yes' if routed else 'no'}",
        f"core_area_um2 {values['design__core__area']:.0f}",
        f"instance_area_um2 {values['design__instance__area']:.0f}",
        f"utilization_percent {100 * values['design__instance__utilization']:.1f}",
        f"cells {values['design__instance__count__stdcell']}",
        f"macros {values['design__instance__count__macros']}",
    ]
    for corner in sorted(power):
        lines.append(f"power_{corner}_mw {1e3 * power[corner]:.3f}")
    lines += [f"run_time_min {seconds / 60:.1f}",
              f"peak_memory_gb {peak_kb / 1024 / 1024:.2f}",
              f"step_logs {steps}"]

    if drc:
        misses.append("drc")
    if not routed:
        misses.append("routing")
    lines.append("result " + ("met" if not misses else "missed " + " ".join(misses)))
    return lines, misses


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    try:
        lines, misses = summarize(work, unit, sys.argv[3:])
    except ReportError as err:
        print(f"pnr_report: {err}", file=sys.stderr)
        sys.exit(1)
    text = "\n".join(lines) + "\n"
    (work / "pnr_summary.txt").write_text(text)
    print(text, end="")
    sys.exit(2 if misses else 0)


if __name__ == "__main__":
    main()
