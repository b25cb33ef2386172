#!/usr/bin/env python3
"""Run the top-level random mix at many seeds under every simulator, and list each seed's result."""

import argparse
import fcntl
import json
import os
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402
import simulators  # noqa: E402

# stimulus that every seed takes: dictionary windows of every length, dense levels, stops in
# settle, groups held lost whose lanes drop words before a realign, and chained matcher pairs
COMMON = {"inject_percent": 60, "dense_percent": 30, "settle_stop_percent": 4, "drop_percent": 8,
          "held_percent": 40, "chain_percent": 25, "prbs_percent": 40,
          "segment_percent": 50, "xlink_percent": 60}

# knob sets, taken in turn by the seeds, each over the common knobs
PROFILES = [
    ("mixed", {}),
    ("lanes", {"slip_percent": 30, "stop_percent": 25}),
    ("commands", {"dict_percent": 50, "commit_percent": 30, "step_min": 80, "step_max": 300}),
    # a forced marker near a drop needs a held group without a marker period, a third of the
    # groups, and an overflow in SETTLE needs a stop in the settle of a realign
    ("holds", {"drop_percent": 40, "held_percent": 80, "settle_stop_percent": 30}),
]

# counters of the mix's last line, each of which some seed must reach
COUNTERS = ["loss_slip", "loss_stop", "loss_overflow", "realign_auto", "realign_command",
            "overflow_locked", "overflow_search", "overflow_settle", "overflow_lost", "commit_armed",
            "dense_words", "offset_least", "four_advances", "xtrig", "dict_16", "dict_32", "dict_48",
            "dict_64", "slow_drains", "drop_realign_near", "drop_realign_late", "drop_marker",
            "chain_lane_hits", "chain_group_hits"]
# printed but not required: a lane holds at most 14 unread words while its group searches (4 at
# its marker hit and one for each of the 10 window cycles), so it cannot overflow there
UNREACHABLE = {"overflow_search"}
# the PRBS checkers' own line
PRBS_COUNTERS = ["prbs_lock", "prbs_loss_errors", "prbs_loss_down", "prbs_loss_setting", "prbs_restart",
                 "prbs_error_bits", "prbs_events", "prbs_suppressed", "prbs_outside", "prbs_snapshot",
                 "prbs_clear", "prbs_snapshot_clear", "prbs_completions", "prbs_zero_mask_locks"]
# the segmented captures' own line
SEGMENT_COUNTERS = ["segment_captures", "segment_rows", "segment_missed", "segment_rearms"]
# the link's own line; a seed draws the link with the percent knob, and runs it in those seeds only
XLINK_COUNTERS = ["xlink_runs", "xlink_sent", "xlink_released", "xlink_age_well", "xlink_age_limit",
                  "xlink_age_over", "xlink_drop_late", "xlink_drop_unsynced", "xlink_drop_cleared",
                  "xlink_align_one_shot", "xlink_align_continuous", "xlink_sync_errors", "xlink_source_events",
                  "xlink_release_commits", "xlink_latency_changes"]
COUNTER_LINE = re.compile(r"^regress: (?:prbs |segment |xlink )?counters (.*)$")

FILELIST = "dv/top/top.f"
TOP = "tb_top"


def tree_memory(root):
    """Resident kilobytes of a process and all its descendants, from /proc."""
    parents, sizes = {}, {}
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % name) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            with open("/proc/%s/statm" % name) as handle:
                pages = int(handle.read().split()[1])
        except (OSError, IndexError, ValueError):
            continue
        parents[int(name)] = int(fields[1])
        sizes[int(name)] = pages * os.sysconf("SC_PAGE_SIZE") // 1024
    total = 0
    for pid, size in sizes.items():
        node, depth = pid, 0
        while node and depth < 64:
            if node == root:
                total += size
                break
            node, depth = parents.get(node, 0), depth + 1
    return total


def build_locked(out, names, jobs, timeout, lock):
    """Build the compiled models of the run while holding the lock file, measuring the build's
    wall time and the peak memory of its processes together. A model whose command and files
    are unchanged is kept without taking the lock. Returns the problems, none when built."""
    problems = []
    for name in names:
        simulator = simulators.SIMULATORS[name]
        if simulator.build_weight == 0:
            continue
        test = run_tests.Test("build", FILELIST, TOP, 0, [], None, "")
        work_dir = run_tests.key_dir(out, simulator.name, test)
        log_path = os.path.join(work_dir, "build.log")
        sources, include_dirs, defines = [], [], []
        run_tests.expand_filelist(FILELIST, None, sources, include_dirs, defines)
        stamp = run_tests.build_stamp(simulator.build(sources, include_dirs, defines, TOP, work_dir, 1),
                                      sources, include_dirs)
        stamp_path = os.path.join(work_dir, "build.stamp")
        if run_tests.read_text(stamp_path) == stamp:
            print("regress: %s model kept from an earlier build" % simulator.name)
            continue
        with open(lock, "a") as handle:
            print("regress: waiting for %s" % lock)
            sys.stdout.flush()
            start = time.time()
            fcntl.flock(handle, fcntl.LOCK_EX)
            print("regress: holding %s after %.0f s" % (lock, time.time() - start))
            sys.stdout.flush()
            run_tests.clear(work_dir)
            command = simulator.build(sources, include_dirs, defines, TOP, work_dir, jobs)
            peak = [0]
            done = threading.Event()

            # the build's compile jobs run in a session of their own, so their memory is summed
            # from the process tree of this script
            def watch():
                while not done.wait(2.0):
                    peak[0] = max(peak[0], tree_memory(os.getpid()))
            watcher = threading.Thread(target=watch, daemon=True)
            watcher.start()
            status, timed_out, seconds = run_tests.run_command(command, log_path, timeout)
            done.set()
            watcher.join()
        print("regress: %s build %s in %.1f minutes, peak %.2f GB over its processes, log %s" % (
            simulator.name, "timed out" if timed_out else "ended with status %d" % status,
            seconds / 60.0, peak[0] / 1048576.0, os.path.relpath(log_path, ROOT)))
        sys.stdout.flush()
        if timed_out or status != 0:
            problems.append("%s build failed: %s" % (simulator.name, run_tests.last_error(log_path)))
            continue
        with open(stamp_path, "w") as handle:
            handle.write(stamp)
    return problems

def read_counters(log):
    counters = None
    try:
        with open(log, errors="replace") as handle:
            for line in handle:
                found = COUNTER_LINE.match(line.strip())
                if found:
                    counters = counters or {}
                    counters.update((name, int(value)) for name, value in
                                    (item.split("=", 1) for item in found.group(1).split()))
    except OSError:
        pass
    return counters


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=200, help="number of seeds")
    parser.add_argument("--first", type=int, default=1000, help="first seed")
    parser.add_argument("--cycles", type=int, default=6000, help="traffic cycles of each run")
    parser.add_argument("--sim", action="append",
                        help="simulator (repeatable, default the team simulator and optimized Verilator)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=3600.0, help="seconds a run may take")
    parser.add_argument("--build-timeout", type=float, default=7200.0)
    parser.add_argument("--lock", help="lock file held while the compiled models build")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "regress"))
    parser.add_argument("--report-only", action="store_true",
                        help="run nothing, and report the seeds whose logs are in --out, as for a stopped run")
    args = parser.parse_args()
    if args.seeds < 1:
        sys.exit("regress: --seeds must be at least 1")

    began = time.time()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    listing = os.path.join(out, "regress.list")
    seeds = list(range(args.first, args.first + args.seeds))
    limit = 20 * args.cycles + 60000
    profile_of = {"regress_%d" % seed: PROFILES[seed % len(PROFILES)][0] for seed in seeds}
    if args.report_only:
        return report(read_logs(out, seeds, args.sim or simulators.LONG_RUNS), profile_of, 0, None)
    with open(listing, "w") as handle:
        handle.write("# generated by dv/top/regress.py, one line a seed\n")
        for seed in seeds:
            knobs = PROFILES[seed % len(PROFILES)][1]
            merged = dict(COMMON, **knobs)
            handle.write("regress_%d %s %s %d +test=regress +cycles=%d +cycle_limit=%d %s\n"
                         % (seed, FILELIST, TOP, seed, args.cycles, limit,
                            " ".join("+%s=%d" % item for item in merged.items())))
    print("regress: seeds %d to %d, %d traffic cycles each, list %s" %
          (seeds[0], seeds[-1], args.cycles, os.path.relpath(listing, ROOT)))
    sys.stdout.flush()

    results = os.path.join(out, "results.json")
    if os.path.exists(results):
        os.remove(results)
    if args.lock:
        problems = build_locked(out, args.sim or simulators.LONG_RUNS, args.jobs,
                                args.build_timeout, args.lock)
        if problems:
            for problem in problems:
                print("regress: %s" % problem)
            print("0 passed, 1 failed")
            return 1
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--lists", listing,
               "--out", out, "--jobs", str(args.jobs), "--timeout", str(args.timeout),
               "--build-timeout", str(args.build_timeout),
               "--results", results, "--show", "^regress: [0-9]+ (groups|drop steps)"]
    for simulator in args.sim or simulators.LONG_RUNS:
        command += ["--sim", simulator]
    status = subprocess.run(command, cwd=ROOT).returncode

    if not os.path.exists(results):
        print("regress: the test runner wrote no results")
        print("0 passed, 1 failed")
        return 1
    with open(results) as handle:
        records = json.load(handle)
    return report(records, profile_of, status, began)


def read_logs(out, seeds, names):
    """Records of the seeds that have a log in out: passed with the pass line, failed with an
    error or the fail line, and unfinished otherwise."""
    records = []
    for name in names:
        for seed in seeds:
            test = run_tests.Test("regress_%d" % seed, FILELIST, TOP, seed, [], None, "")
            log = os.path.join(run_tests.key_dir(out, name, test), test.name + ".log")
            try:
                with open(log, errors="replace") as handle:
                    lines = [line.strip() for line in handle]
            except OSError:
                continue
            errors = [line for line in lines if line.startswith(("ERROR", "TEST FAILED", "%Error", "%Fatal"))]
            if run_tests.PASS_LINE in lines and not errors:
                state, message = "pass", ""
            elif errors:
                state, message = "fail", errors[0][:160]
            else:
                state, message = "unfinished", "no end in the log"
            records.append({"test": test.name, "simulator": name, "status": state,
                            "message": message, "log": os.path.relpath(log, ROOT)})
    return records


def report(records, profile_of, status, began):
    print("regress: seed results")
    failing = []
    for record in sorted(records, key=lambda item: (item["test"], item["simulator"])):
        seed = record["test"].split("_", 1)[1]
        line = "  seed %-6s %-8s %-10s %-6s %s" % (seed, profile_of.get(record["test"], "?"),
                                                  record["simulator"], record["status"].upper(),
                                                  record["message"])
        print(line.rstrip())
        if record["status"] != "pass":
            failing.append(record)
    for record in failing:
        print("regress: seed %s %s under %s, log %s" % (
            record["test"].split("_", 1)[1],
            "did not end" if record["status"] == "unfinished" else "fails",
            record["simulator"], record["log"]))

    # totals of every seed that printed its counters, failed or not
    missing = []
    for simulator in sorted(set(record["simulator"] for record in records)):
        totals = dict.fromkeys(COUNTERS + PRBS_COUNTERS + SEGMENT_COUNTERS + XLINK_COUNTERS, 0)
        counted = 0
        for record in records:
            if record["simulator"] != simulator:
                continue
            counters = read_counters(os.path.join(ROOT, record["log"]))
            if counters is None:
                continue
            counted += 1
            for name in totals:
                totals[name] += counters.get(name, 0)
        print("regress: counter totals under %s over %d seeds" % (simulator, counted))
        for name in totals:
            print("  %-16s %d" % (name, totals[name]))
            if totals[name] == 0 and name not in UNREACHABLE:
                missing.append("%s under %s" % (name, simulator))
    for item in missing:
        print("regress: counter %s is zero" % item)

    for simulator in sorted(set(record["simulator"] for record in records)):
        own = [record for record in records if record["simulator"] == simulator]
        unfinished = sum(1 for record in own if record["status"] == "unfinished")
        print("regress: %s %d passed, %d failed%s" % (
            simulator, sum(1 for record in own if record["status"] == "pass"),
            sum(1 for record in own if record["status"] not in ("pass", "unfinished")),
            ", %d without an end" % unfinished if unfinished else ""))
    if began is not None:
        print("regress: wall time %.1f minutes" % ((time.time() - began) / 60.0))
    passed = sum(1 for record in records if record["status"] == "pass")
    print("%d passed, %d failed" % (passed, len(records) - passed))
    return 1 if failing or status or missing else 0


if __name__ == "__main__":
    sys.exit(main())
