#!/usr/bin/env python3
"""Figures of a gatesyn log: slack before repair, the layout estimate, registers and tie cells."""

import argparse
import fnmatch
import re
import sys


class MissingSection(Exception):
    pass


def sections(log):
    found = {}
    name = None
    for line in log.splitlines():
        match = re.fullmatch(r"==== (.+)", line)
        if match:
            name = match.group(1)
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def section(found, name):
    if name not in found:
        raise MissingSection("no section '%s'" % name)
    return found[name]


def raw_slack(lines):
    figures = {}
    for line in lines:
        match = re.fullmatch(r"(worst slack|tns) (\S+)", line.strip())
        if match:
            figures[match.group(1)] = float(match.group(2))
    for key in ["worst slack", "tns"]:
        if key not in figures:
            raise MissingSection("section 'worst slack' lacks '%s'" % key)
    return figures["worst slack"], figures["tns"]


def endpoint_kind(name):
    return "cell pin" if "/" in name else "port"


def estimate(lines, log):
    summary = [line for line in log.splitlines() if "[FLOW-040]" in line]
    if not summary:
        raise MissingSection("no FLOW-040 note of the layout estimate")
    worst = {}
    module = None
    for line in lines:
        match = re.match(r"Module (\S+):", line)
        if match:
            module = match.group(1)
            continue
        match = re.match(r"Path from (\S+) to (\S+): .*slack (\S+)$", line)
        if match:
            start, end, slack = match.group(1), match.group(2), float(match.group(3))
            kind = "%s to %s" % (endpoint_kind(start), endpoint_kind(end))
            if kind not in worst or slack < worst[kind][0]:
                worst[kind] = (slack, module, start, end)
    if not worst:
        raise MissingSection("section 'layout estimate' holds no path")
    note = summary[-1].split("[FLOW-040]", 1)[1].strip()
    return note, worst


def cell_counts(lines, patterns):
    counts = {name: 0 for name in patterns}
    rows = 0
    for line in lines:
        match = re.fullmatch(r"\s*(\d+)\s+\S+\s+(\S+)", line)
        if not match:
            continue
        rows += 1
        count, cell = int(match.group(1)), match.group(2)
        for name, globs in patterns.items():
            if any(fnmatch.fnmatchcase(cell, glob) for glob in globs):
                counts[name] += count
    if rows == 0:
        raise MissingSection("section 'cells' holds no cell")
    return counts


def registers(log):
    match = re.search(r"^registers (\d+)$", log, re.MULTILINE)
    if not match:
        raise MissingSection("no register count in the results")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--reset-flops", required=True)
    parser.add_argument("--plain-flops", required=True)
    parser.add_argument("--tie-cells", required=True)
    args = parser.parse_args()
    with open(args.log) as handle:
        log = handle.read()
    found = sections(log)
    try:
        worst, total = raw_slack(section(found, "worst slack"))
        note, paths = estimate(section(found, "layout estimate"), log)
        patterns = {"reset": args.reset_flops.split(), "plain": args.plain_flops.split(),
                    "tie": args.tie_cells.split()}
        counts = cell_counts(section(found, "cells"), patterns)
        total_registers = registers(log)
    except MissingSection as error:
        print("synthesis report: %s" % error)
        return 1

    print("slack before repair (ideal clocks, wires by fan-out, unbuffered nets): worst %.1f ps, total %.1f ps"
          % (worst, total))
    print("layout estimate: %s" % note)
    for kind in sorted(paths):
        slack, module, start, end = paths[kind]
        print("  latest %s path: slack %.1f ps, %s to %s in %s" % (kind, slack, start, end, module))
    print("flops: %d with reset, %d without" % (counts["reset"], counts["plain"]))
    print("tie cells: %d" % counts["tie"])
    if counts["reset"] + counts["plain"] != total_registers:
        print("synthesis report: %d flops counted by cell, but %d registers in the results"
              % (counts["reset"] + counts["plain"], total_registers))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
