#!/usr/bin/env python3
"""Run the SymbiYosys proofs and the planted faults that each proof must catch."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
RTL = os.path.join(ROOT, "rtl")

sys.path.insert(0, HERE)
from jobs import PROOFS, FAULTS  # noqa: E402


def sby_text(proof, sources, mode, engine, depth, timeout, extra_params=None):
    values = dict(proof.get("params", {}), **(extra_params or {}))
    params = " ".join(f"-G {key}={value}" for key, value in values.items())
    names = " ".join(os.path.basename(path) for path in sources)
    lines = [
        "[options]",
        f"mode {mode}",
        f"depth {depth}",
        f"timeout {timeout}",
        "",
        "[engines]",
        engine,
        "",
        "[script]",
        f"read_slang {params} --top {proof['top']} {names}",
        f"prep -top {proof['top']}",
        "",
        "[files]",
    ]
    lines += sources
    return "\n".join(lines) + "\n"


def sources_of(proof, replaced=None):
    sources = []
    for name in proof["rtl"]:
        path = os.path.join(RTL, name)
        if replaced and name in replaced:
            path = replaced[name]
        sources.append(path)
    sources.append(os.path.join(HERE, proof["wrapper"]))
    return sources


def failed_labels(workdir, wrapper):
    """Names of the assertions that a counterexample breaks, from the lines sby reports."""
    log = os.path.join(workdir, "logfile.txt")
    wrapper_lines = open(os.path.join(HERE, wrapper)).read().splitlines()
    labels = set()
    if not os.path.exists(log):
        return labels
    for line in open(log):
        match = re.search(r"failed assertion .* at (\S+?)\.sv:(\d+)\.", line)
        if not match:
            continue
        if os.path.basename(match.group(1)) + ".sv" != wrapper:
            labels.add(f"{match.group(1)}.sv:{match.group(2)}")
            continue
        number = int(match.group(2)) - 1
        for back in range(number, max(number - 12, -1), -1):
            found = re.search(r"\b(a_\w+)\s*:", wrapper_lines[back])
            if found:
                labels.add(found.group(1))
                break
        else:
            labels.add(f"{wrapper}:{number + 1}")
    return labels


def run_sby(workdir, text, limit):
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    os.makedirs(os.path.dirname(workdir), exist_ok=True)
    sby_file = workdir + ".sby"
    with open(sby_file, "w") as handle:
        handle.write(text)
    start = time.time()
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        subprocess.run(["sby", "-f", "-d", workdir, sby_file], stdout=subprocess.DEVNULL,
                       stderr=subprocess.STDOUT, timeout=limit + 60, env=env, check=False)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.time() - start
    status_file = os.path.join(workdir, "status")
    status = "ERROR"
    if os.path.exists(status_file):
        words = open(status_file).read().split()
        if words:
            status = words[0]
    return status, time.time() - start


def run_proof(proof, out):
    workdir = os.path.join(out, proof["name"])
    text = sby_text(proof, sources_of(proof), proof["mode"], proof["engine"], proof["depth"],
                    proof["timeout"])
    status, seconds = run_sby(workdir, text, proof["timeout"])
    passed = status == "PASS"
    detail = f"{proof['kind']}, {seconds:.0f} s"
    if not passed:
        labels = failed_labels(workdir, proof["wrapper"])
        if labels:
            detail += ", fails " + " ".join(sorted(labels))
        detail += f", log {os.path.relpath(workdir, ROOT)}/logfile.txt"
    return passed, f"proof {proof['name']}: {status} ({detail})"


def run_fault(fault, out):
    proof = next(p for p in PROOFS if p["name"] == fault["proof"])
    folder = os.path.join(out, "faults", fault["name"])
    os.makedirs(folder, exist_ok=True)
    text = open(os.path.join(RTL, fault["file"])).read()
    finds = fault["find"] if isinstance(fault["find"], list) else [fault["find"]]
    replaces = fault["replace"] if isinstance(fault["replace"], list) else [fault["replace"]]
    for find, replace in zip(finds, replaces):
        if text.count(find) != 1:
            return False, (f"fault {fault['name']}: ERROR (the text to change occurs "
                           f"{text.count(find)} times in {fault['file']})")
        text = text.replace(find, replace)
    copy = os.path.join(folder, fault["file"])
    with open(copy, "w") as handle:
        handle.write(text)
    engine = fault.get("engine", "smtbmc yices")
    mode = fault.get("mode", proof["mode"])
    depth = fault.get("depth", proof["depth"])
    # the invariants only serve the induction, so a fault is judged by the named property alone
    text = sby_text(proof, sources_of(proof, {fault["file"]: copy}), mode, engine, depth,
                    fault.get("timeout", proof["timeout"]), {"INVARIANTS": 0} if proof.get("invariants") else {})
    workdir = os.path.join(folder, "sby")
    status, seconds = run_sby(workdir, text, fault.get("timeout", proof["timeout"]))
    labels = failed_labels(workdir, proof["wrapper"])
    wanted = fault["caught_by"] if isinstance(fault["caught_by"], list) else [fault["caught_by"]]
    caught = status == "FAIL" and any(name in labels for name in wanted)
    verdict = "caught" if caught else "NOT CAUGHT"
    seen = " ".join(sorted(labels)) if labels else "no counterexample"
    return caught, (f"fault {fault['name']}: {verdict} by {' or '.join(wanted)} "
                    f"({fault['what']}; {status}, {seen}, {seconds:.0f} s)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", help="proof names, with their faults")
    parser.add_argument("--no-faults", action="store_true")
    parser.add_argument("--faults", nargs="*", help="fault names to run, the slow ones included")
    parser.add_argument("--slow", action="store_true",
                        help="also run the faults whose counterexample is too deep for the budget")
    args = parser.parse_args()

    if shutil.which("sby") is None or shutil.which("yosys") is None:
        print("formal: sby and yosys must be on PATH")
        print("0 passed, 1 failed")
        return 1

    proofs = [p for p in PROOFS if not args.only or p["name"] in args.only]
    names = {p["name"] for p in proofs}
    faults = [] if args.no_faults else [
        f for f in FAULTS if f["proof"] in names and (args.slow or not f.get("slow"))]
    if args.faults is not None:
        proofs = []
        faults = [f for f in FAULTS if f["name"] in args.faults]
    skipped = [f for f in FAULTS if f["proof"] in names and f.get("slow") and f not in faults]
    os.makedirs(args.out, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, p, args.out) for p in proofs]
        futures += [pool.submit(run_fault, f, args.out) for f in faults]
        for future in futures:
            passed, line = future.result()
            print(line, flush=True)
            results.append(passed)

    for fault in skipped:
        print(f"fault {fault['name']}: NOT SHOWN, not run (its counterexample needs "
              f"{fault['depth']} cycles, beyond this target's time budget: {fault['slow']})")
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
