#!/usr/bin/env python3
"""Print the figures of a finished layout from the flow's reports, logs and metrics."""

import argparse
import fnmatch
import json
import os
import re
import sys


class MissingFigure(Exception):
    pass


def read_metrics(log_dir, stage):
    path = os.path.join(log_dir, stage + ".json")
    if not os.path.exists(path):
        raise MissingFigure("no metrics file %s" % path)
    with open(path) as handle:
        return json.load(handle)


def metric(metrics, key):
    if key not in metrics:
        raise MissingFigure("metric %s is missing" % key)
    return metrics[key]


# the four checks of the corner report: setup (max) and hold (min) at the slow and the fast corner
CHECKS = [("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")]
CHECK_NAMES = {"max": "setup", "min": "hold"}


def corner_figures(report_dir):
    # every check's worst slack and total negative slack, each a plain number; anything else fails
    path = os.path.join(report_dir, "6_corners.rpt")
    if not os.path.exists(path):
        raise MissingFigure("no corner report %s" % path)
    figures = {}
    with open(path) as handle:
        for line in handle:
            match = re.fullmatch(r"(\w+) (max|min) (worst slack|total negative slack) (\S+)\n?", line)
            if match:
                if not re.fullmatch(r"[-+]?\d+(\.\d*)?", match.group(4)):
                    raise MissingFigure("%s gives no number for %s %s %s: %s"
                                        % (path, match.group(1), match.group(2), match.group(3), match.group(4)))
                figures[match.group(1, 2, 3)] = float(match.group(4))
            elif line.startswith("time unit "):
                figures["unit"] = line.split()[2]
            elif line.strip():
                raise MissingFigure("unparsed line in %s: %s" % (path, line.strip()))
    for corner, check in CHECKS:
        for figure in ("worst slack", "total negative slack"):
            if (corner, check, figure) not in figures:
                raise MissingFigure("%s lacks the %s of %s (%s) at %s"
                                    % (path, figure, CHECK_NAMES[check], check, corner))
    if "unit" not in figures:
        raise MissingFigure("%s lacks its time unit" % path)
    return figures


def run_time(log_dir):
    # every finished step writes one log ending in its time record; a log of a step that stopped
    # early keeps the .tmp name
    seconds = 0.0
    steps = 0
    peak_kb = 0
    for name in sorted(os.listdir(log_dir)):
        if not name.endswith(".log") or ".tmp." in name:
            continue
        records = []
        with open(os.path.join(log_dir, name)) as handle:
            for line in handle:
                match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                                 r"Peak memory: (\d+)KB", line)
                if match:
                    records.append(match.groups())
        if len(records) != 1:
            raise MissingFigure("%s holds %d time records, not one" % (name, len(records)))
        hours, minutes, rest, peak = records[0]
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
        peak_kb = max(peak_kb, int(peak))
        steps += 1
    if steps == 0:
        raise MissingFigure("no step times in %s" % log_dir)
    return seconds, steps, peak_kb


def whole_run(paths):
    # the time -v records of the flow's make calls, which hold every step and the make itself
    seconds = 0.0
    peak_kb = 0
    for path in paths:
        if not os.path.exists(path):
            raise MissingFigure("no record of the whole run in %s" % path)
        figures = {}
        with open(path) as handle:
            for line in handle:
                key, _, value = line.strip().partition(": ")
                figures[key] = value
        if "Maximum resident set size (kbytes)" not in figures or \
                "Elapsed (wall clock) time (h:mm:ss or m:ss)" not in figures:
            raise MissingFigure("%s lacks the peak memory or the wall clock time" % path)
        wall = 0.0
        for part in figures["Elapsed (wall clock) time (h:mm:ss or m:ss)"].split(":"):
            wall = wall * 60 + float(part)
        seconds += wall
        peak_kb = max(peak_kb, int(figures["Maximum resident set size (kbytes)"]))
    return seconds, peak_kb


def route_violations(log_dir):
    route = read_metrics(log_dir, "5_2_route")
    drc_keys = [key for key in route if key.endswith("route__drc_errors")]
    if len(drc_keys) != 1:
        raise MissingFigure("5_2_route.json holds %d DRC counts" % len(drc_keys))
    return route[drc_keys[0]]


def violation_layers(report):
    # the router's report gives each violation as a type line, its sources and a box on a layer
    if not os.path.exists(report):
        raise MissingFigure("no DRC report %s" % report)
    layers = {}
    types = 0
    with open(report) as handle:
        for line in handle:
            if line.startswith("violation type:"):
                types += 1
            match = re.search(r"\bon Layer (\S+)", line)
            if match:
                layers[match.group(1)] = layers.get(match.group(1), 0) + 1
    if types != sum(layers.values()):
        raise MissingFigure("%s gives %d violations but %d layers" % (report, types, sum(layers.values())))
    return layers


def global_route(log_dir):
    grt = read_metrics(log_dir, "5_1_grt")
    unit = metric(read_metrics(log_dir, "2_1_floorplan"), "run__flow__platform__time_units")
    if unit != "1ps":
        raise MissingFigure("2_1_floorplan.json gives times in %s, not ps" % unit)
    return "global route: setup WC worst slack %.2f ps, total negative slack %.2f ps, hold worst slack %.2f ps" % (
        metric(grt, "globalroute__timing__setup__ws"), metric(grt, "globalroute__timing__setup__tns"),
        metric(grt, "globalroute__timing__hold__ws"))


def check_route(work, variant, times):
    # Exit 1 when the router left violations, named with their count on the last line, and 2 when
    # a figure is missing. A route step that fails on open nets may end before it writes its
    # metrics, and the count is then taken from the router's report.
    log_dir = os.path.join(work, "logs", variant)
    report = os.path.join(work, "reports", variant, "5_route_drc.rpt")
    lines = []
    missing = False

    try:
        lines.append(global_route(log_dir))
    except MissingFigure as error:
        lines.append("pnr route: %s" % error)
        missing = True
    if times:
        try:
            wall, peak_kb = whole_run(times)
            lines.append("run time to the detailed route: %.1f min, peak memory %.2f GB"
                         % (wall / 60, peak_kb / 1024 / 1024))
        except MissingFigure as error:
            lines.append("pnr route: %s" % error)
            missing = True

    layers = None
    layer_error = ""
    try:
        layers = violation_layers(report)
    except MissingFigure as error:
        layer_error = str(error)
    source = "metrics"
    try:
        violations = route_violations(log_dir)
    except MissingFigure as error:
        if layers is None:
            lines.append("pnr route: FAILED, no count of violations (%s, %s)" % (error, layer_error))
            print("\n".join(lines))
            return 2
        # an empty report is also what a router that stopped early leaves, so it counts nothing
        global_routes = os.path.join(work, "results", variant, "5_1_grt.odb")
        if not os.path.exists(global_routes) or os.path.getmtime(report) < os.path.getmtime(global_routes):
            lines.append("pnr route: FAILED, no count of violations (%s, and %s is older than the global route)"
                         % (error, report))
            print("\n".join(lines))
            return 2
        if not layers:
            lines.append("pnr route: FAILED, no count of violations (%s, and %s lists none)" % (error, report))
            print("\n".join(lines))
            return 2
        violations = sum(layers.values())
        source = "report, as the route step wrote no metrics"
    print("\n".join(lines))

    if violations:
        if layers is None:
            by_layer = "layers not known: %s" % layer_error
        elif sum(layers.values()) != violations:
            by_layer = "the report lists %d" % sum(layers.values())
        else:
            by_layer = ", ".join("%d on %s" % (layers[layer], layer)
                                 for layer in sorted(layers, key=lambda layer: -layers[layer]))
        print("pnr route: FAILED, the router left %d DRC violations (%s, count from the %s), see %s"
              % (violations, by_layer, source, report))
        return 1
    if missing:
        print("pnr route: FAILED, 0 DRC violations, but a figure above is missing")
        return 2
    print("pnr route: every net routed with 0 DRC violations")
    return 0


def drc_count(work, variant):
    # the metrics of the route step, or the router's report when a failed step wrote none
    log_dir = os.path.join(work, "logs", variant)
    try:
        return route_violations(log_dir)
    except MissingFigure as error:
        report = os.path.join(work, "reports", variant, "5_route_drc.rpt")
        global_routes = os.path.join(work, "results", variant, "5_1_grt.odb")
        if not os.path.exists(global_routes) or not os.path.exists(report) or \
                os.path.getmtime(report) < os.path.getmtime(global_routes):
            raise error
        layers = violation_layers(report)
        if not layers:
            raise MissingFigure("%s lists no violations and the route step wrote no metrics" % report)
        return sum(layers.values())


def part_row(part, work):
    # figures of one part and the reasons it misses, with None for a figure that cannot be read
    variant = "asap7/%s/base" % part
    log_dir = os.path.join(work, "logs", variant)
    row = dict.fromkeys(["cells", "macros", "utilization", "drc", "minutes", "peak"] + CHECKS)
    row["routed"] = False
    misses = []

    def read(step):
        try:
            step()
        except (MissingFigure, OSError, ValueError, KeyError) as error:
            misses.append(str(error))

    def final():
        figures = read_metrics(log_dir, "6_report")
        row["cells"] = metric(figures, "finish__design__instance__count__stdcell")
        row["macros"] = metric(figures, "finish__design__instance__count__macros")
        row["utilization"] = 100 * metric(figures, "finish__design__instance__utilization")
        row["routed"] = os.path.exists(os.path.join(work, "results", variant, "6_final.v"))

    def drc():
        row["drc"] = drc_count(work, variant)

    def corners():
        figures = corner_figures(os.path.join(work, "reports", variant))
        if figures["unit"] != "ps":
            raise MissingFigure("corner report of %s gives times in %s, not ps" % (part, figures["unit"]))
        for corner, check in CHECKS:
            row[(corner, check)] = figures[(corner, check, "worst slack")]

    def times():
        seconds, peak_kb = whole_run([os.path.join(work, "time_route.txt"), os.path.join(work, "time_finish.txt")])
        row["minutes"] = seconds / 60
        row["peak"] = peak_kb / 1024 / 1024

    if not os.path.isdir(work):
        return row, ["not laid out (no folder %s)" % work]
    for step in (final, drc, corners, times):
        read(step)
    if row["drc"]:
        misses.append("the router left %d violations" % row["drc"])
    if not row["routed"]:
        misses.append("not routed")
    for corner, check in CHECKS:
        if row[(corner, check)] is not None and row[(corner, check)] < 0:
            misses.append("%s at %s misses by %.2f ps" % (CHECK_NAMES[check], corner, -row[(corner, check)]))
    return row, misses


def part_table(parts):
    # one row a part, then every reason a part misses; exit 1 when any part misses
    def show(value, form):
        return "-" if value is None else form % value

    header = ["part", "cells", "macros", "utilization %", "routed", "DRC"] + \
        ["%s %s ps" % (CHECK_NAMES[check], corner) for corner, check in CHECKS] + ["run time min", "peak GB"]
    rows = []
    reasons = []
    for entry in parts:
        part, _, work = entry.partition("=")
        row, misses = part_row(part, work)
        rows.append([part, show(row["cells"], "%d"), show(row["macros"], "%d"), show(row["utilization"], "%.1f"),
                     "yes" if row["routed"] else "no", show(row["drc"], "%d")] +
                    [show(row[key], "%.2f") for key in CHECKS] +
                    [show(row["minutes"], "%.1f"), show(row["peak"], "%.2f")])
        reasons += ["pnr %s: MISSED, %s" % (part, reason) for reason in misses]
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) if column == 0 else cell.rjust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    for reason in reasons:
        print(reason)
    if reasons:
        print("pnr: FAILED, %d of %d parts miss or lack a figure"
              % (len({reason.split(":")[0] for reason in reasons}), len(parts)))
        return 1
    print("pnr: all %d parts routed with 0 DRC violations and no negative slack" % len(parts))
    return 0


def tie_cells(netlist, patterns):
    if not os.path.exists(netlist):
        raise MissingFigure("no final netlist %s" % netlist)
    count = 0
    with open(netlist) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and any(fnmatch.fnmatchcase(words[0], pattern) for pattern in patterns):
                count += 1
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", nargs="?")
    parser.add_argument("variant", nargs="?")
    parser.add_argument("--table", nargs="+", metavar="PART=FOLDER",
                        help="one row of figures for each part, from the work folder of its layout")
    parser.add_argument("--tie-cells", help="cell names or patterns of the constant cells")
    parser.add_argument("--time", action="append", default=[], help="time -v record of a part of the run")
    parser.add_argument("--route-only", action="store_true",
                        help="only the global route and the violations that the router left, failing on any")
    args = parser.parse_args()
    if args.table:
        return part_table(args.table)
    if not args.work or not args.variant:
        parser.error("a work folder and a variant are required")
    if args.route_only:
        return check_route(args.work, args.variant, args.time)
    log_dir = os.path.join(args.work, "logs", args.variant)
    if not args.tie_cells:
        parser.error("--tie-cells is required for the figures")
    report_dir = os.path.join(args.work, "reports", args.variant)
    netlist = os.path.join(args.work, "results", args.variant, "6_final.v")
    try:
        corners = corner_figures(report_dir)
        final = read_metrics(log_dir, "6_report")
        violations = route_violations(log_dir)
        seconds, steps, step_peak_kb = run_time(log_dir)
        ties = tie_cells(netlist, args.tie_cells.split())
        unit = corners["unit"]
        lines = []
        for corner, check in CHECKS:
            lines += ["%s %s %s: %.2f %s" % (CHECK_NAMES[check], corner, figure, corners[(corner, check, figure)], unit)
                      for figure in ("worst slack", "total negative slack")]
        lines += [
            "core area: %.0f um2" % metric(final, "finish__design__core__area"),
            "utilization: %.1f %%" % (100 * metric(final, "finish__design__instance__utilization")),
            "standard cells (taps included, fill excluded): %d" % metric(final, "finish__design__instance__count__stdcell"),
            "macros: %d" % metric(final, "finish__design__instance__count__macros"),
            "tie cells: %d" % ties,
            "routing DRC violations: %d" % violations,
            "run time of the steps: %.1f min over %d steps" % (seconds / 60, steps),
            "peak memory of a step: %.2f GB" % (step_peak_kb / 1024 / 1024),
        ]
        if args.time:
            wall, peak_kb = whole_run(args.time)
            lines += [
                "run time of the whole run: %.1f min" % (wall / 60),
                "peak memory of the whole run: %.2f GB" % (peak_kb / 1024 / 1024),
            ]
    except MissingFigure as error:
        print("pnr report: %s" % error)
        return 1
    for line in lines:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
