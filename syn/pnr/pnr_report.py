#!/usr/bin/env python3
"""Print the figures of a finished layout from the flow's reports, logs and metrics."""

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


def corner_figures(report_dir):
    path = os.path.join(report_dir, "6_corners.rpt")
    if not os.path.exists(path):
        raise MissingFigure("no corner report %s" % path)
    figures = {}
    with open(path) as handle:
        for line in handle:
            match = re.fullmatch(r"(\w+) (max|min) (worst slack|total negative slack) (\S+)\n?", line)
            if match:
                figures[match.group(1, 2, 3)] = float(match.group(4))
            elif line.startswith("time unit "):
                figures["unit"] = line.split()[2]
            elif line.strip():
                raise MissingFigure("unparsed line in %s: %s" % (path, line.strip()))
    for key in [("WC", "max", "worst slack"), ("WC", "max", "total negative slack"),
                ("BC", "min", "worst slack"), "unit"]:
        if key not in figures:
            raise MissingFigure("%s lacks %s" % (path, key))
    return figures


def run_time(log_dir):
    seconds = 0.0
    steps = 0
    for name in sorted(os.listdir(log_dir)):
        if not name.endswith(".log") or ".tmp." in name:
            continue
        with open(os.path.join(log_dir, name)) as handle:
            for line in handle:
                match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", line)
                if match:
                    hours, minutes, rest = match.groups()
                    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                    steps += 1
    if steps == 0:
        raise MissingFigure("no step times in %s" % log_dir)
    return seconds, steps


def main():
    work, variant = sys.argv[1], sys.argv[2]
    log_dir = os.path.join(work, "logs", variant)
    report_dir = os.path.join(work, "reports", variant)
    try:
        corners = corner_figures(report_dir)
        final = read_metrics(log_dir, "6_report")
        route = read_metrics(log_dir, "5_2_route")
        drc_keys = [key for key in route if key.endswith("route__drc_errors")]
        if len(drc_keys) != 1:
            raise MissingFigure("5_2_route.json holds %d DRC counts" % len(drc_keys))
        seconds, steps = run_time(log_dir)
        unit = corners["unit"]
        lines = [
            "setup WC worst slack: %.2f %s" % (corners[("WC", "max", "worst slack")], unit),
            "setup WC total negative slack: %.2f %s" % (corners[("WC", "max", "total negative slack")], unit),
            "hold BC worst slack: %.2f %s" % (corners[("BC", "min", "worst slack")], unit),
            "core area: %.0f um2" % metric(final, "finish__design__core__area"),
            "utilization: %.1f %%" % (100 * metric(final, "finish__design__instance__utilization")),
            "standard cells (taps included, fill excluded): %d" % metric(final, "finish__design__instance__count__stdcell"),
            "macros: %d" % metric(final, "finish__design__instance__count__macros"),
            "routing DRC violations: %d" % route[drc_keys[0]],
            "run time: %.1f min over %d steps" % (seconds / 60, steps),
        ]
    except MissingFigure as error:
        print("pnr report: %s" % error)
        return 1
    for line in lines:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
