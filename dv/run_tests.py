#!/usr/bin/env python3
"""Run the tests of dv/*/tests.list under every simulator."""

import argparse
import concurrent.futures
import glob
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import simulators  # noqa: E402

PASS_LINE = "TEST PASSED"


class Test:
    def __init__(self, name, filelist, top, seed, plusargs, random_init, origin):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.random_init = random_init
        self.origin = origin


def read_tests(patterns, problems):
    tests = []
    seen = {}
    for pattern in patterns:
        for path in sorted(glob.glob(os.path.join(ROOT, pattern))):
            relative = os.path.relpath(path, ROOT)
            with open(path) as handle:
                for number, line in enumerate(handle, 1):
                    words = line.split("#", 1)[0].split()
                    if not words:
                        continue
                    where = "%s:%d" % (relative, number)
                    if len(words) < 4 or not words[3].isdigit():
                        problems.append((where, "expected NAME FILELIST TOP SEED [+plusarg ...]"))
                        continue
                    name, filelist, top, seed = words[:4]
                    if name in seen:
                        problems.append((where, "test %s is also listed at %s" % (name, seen[name])))
                        continue
                    seen[name] = where
                    plusargs = []
                    random_init = None
                    for word in words[4:]:
                        if word == "+random_init" or word.startswith("+random_init="):
                            random_init = word.partition("=")[2]
                        else:
                            plusargs.append(word)
                    tests.append(Test(name, filelist, top, int(seed), plusargs, random_init, where))
    return tests


def read_known_issues(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            if line.lstrip().startswith("#") or not line.strip():
                continue
            name, _, reason = line.strip().partition(" ")
            known[name] = reason.strip()
    return known


def expand_filelist(path, rtl_root, sources, include_dirs, defines, depth=0):
    if depth > 8:
        raise ValueError("file lists nest too deep at %s" % path)
    with open(os.path.join(ROOT, path)) as handle:
        words = []
        for line in handle:
            line = re.sub(r"//.*|#.*", "", line)
            words += line.split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            expand_filelist(words[index], rtl_root, sources, include_dirs, defines, depth + 1)
        elif word.startswith("+incdir+"):
            include_dirs += [resolve(part, rtl_root) for part in word[8:].split("+") if part]
        elif word.startswith("+define+"):
            defines += [part for part in word[8:].split("+") if part]
        else:
            sources.append(resolve(word, rtl_root))
        index += 1


def resolve(path, rtl_root):
    if rtl_root and (path == "rtl" or path.startswith("rtl/")):
        return os.path.join(rtl_root, path)
    return os.path.join(ROOT, path)


def run_command(command, log_path, timeout):
    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ %s\n" % " ".join(command))
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            log.write("%s\n" % error)
            return 127, False, time.time() - start
        try:
            status = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = -9
            timed_out = True
    return status, timed_out, time.time() - start


def last_error(log_path):
    try:
        with open(log_path, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return ""
    for line in lines:
        if re.search(r"error|fatal|assert", line, re.IGNORECASE) and not line.startswith("$ "):
            return line.strip()[:160]
    return lines[-1].strip()[:160] if lines else ""


def key_dir(out_dir, simulator, test):
    label = re.sub(r"[^A-Za-z0-9_.-]", "_", test.filelist) + "__" + test.top
    return os.path.join(out_dir, simulator, label)


def clear(work_dir, keep=()):
    if not os.path.isdir(work_dir):
        os.makedirs(work_dir)
        return
    for name in os.listdir(work_dir):
        if name in keep:
            continue
        path = os.path.join(work_dir, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        else:
            os.remove(path)


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def build_stamp(command, sources, include_dirs):
    digest = hashlib.sha256("\0".join(command).encode())
    files = [shutil.which(command[0]) or command[0]] + list(sources)
    for directory in include_dirs:
        if os.path.isdir(directory):
            files += sorted(os.path.join(directory, name) for name in os.listdir(directory))
    for path in files:
        if os.path.isfile(path):
            digest.update(path.encode() + b"\0")
            with open(path, "rb") as handle:
                digest.update(hashlib.sha256(handle.read()).digest())
    return digest.hexdigest()


def show_lines(log_path, pattern):
    if not pattern or not os.path.exists(log_path):
        return
    with open(log_path, errors="replace") as handle:
        for line in handle:
            if re.search(pattern, line):
                print("       %s" % line.rstrip())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lists", nargs="+", default=["dv/*/tests.list"])
    parser.add_argument("--sim", action="append", choices=sorted(simulators.SIMULATORS),
                        help="simulator to run (repeatable, default every one)")
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    parser.add_argument("--jobs", type=int, default=simulators.cores())
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a test may run")
    parser.add_argument("--build-timeout", type=float, default=2700.0)
    parser.add_argument("--rebuild", action="store_true",
                        help="build every model again, even one whose command and files are unchanged")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--rtl-root", help="folder whose rtl/ replaces the project's rtl/")
    parser.add_argument("--known-issues", default=os.path.join(ROOT, "dv", "known_issues.list"))
    parser.add_argument("--results", help="write the results as JSON to this file")
    parser.add_argument("--show", help="print the log lines of each test that match this pattern")
    args = parser.parse_args()

    problems = []
    tests = read_tests(args.lists, problems)
    if args.only:
        missing = set(args.only) - {test.name for test in tests}
        for name in sorted(missing):
            problems.append((name, "no such test"))
        tests = [test for test in tests if test.name in args.only]
    known = read_known_issues(args.known_issues)
    names = args.sim or simulators.ORDER
    chosen = [simulators.SIMULATORS[name] for name in names]
    out_dir = os.path.abspath(args.out)
    rtl_root = os.path.abspath(args.rtl_root) if args.rtl_root else None

    # build each file list and top once per simulator
    builds = {}
    for simulator in chosen:
        for test in tests:
            key = (simulator.name, test.filelist, test.top)
            if key not in builds:
                builds[key] = test
    build_results = {}

    # the top-level models build side by side and each of their compile jobs takes up to 2 GB at
    # -O1, so with several models each gets half the cores
    compiled = sum(1 for key in builds if simulators.SIMULATORS[key[0]].build_weight > 0)
    build_jobs = args.jobs if compiled < 2 else max(1, args.jobs // 2)

    def build(key):
        simulator = simulators.SIMULATORS[key[0]]
        test = builds[key]
        work_dir = key_dir(out_dir, simulator.name, test)
        log_path = os.path.join(work_dir, "build.log")
        sources, include_dirs, defines = [], [], []
        try:
            expand_filelist(test.filelist, rtl_root, sources, include_dirs, defines)
        except (OSError, ValueError) as error:
            clear(work_dir)
            with open(log_path, "w") as log:
                log.write("%s\n" % error)
            return "build error", str(error), None, 0.0
        absent = [source for source in sources if not os.path.exists(source)]
        if absent:
            clear(work_dir)
            message = "missing source %s" % os.path.relpath(absent[0], ROOT)
            with open(log_path, "w") as log:
                log.write(message + "\n")
            return "build error", message, None, 0.0
        if shutil.which(simulator.executable) is None:
            clear(work_dir)
            return "build error", "%s is not installed" % simulator.executable, None, 0.0
        command = simulator.build(sources, include_dirs, defines, test.top, work_dir, build_jobs)
        inputs = (sources, include_dirs, defines)

        # a model built from the same command and the same files is kept, with its build log,
        # whatever number of jobs built it
        stamp = build_stamp(simulator.build(sources, include_dirs, defines, test.top, work_dir, 1),
                            sources, include_dirs)
        stamp_path = os.path.join(work_dir, "build.stamp")
        if getattr(simulator, "reusable", False) and not args.rebuild and \
                read_text(stamp_path) == stamp:
            clear(work_dir, keep=("obj", "build.log", "build.stamp"))
            return "built", "", inputs, None
        clear(work_dir)
        status, timed_out, seconds = run_command(command, log_path, args.build_timeout)
        if timed_out:
            return "build error", "build timed out", None, seconds
        if status != 0:
            return "build error", last_error(log_path), None, seconds
        if hasattr(simulator, "prune"):
            simulator.prune(work_dir)
        with open(stamp_path, "w") as handle:
            handle.write(stamp)
        return "built", "", inputs, seconds

    def run(simulator, test):
        state, message, inputs, _ = build_results[(simulator.name, test.filelist, test.top)]
        work_dir = key_dir(out_dir, simulator.name, test)
        log_path = os.path.join(work_dir, test.name + ".log")
        if state != "built":
            return "build error", message, 0.0, os.path.join(work_dir, "build.log")
        sources, include_dirs, defines = inputs
        command = simulator.run(sources, include_dirs, defines, test.top, work_dir, test.seed,
                                test.plusargs, test.random_init)
        status, timed_out, seconds = run_command(command, log_path, args.timeout)
        if timed_out:
            return "timeout", "no end after %.0f s" % args.timeout, seconds, log_path
        with open(log_path, errors="replace") as handle:
            passed_line = any(line.strip() == PASS_LINE for line in handle)
        if status == 0 and passed_line:
            return "pass", "", seconds, log_path
        if status == 0:
            return "fail", "exit 0 without %s" % PASS_LINE, seconds, log_path
        return "fail", "exit %d: %s" % (status, last_error(log_path)), seconds, log_path

    passed = failed = 0
    known_failed = []
    known_passed = []
    records = []

    def report(simulator, test, state, message, seconds, log_path):
        nonlocal passed, failed
        listed = known.get(test.name, known.get("%s@%s" % (test.name, simulator.name)))
        records.append({"test": test.name, "simulator": simulator.name, "status": state,
                        "message": message, "seconds": round(seconds, 2),
                        "log": os.path.relpath(log_path, ROOT)})
        label = "%-28s %-10s" % (test.name, simulator.name)
        if state == "pass":
            passed += 1
            print("PASS   %s %6.1f s" % (label, seconds))
            show_lines(log_path, args.show)
            if listed is not None:
                known_passed.append(label)
        elif listed is not None:
            known_failed.append("%s %s (%s)" % (label, state, listed))
        else:
            failed += 1
            print("FAIL   %s %s: %s" % (label, state, message))
            print("       log: %s" % os.path.relpath(log_path, ROOT))
            show_lines(log_path, args.show)
        sys.stdout.flush()

    # the longest builds start first, and the tests of a build start as soon as it is built,
    # so that the other builds and tests fill the cores while the top-level models compile
    def weight(key):
        sources = []
        try:
            expand_filelist(key[1], rtl_root, sources, [], [])
        except (OSError, ValueError):
            pass
        return simulators.SIMULATORS[key[0]].build_weight, len(sources)

    order = sorted(builds, key=weight, reverse=True)
    pending = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for key in order:
            pending[pool.submit(build, key)] = ("build", key)
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                if kind == "build":
                    build_results[item] = future.result()
                    state, _, _, seconds = build_results[item]
                    if state == "built" and seconds is None:
                        print("KEPT   %-28s %s" % (item[2], item[0]))
                    elif state == "built":
                        print("BUILT  %-28s %-10s %6.1f s" % (item[2], item[0], seconds))
                    for test in tests:
                        if (test.filelist, test.top) == item[1:]:
                            simulator = simulators.SIMULATORS[item[0]]
                            pending[pool.submit(run, simulator, test)] = ("run",
                                                                          (simulator, test))
                else:
                    report(*item, *future.result())

    for where, message in problems:
        failed += 1
        print("FAIL   %s: %s" % (where, message))
    if not tests and not problems:
        failed += 1
        print("FAIL   no tests found in %s" % " ".join(args.lists))

    if known_failed or known_passed:
        print("known issues (dv/known_issues.list), not counted as failures:")
        for line in known_failed:
            print("  KNOWN  %s" % line)
        for line in known_passed:
            print("  KNOWN  %s passed although listed" % line)

    if args.results:
        with open(args.results, "w") as handle:
            json.dump(records, handle, indent=1)

    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
