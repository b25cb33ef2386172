#!/usr/bin/env python3
"""Line, branch and functional coverage of the RTL, per unit, from the Verilator coverage run.

Builds the top-level testbenches one at a time (holding --lock if given), runs every test of
dv/*/tests.list under the coverage build (unless --report-only), merges the data files of the
tests of this run with verilator_coverage, and prints the figures of every unit of dv/mutate.py
and every covergroup bin of the top-level testbench. Exclusions and known shortfalls are read
from the coverage tables of doc/test_plan.rst.
"""

import argparse
import collections
import fcntl
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import mutate  # noqa: E402
import run_tests  # noqa: E402
import simulators  # noqa: E402

TARGET = 90.0
SIMULATOR = "verilator-coverage"
PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
OTHER_UNIT = "top"
HEAVY = "dv/top/"
DATA_OPTION = "+verilator+coverage+file+"
UNCOUNTED = "Reached but not counted"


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


def unit_sources(unit):
    if unit != OTHER_UNIT:
        return mutate.unit_files(unit)
    found = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl", "*.sv")))
    return [path for path in found if unit_of(path) == OTHER_UNIT]


def procedural(path):
    """Whether a source holds code that Verilator counts: a process, function or task."""
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return re.search(r"\b(always|always_ff|always_comb|always_latch|initial|final|function|task)\b",
                     text) is not None


def build_heavy(out_dir, tests, jobs, timeout, lock):
    """Build the top-level coverage models one at a time, each with every job, while holding
    the lock file. A model whose command and files are unchanged is kept, as the runner keeps
    it. Returns the problems, none when every model is built."""
    simulator = simulators.SIMULATORS[SIMULATOR]
    builds = collections.OrderedDict()
    for test in tests:
        if test.filelist.startswith(HEAVY):
            builds.setdefault((test.filelist, test.top), test)
    if not builds:
        return []
    handle = None
    if lock:
        handle = open(lock, "a")
        print("coverage: waiting for %s" % lock)
        sys.stdout.flush()
        start = time.time()
        fcntl.flock(handle, fcntl.LOCK_EX)
        print("coverage: holding %s after %.0f s" % (lock, time.time() - start))
    problems = []
    try:
        for (filelist, top), test in builds.items():
            work_dir = run_tests.key_dir(out_dir, simulator.name, test)
            log_path = os.path.join(work_dir, "build.log")
            sources, include_dirs, defines = [], [], []
            try:
                run_tests.expand_filelist(filelist, None, sources, include_dirs, defines)
            except (OSError, ValueError) as error:
                problems.append("build of %s: %s" % (top, error))
                break
            stamp = run_tests.build_stamp(
                simulator.build(sources, include_dirs, defines, top, work_dir, 1),
                sources, include_dirs)
            stamp_path = os.path.join(work_dir, "build.stamp")
            if run_tests.read_text(stamp_path) == stamp:
                print("KEPT   %-28s %s" % (top, simulator.name))
                continue
            run_tests.clear(work_dir)
            command = simulator.build(sources, include_dirs, defines, top, work_dir, jobs)
            print("BUILD  %-28s %s, %d jobs" % (top, simulator.name, jobs))
            sys.stdout.flush()
            status, timed_out, seconds = run_tests.run_command(command, log_path, timeout)
            if timed_out:
                problems.append("build of %s did not end within %.0f s (log %s)" % (
                    top, timeout, os.path.relpath(log_path, ROOT)))
                break
            if status != 0:
                problems.append("build of %s failed: %s (log %s)" % (
                    top, run_tests.last_error(log_path), os.path.relpath(log_path, ROOT)))
                break
            with open(stamp_path, "w") as stamp_file:
                stamp_file.write(stamp)
            print("BUILT  %-28s %-10s %6.1f s" % (top, simulator.name, seconds))
            sys.stdout.flush()
    finally:
        if handle is not None:
            handle.close()
            print("coverage: released %s" % lock)
    return problems


def run_all(out_dir, jobs, only, lists, timeout, build_timeout, results, heavy_tops):
    """Run the tests through the runner. Returns its status and the top-level models that it
    built itself, which the build stage should have left it nothing to do for."""
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--sim", SIMULATOR,
               "--out", out_dir, "--jobs", str(jobs), "--timeout", str(timeout),
               "--build-timeout", str(build_timeout), "--results", results]
    if lists:
        command += ["--lists"] + lists
    for name in only:
        command += ["--only", name]
    print("$ %s" % " ".join(os.path.relpath(word, ROOT) if word.startswith(ROOT) else word
                            for word in command[1:]))
    sys.stdout.flush()
    rebuilt = []
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, universal_newlines=True)
    for line in process.stdout:
        sys.stdout.write(line)
        sys.stdout.flush()
        words = line.split()
        if len(words) > 1 and words[0] == "BUILT" and words[1] in heavy_tops:
            rebuilt.append(words[1])
    return process.wait(), rebuilt


def data_file(log_path):
    """The data file named on the command line at the head of a test's log."""
    try:
        with open(log_path, errors="replace") as handle:
            head = handle.readline()
    except OSError:
        return None
    for word in head.split():
        if word.startswith(DATA_OPTION):
            return word[len(DATA_OPTION):]
    return None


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
    parser.add_argument("--lock", help="lock file held while the top-level testbenches build")
    parser.add_argument("--build-only", action="store_true",
                        help="build the top-level coverage models and stop")
    parser.add_argument("--report-only", action="store_true",
                        help="read the data files of an earlier run")
    parser.add_argument("--holes", help="print the unreached lines and branches of this unit")
    args = parser.parse_args()
    out_dir = os.path.abspath(args.out)
    results = os.path.join(out_dir, "results.json")
    problems = []

    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("FAIL   verilator_coverage is not on PATH")
        return 1

    if not args.report_only:
        listed = []
        tests = run_tests.read_tests(args.lists or ["dv/*/tests.list"], listed)
        if args.only:
            tests = [test for test in tests if test.name in args.only]
        failures = build_heavy(out_dir, tests, args.jobs, args.build_timeout, args.lock)
        for problem in failures:
            print("FAIL   %s" % problem)
        if failures or args.build_only:
            print("coverage: %s" % ("FAILED" if failures else "models built"))
            return 1 if failures else 0
        if os.path.exists(results):
            os.remove(results)
        heavy_tops = {test.top for test in tests if test.filelist.startswith(HEAVY)}
        status, rebuilt = run_all(out_dir, args.jobs, args.only, args.lists, args.timeout,
                                  args.build_timeout, results, heavy_tops)
        if status != 0:
            problems.append("the coverage run of the tests failed (see above)")
        for top in rebuilt:
            problems.append("the runner built %s again after the build stage" % top)

    # the data files of the tests of the last run, and only those
    try:
        with open(results) as handle:
            records = json.load(handle)
    except (OSError, ValueError) as error:
        print("FAIL   no results of a coverage run: %s" % error)
        return 1
    known = run_tests.read_known_issues(os.path.join(ROOT, "dv", "known_issues.list"))
    files = []
    owners = {}
    for record in records:
        log_path = os.path.join(ROOT, record["log"])
        path = data_file(log_path) if record["status"] != "build error" else None
        reason = known.get(record["test"], known.get("%s@%s" % (record["test"], SIMULATOR)))
        if record["status"] != "pass" and reason is not None:
            print("note   test %s did not pass (%s), a known issue, so its data is missing" % (
                record["test"], record["status"]))
        elif record["status"] != "pass":
            problems.append("test %s did not pass (%s%s), log %s" % (
                record["test"], record["status"],
                ": " + record["message"] if record["message"] else "", record["log"]))
        if path is None:
            continue
        if path in owners:
            problems.append("tests %s and %s write the same data file" % (owners[path],
                                                                          record["test"]))
            continue
        owners[path] = record["test"]
        if os.path.exists(path):
            files.append(path)
        elif record["status"] == "pass":
            problems.append("test %s passed without writing its data file" % record["test"])
    if not files:
        for problem in problems:
            print("FAIL   %s" % problem)
        print("FAIL   no coverage data in the run of %s" % os.path.relpath(results, ROOT))
        return 1
    merged = os.path.join(out_dir, "merged.dat")
    command = [tool, "--write", merged] + sorted(files)
    if subprocess.call(command, cwd=ROOT, stdout=subprocess.DEVNULL) != 0:
        print("FAIL   verilator_coverage could not merge the %d data files" % len(files))
        return 1
    subprocess.call([tool, "--annotate", os.path.join(out_dir, "annotated"), "--annotate-all",
                     merged], cwd=ROOT, stdout=subprocess.DEVNULL)
    print("coverage: %d data files of %d tests merged into %s" % (
        len(files), len(records), os.path.relpath(merged, ROOT)))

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

    # "A ... B" is the first line holding B after each line holding A, a pattern that begins
    # with "function " covers the function through its endfunction, and one that ends in
    # "begin" covers the block it opens
    def excluded_lines(path):
        if path not in sources:
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().splitlines()
            covered = {}
            for pattern, _ in excluded[path]:
                after, _, target = pattern.rpartition(" ... ")
                starts = []
                for number, line in enumerate(text, 1):
                    if after and after in line:
                        starts.append(next((later for later in range(number + 1, len(text) + 1)
                                            if target in text[later - 1]), None))
                    elif not after and target in line:
                        starts.append(number)
                for number in starts:
                    if number is None:
                        continue
                    covered[number] = pattern
                    end = number
                    if target.startswith("function "):
                        while end < len(text) and "endfunction" not in text[end - 1]:
                            end += 1
                    elif target.endswith("begin"):
                        depth = 0
                        while True:
                            words = re.findall(r"\b(begin|end)\b", text[end - 1])
                            depth += words.count("begin") - words.count("end")
                            if depth <= 0 or end >= len(text):
                                break
                            end += 1
                    for later in range(number, end + 1):
                        covered[later] = pattern
                if not any(value == pattern for value in covered.values()):
                    problems.append("exclusion %s %r matches no source line" % (path, pattern))
            sources[path] = covered
        return sources[path]

    def is_excluded(path, line):
        return path in excluded and line in excluded_lines(path)

    # line and branch points of rtl/, taken over every instance and build
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.OrderedDict()
    used_exclusions = set()
    by_instance = collections.defaultdict(list)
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
        by_instance[(path, fields.get("h", ""))].append((line, kind, fields.get("o", ""), count))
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
            # instances and continuous assignments alone carry no line or branch counter
            counted = [path for path in unit_sources(unit) if procedural(path)]
            if unit_sources(unit) and not counted:
                print("%-12s %18s %18s  none to count (%s)" % (
                    unit, "-", "-", ", ".join(unit_sources(unit))))
                continue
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

    # an arm the simulator does not count must be shown reached: the passes that come to its if,
    # which are the else count or block count of the nearest earlier point of the same instance,
    # less the passes of its else arm
    for path in sorted(excluded):
        for pattern, reason in excluded[path]:
            if not reason.startswith(UNCOUNTED):
                continue
            for number in sorted(n for n, value in excluded_lines(path).items() if value == pattern):
                reach = None
                for (instance_path, _), found in by_instance.items():
                    if instance_path != path:
                        continue
                    here = [count for line, kind, label, count in found
                            if line == number and kind == "branch" and label == "else"]
                    earlier = [line for line, _, _, _ in found if line < number]
                    if not here or not earlier:
                        continue
                    last = max(earlier)
                    before = [count for line, kind, label, count in found
                              if line == last and kind == "branch" and label == "else"] or \
                             [count for line, kind, label, count in found
                              if line == last and kind == "line"]
                    if before:
                        passes = max(before) - here[0]
                        reach = passes if reach is None else max(reach, passes)
                if reach is not None and reach > 0:
                    print("note   %s:%d %s, taken %d times" % (path, number, UNCOUNTED.lower(), reach))
                else:
                    problems.append("%s:%d is excluded as reached, but is not shown reached" % (
                        path, number))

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
