#!/usr/bin/env python3
"""Summary of a layout, read from the flow's reports, metrics and logs.

After the finish stage (the default) every figure is held against its target. After the clock tree
(--stage cts) only the timing is: no negative setup or hold slack at either corner, and hold at the
fast corner with the margin that the repair aimed at."""

import argparse
import fnmatch
import json
import re
import sys
from collections import Counter
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"\s(-?\d+(?:\.\d+)?)\s+\((MET|VIOLATED)\)\s*$")
NO_PATHS = "No paths found."
INSTANCE_LINE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
NOT_CELLS = {"module", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
             "tri"}
LATENCY_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)\s+latency\s*$")
HOLD_MARGIN = re.compile(r"^repair_timing .*-hold_margin (-?\d+(?:\.\d+)?)")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"{path}: no such report")
    return path.read_text()


def endpoint_slacks(path):
    text = read_text(path)
    slacks = [float(match.group(1)) for line in text.splitlines()
              if (match := SLACK_LINE.search(line))]
    if not slacks and NO_PATHS not in text:
        raise Missing(f"{path}: no endpoint slack found")
    return slacks


def worst_slack(path):
    slacks = endpoint_slacks(path)
    if not slacks:
        raise Missing(f"{path}: no path timed")
    return min(slacks)


def total_negative_slack(path):
    return sum(slack for slack in endpoint_slacks(path) if slack < 0)


def cell_counts(path):
    counts = Counter(match.group(1) for line in read_text(path).splitlines()
                     if (match := INSTANCE_LINE.match(line)) and match.group(1) not in NOT_CELLS)
    if not counts:
        raise Missing(f"{path}: no cell instance found")
    return counts


def dont_use_patterns(path):
    patterns = read_text(path).split()
    if not patterns:
        raise Missing(f"{path}: no dont-use pattern")
    return patterns


def insertion_delay(path):
    """Earliest and latest rising clock arrival at the registers and macros."""
    for line in read_text(path).splitlines():
        if match := LATENCY_LINE.match(line):
            return float(match.group(1)), float(match.group(2))
    raise Missing(f"{path}: no latency line")


def hold_margin(path):
    """Hold margin of the first timing repair that the step's log echoes."""
    for line in read_text(path).splitlines():
        if match := HOLD_MARGIN.match(line):
            return float(match.group(1))
    raise Missing(f"{path}: no repair_timing with a hold margin")


def metric(metrics, path, key):
    if key not in metrics:
        raise Missing(f"{path}: no metric {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise Missing(f"{path}: metric {key} is {value!r}")
    return value


def stage_times(logs, last):
    """Wall time and peak memory of every flow step up to the step named last, from its log."""
    rows = []
    for log in sorted(logs.glob("[2-6]_*.log")):
        if log.name.endswith(".tmp.log") or log.stem > last:
            continue
        found = [m for line in log.read_text().splitlines() if (m := ELAPSED.match(line))]
        if not found:
            raise Missing(f"{log}: no elapsed time")
        hours, minutes, seconds, memory = found[-1].groups()
        rows.append((log.stem, 3600 * int(hours or 0) + 60 * int(minutes) + float(seconds),
                     int(memory) / 1024 / 1024))
    if not rows:
        raise Missing(f"{logs}: no step logs")
    return rows


def corner_rows(reports, stage, rows, failures):
    """Worst and total slack of setup and hold at each corner from the corner reports. A negative
    worst slack in any of the four checks misses the target."""
    for corner in CORNERS:
        for check in ("setup", "hold"):
            stem = reports / f"{stage}_{check}_{corner}"
            worst = worst_slack(Path(f"{stem}_worst.rpt"))
            total = total_negative_slack(Path(f"{stem}_failing.rpt"))
            rows.append((f"{check} worst slack {corner} (ps)", f"{worst:.2f}"))
            rows.append((f"{check} total negative slack {corner} (ps)", f"{total:.2f}"))
            if worst < 0:
                failures.append(f"{check} slack at {corner} is {worst:.2f} ps")


def cts_summary(reports, logs):
    """Figures after the clock tree and the repair that follows it."""
    rows = []
    negative = []
    corner_rows(reports, 4, rows, negative)

    # Hold at the fast corner must keep the repair's margin, as printed in the report
    margin = hold_margin(logs / "4_1_cts.log")
    hold = round(worst_slack(reports / "4_hold_BC_worst.rpt"), 2)
    rows.append(("hold margin of the repair (ps)", f"{margin:.2f}"))
    if 0 <= hold < margin:
        negative.append(f"hold slack at BC is {hold:.2f} ps, under the margin of {margin:.2f} ps")

    # The port clocks carry a fixed insertion delay, so the tree is shown beside it
    for corner in CORNERS:
        earliest, latest = insertion_delay(reports / f"4_clock_latency_{corner}.rpt")
        rows.append((f"clock insertion delay {corner} (ps)", f"{earliest:.1f} to {latest:.1f}"))

    cts_path = logs / "4_1_cts.json"
    cts = json.loads(read_text(cts_path))
    count = metric(cts, cts_path, "cts__design__instance__count__stdcell")
    area = metric(cts, cts_path, "cts__design__instance__area")
    rows.append(("standard cells", f"{count}"))
    rows.append(("cell area (um^2)", f"{area:.1f}"))

    total = 0.0
    for step, seconds, memory in stage_times(logs, "4_1_cts"):
        total += seconds
        rows.append((f"{step} wall time (min), peak memory (GB)", f"{seconds / 60:.1f}, {memory:.1f}"))
    rows.append(("floorplan to clock tree, wall time (min)", f"{total / 60:.1f}"))
    return rows, negative


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="work folder of the flow (WORK_HOME)")
    parser.add_argument("--design", default="aq_qcu")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--stage", choices=("final", "cts"), default="final")
    args = parser.parse_args()

    tail = Path(args.platform, args.design, args.variant)
    reports = args.work / "reports" / tail
    logs = args.work / "logs" / tail
    results = args.work / "results" / tail
    rows = []
    failures = []

    if args.stage == "cts":
        try:
            rows, negative = cts_summary(reports, logs)
        except (Missing, json.JSONDecodeError) as error:
            print(f"layout report incomplete: {error}", file=sys.stderr)
            return 2
        width = max(len(name) for name, _ in rows)
        for name, value in rows:
            print(f"{name:<{width}}  {value}")
        for item in negative:
            print(f"target missed after the clock tree: {item}")
        return 1 if negative else 0

    try:
        # Timing at each corner
        corner_rows(reports, 6, rows, failures)

        # Hold through XOR2 and XNOR2 cells, whose default arcs the fast corner drops
        for corner in CORNERS:
            slacks = endpoint_slacks(reports / f"6_hold_{corner}_xor.rpt")
            worst = f"{min(slacks):.2f}" if slacks else "no path"
            rows.append((f"hold worst slack through XOR2/XNOR2 {corner} (ps)", worst))

        # Design rules after detailed route
        route_path = logs / "5_2_route.json"
        route = json.loads(read_text(route_path))
        drc = metric(route, route_path, "detailedroute__route__drc_errors")
        rows.append(("DRC errors after detailed route", f"{drc}"))
        if drc != 0:
            failures.append(f"{drc} DRC errors after detailed route")

        # The router's own list of the violations left by its last pass
        listed = read_text(reports / "5_route_drc.rpt").count("violation type:")
        rows.append(("violations listed in 5_route_drc.rpt", f"{listed}"))
        if listed != 0:
            failures.append(f"{listed} violations listed in 5_route_drc.rpt")

        # Size of the finished design
        final_path = logs / "6_report.json"
        final = json.loads(read_text(final_path))
        count = metric(final, final_path, "finish__design__instance__count__stdcell")
        macros = metric(final, final_path, "finish__design__instance__count__macros")
        area = metric(final, final_path, "finish__design__instance__area")
        utilization = metric(final, final_path, "finish__design__instance__utilization")
        rows.append(("standard cells, fill left out", f"{count}"))
        rows.append(("macros", f"{macros}"))
        rows.append(("cell area (um^2)", f"{area:.1f}"))
        rows.append(("utilization (%)", f"{100 * utilization:.1f}"))

        # The routed timing above counts only on extracted parasitics
        spef = results / "6_final.spef"
        if not spef.is_file() or spef.stat().st_size == 0:
            raise Missing(f"{spef}: no extracted parasitics, so the final timing is not the routed one")
        rows.append(("parasitics of the final timing", spef.name))

        # Platform dont-use cells left in the routed netlist
        patterns = dont_use_patterns(reports / "dont_use_cells.txt")
        cells = cell_counts(results / "6_final.v")
        barred = Counter({name: number for name, number in cells.items()
                          if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)})
        total = sum(barred.values())
        rows.append(("dont-use cells in the routed netlist", f"{total}"))
        if total:
            commonest = ", ".join(f"{name} {number}" for name, number in barred.most_common(4))
            failures.append(f"{total} dont-use cells in the routed netlist ({commonest})")

        # Wall time of each step
        total = 0.0
        for step, seconds, memory in stage_times(logs, "6_report"):
            total += seconds
            rows.append((f"{step} wall time (min), peak memory (GB)", f"{seconds / 60:.1f}, {memory:.1f}"))
        rows.append(("floorplan to finish, wall time (min)", f"{total / 60:.1f}"))
    except (Missing, json.JSONDecodeError) as error:
        print(f"layout report incomplete: {error}", file=sys.stderr)
        return 2

    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")
    for failure in failures:
        print(f"target missed: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
