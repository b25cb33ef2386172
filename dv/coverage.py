#!/usr/bin/env python3
"""Line, branch and functional coverage of the RTL, per unit, from the Verilator coverage run.

Runs every test of dv/*/tests.list under the coverage build (unless --report-only), merges
the data files with verilator_coverage, and prints the figures of every unit of dv/mutate.py
and every covergroup bin of the top-level testbench. Exclusions and known shortfalls are read
from the coverage tables of doc/test_plan.rst.
"""

import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import mutate  # noqa: E402

TARGET = 90.0
SIMULATOR = "verilator-coverage"
PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
OTHER_UNIT = "top"


def parse_data(path):
    """Points of a Verilator coverage data file, as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ValueError("%s:%d: unreadable coverage line" % (path, number))
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def expand_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_plan_table(title):
    """Rows of the simple table under the heading `title` in the test plan, none if the
    section holds no table."""
    rows = []
    with open(PLAN) as handle:
        lines = handle.read().splitlines()
    starts = [i for i, line in enumerate(lines[:-1])
              if line == title and re.match(r"^[-=~^]{3,}$", lines[i + 1])]
    if len(starts) != 1:
        raise ValueError("doc/test_plan.rst has %d sections %r" % (len(starts), title))
    index = starts[0] + 2
    borders = 0
    while index < len(lines) and borders < 3:
        line = lines[index]
        if borders == 0 and index + 1 < len(lines) and line.strip() and \
                re.match(r"^[-=~^]{3,}$", lines[index + 1]):
            return rows
        index += 1
        if re.match(r"^=+(\s+=+)+\s*$", line):
            borders += 1
            continue
        if borders == 2 and line.strip():
            if line.startswith(" "):
                rows[-1][-1] += " " + line.strip()
            else:
                rows.append(re.split(r"\s{2,}", line.strip(), maxsplit=2))
    if borders not in (0, 3):
        raise ValueError("doc/test_plan.rst: the table of %r is not closed" % title)
    return rows


def literal(text):
    match = re.match(r"^``(.*)``$", text.strip())
    if not match:
        raise ValueError("expected a literal in ``...``, found %r" % text)
    return match.group(1)


def unit_of(path):
    for unit in mutate.UNITS:
        if path in mutate.unit_files(unit):
            return unit
    return OTHER_UNIT


def run_tests(out_dir, jobs, only, lists, timeout, build_timeout):
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--sim", SIMULATOR,
               "--out", out_dir, "--jobs", str(jobs), "--timeout", str(timeout),
               "--build-timeout", str(build_timeout),
               "--results", os.path.join(out_dir, "results.json")]
    if lists:
        command += ["--lists"] + lists
    for name in only:
        command += ["--only", name]
    print("$ %s" % " ".join(command[1:]))
    sys.stdout.flush()
    return subprocess.call(command, cwd=ROOT)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", action="append", default=[], help="run only this test")
    parser.add_argument("--lists", nargs="+", help="test lists to run, default every one")
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="seconds a test may run under the coverage build")
    parser.add_argument("--build-timeout", type=float, default=3 * 3600.0,
                        help="seconds a coverage build may take")
    parser.add_argument("--report-only", action="store_true",
                        help="read the data files of an earlier run")
    parser.add_argument("--holes", help="print the unreached lines and branches of this unit")
    args = parser.parse_args()
    out_dir = os.path.abspath(args.out)
    problems = []

    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("FAIL   verilator_coverage is not on PATH")
        return 1

    status = 0
    if not args.report_only:
        status = run_tests(out_dir, args.jobs, args.only, args.lists, args.timeout,
                           args.build_timeout)
        if status != 0:
            problems.append("the coverage run of the tests failed (see above)")

    files = sorted(glob.glob(os.path.join(out_dir, SIMULATOR, "*", "coverage", "*.dat")))
    if not files:
        print("FAIL   no coverage data under %s" % os.path.relpath(out_dir, ROOT))
        return 1
    merged = os.path.join(out_dir, "merged.dat")
    command = [tool, "--write", merged] + files
    if subprocess.call(command, cwd=ROOT, stdout=subprocess.DEVNULL) != 0:
        print("FAIL   verilator_coverage could not merge the %d data files" % len(files))
        return 1
    subprocess.call([tool, "--annotate", os.path.join(out_dir, "annotated"), "--annotate-all",
                     merged], cwd=ROOT, stdout=subprocess.DEVNULL)
    print("coverage: %d data files merged into %s" % (len(files), os.path.relpath(merged, ROOT)))

    try:
        points = parse_data(merged)
        exclusions = read_plan_table("Coverage exclusions")
        shortfalls = read_plan_table("Coverage shortfalls")
        open_bins = read_plan_table("Cover bins not reached")
    except (OSError, ValueError) as error:
        print("FAIL   %s" % error)
        return 1

    # exclusions by file and source text, so that they follow moved lines
    excluded = collections.defaultdict(list)
    for row in exclusions:
        if len(row) != 3:
            print("FAIL   exclusion row without a reason: %s" % " ".join(row))
            return 1
        excluded[literal(row[0])].append((literal(row[1]), row[2]))
    sources = {}

    # a pattern that begins with "function " covers the function through its endfunction
    def excluded_lines(path):
        if path not in sources:
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().splitlines()
            covered = {}
            for pattern, _ in excluded[path]:
                for number, line in enumerate(text, 1):
                    if pattern not in line:
                        continue
                    covered[number] = pattern
                    if pattern.startswith("function "):
                        end = number
                        while end < len(text) and "endfunction" not in text[end - 1]:
                            end += 1
                            covered[end] = pattern
            sources[path] = covered
        return sources[path]

    def is_excluded(path, line):
        return path in excluded and line in excluded_lines(path)

    # line and branch points of rtl/, taken over every instance and build
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.OrderedDict()
    used_exclusions = set()
    for fields, count in points:
        kind = fields.get("t", "")
        path = os.path.relpath(os.path.realpath(fields.get("f", "")), ROOT)
        if kind == "covergroup":
            page = fields.get("page", "").split("/", 1)[-1]
            name = "%s.%s" % (page, fields.get("h", "").split(".", 1)[-1])
            bins[name] = bins.get(name, 0) + count
            continue
        if not path.startswith("rtl/") or path.startswith(("rtl/checkers/", "rtl/macros/")):
            continue
        line = int(fields.get("l", "0"))
        if kind == "line":
            covered = expand_lines(fields.get("S", "")) or {line}
            for number in covered:
                if is_excluded(path, number):
                    used_exclusions.add((path, number))
                    continue
                lines[(path, number)] = max(lines[(path, number)], count)
        elif kind == "branch":
            if is_excluded(path, line):
                used_exclusions.add((path, line))
                continue
            key = (path, line, fields.get("n", ""), fields.get("o", ""))
            branches[key] = max(branches[key], count)

    per_unit = collections.OrderedDict((unit, [0, 0, 0, 0]) for unit in list(mutate.UNITS) + [OTHER_UNIT])
    for (path, _), count in lines.items():
        figures = per_unit[unit_of(path)]
        figures[0] += 1
        figures[1] += count > 0
    for (path, _, _, _), count in branches.items():
        figures = per_unit[unit_of(path)]
        figures[2] += 1
        figures[3] += count > 0

    listed = {}
    for row in shortfalls:
        listed[literal(row[0])] = row[-1]
    print()
    print("%-12s %18s %18s" % ("unit", "lines", "branches"))
    failed_units = []
    for unit, (total, hit, branch_total, branch_hit) in per_unit.items():
        if total == 0 and branch_total == 0:
            problems.append("unit %s has no coverage points" % unit)
            print("%-12s %18s %18s  FAIL no points" % (unit, "-", "-"))
            continue
        line_figure = 100.0 * hit / total if total else 100.0
        branch_figure = 100.0 * branch_hit / branch_total if branch_total else 100.0
        state = "ok"
        if line_figure < TARGET or branch_figure < TARGET:
            state = "below target, listed" if unit in listed else "FAIL below target, not listed"
            if unit not in listed:
                failed_units.append(unit)
        print("%-12s %5d/%5d %5.1f%% %5d/%5d %5.1f%%  %s" % (
            unit, hit, total, line_figure, branch_hit, branch_total, branch_figure, state))
    for unit in failed_units:
        problems.append("unit %s is below %.0f%% of lines or branches" % (unit, TARGET))
    for path in sorted(excluded):
        for pattern, _ in excluded[path]:
            if not any(p == path and excluded_lines(p).get(n) == pattern for p, n in used_exclusions):
                problems.append("exclusion %s %r matches no coverage point" % (path, pattern))

    if args.holes:
        print()
        print("unreached in unit %s:" % args.holes)
        for (path, number), count in sorted(lines.items()):
            if count == 0 and unit_of(path) == args.holes:
                print("  line   %s:%d" % (path, number))
        for (path, number, column, label), count in sorted(branches.items()):
            if count == 0 and unit_of(path) == args.holes:
                print("  branch %s:%d column %s %s" % (path, number, column, label))

    # covergroup bins: an empty bin fails unless the plan lists it with a reason
    open_reasons = {literal(row[0]): row[-1] for row in open_bins}
    print()
    if not bins:
        problems.append("no covergroup bins in the coverage data")
    empty = 0
    for name, count in bins.items():
        if count > 0:
            print("bin %-60s %8d" % (name, count))
        elif name in open_reasons:
            print("bin %-60s %8s  not reached, listed: %s" % (name, "empty", open_reasons[name]))
        else:
            print("bin %-60s %8s  FAIL" % (name, "empty"))
            empty += 1
    for name in open_reasons:
        if name not in bins:
            problems.append("listed bin %s does not exist" % name)
        elif bins[name] > 0:
            print("note   listed bin %s was reached (%d)" % (name, bins[name]))
    if empty:
        problems.append("%d covergroup bins empty and not listed" % empty)
    print("%d of %d bins reached" % (sum(1 for count in bins.values() if count > 0), len(bins)))

    print()
    for problem in problems:
        print("FAIL   %s" % problem)
    print("coverage: %s" % ("FAILED" if problems else "PASSED"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
