#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run them against their tests.

run --checkers runs the rows of dv/checker_faults.tsv instead, each of which counts only when its
test fails with a message that names the row's checker assertion.
"""

import argparse
import concurrent.futures
import csv
import glob
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
SEED_FILE = os.path.join(ROOT, "dv", "mutants.seed")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test", "status"]
CHECKER_TABLE = os.path.join(ROOT, "dv", "checker_faults.tsv")
CHECKER_COLUMNS = ["id", "file", "line", "old", "new", "test", "assertion", "what"]
sys.path.insert(0, os.path.join(ROOT, "tools"))
import simulators  # noqa: E402

# unit: (RTL files, its tests)
UNITS = {
    "sync_reset": (["rtl/pho_sync_reset.sv"], "dv/top/tests.list"),
    "ram": (["rtl/pho_ram_1r1w.sv", "rtl/pho_ram_1p.sv"], "dv/ram/tests.list"),
    "ingress": (["rtl/pho_lane_ingress.sv"], "dv/deskew/tests.list"),
    "deskew": (["rtl/pho_deskew_*.sv"], "dv/deskew/tests.list"),
    "match": (["rtl/pho_lane_match*.sv"], "dv/match/tests.list"),
    "merge": (["rtl/pho_event_merge*.sv"], "dv/merge/tests.list"),
    "seq": (["rtl/pho_seq_*.sv"], "dv/seq/tests.list"),
    "trig_io": (["rtl/pho_trig_io.sv"], "dv/merge/tests.list"),
    "regs": (["rtl/pho_regs*.sv"], "dv/regs/tests.list"),
    "group": (["rtl/pho_destripe.sv", "rtl/pho_group_match*.sv"], "dv/group/tests.list"),
    "dict": (["rtl/pho_dict_top.sv", "rtl/pho_dict_hash.sv", "rtl/pho_dict_lookup*.sv"],
             "dv/dict/tests.list"),
    "dict_insert": (["rtl/pho_dict_insert*.sv"], "dv/dict_insert/tests.list"),
    "capture": (["rtl/pho_capture*.sv"], "dv/capture/tests.list"),
    "axi_dma": (["rtl/pho_axi_dma*.sv"], "dv/capture/tests.list"),
    "prbs": (["rtl/pho_prbs_*.sv"], "dv/prbs/tests.list"),
    "xlink": (["rtl/pho_xlink*.sv"], "dv/xlink/tests.list"),
}

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|import|"
    r"genvar|module|endmodule|package|endpackage|function|endfunction|task|endtask|for\s*\(|"
    r"always|initial|assert|assume|cover|property|endproperty|sequence|bind|`|\.|\)|end\b|begin\b|"
    r"default:\s*;|else\s*(begin)?\s*$|unique\s*$|endcase|endgenerate|generate)")
CONTROL = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|state|enable|_en\b|valid|ready|stop|armed|lock|"
                     r"done|busy|commit|count")

# fixed operator list, tried in this order of preference after the draw
OPERATORS = [
    "eq_to_ne", "ne_to_eq", "and_to_or", "or_to_and", "bitand_to_bitor", "bitor_to_bitand",
    "plus_one_to_minus_one", "plus_one_to_plus_zero", "lt_to_le", "gt_to_ge", "invert_condition",
    "swap_constant", "drop_enable_term", "invert_value",
]


def condition_span(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return start + 1, index
    return None


def assignment_rhs(text):
    match = re.search(r"(?<![=!<>])(<=|=)(?!=)\s*", text)
    if not match or text.rstrip()[-1:] != ";":
        return None
    return match.end(), len(text.rstrip()) - 1


def mutate(operator, text):
    """Return the mutated line, or None where the operator does not apply."""
    simple = {
        "eq_to_ne": (r" == ", " != "),
        "ne_to_eq": (r" != ", " == "),
        "and_to_or": (r" && ", " || "),
        "or_to_and": (r" \|\| ", " && "),
        "bitand_to_bitor": (r"(?<=[\w\)\]]) & (?=[\w\(~!{])", " | "),
        "bitor_to_bitand": (r"(?<=[\w\)\]]) \| (?=[\w\(~!{])", " & "),
        "plus_one_to_minus_one": (r"\+ (\d+'[bdh])?1\b", "- 1"),
        "plus_one_to_plus_zero": (r"\+ (\d+'[bdh])?1\b", "+ 0"),
        "lt_to_le": (r"(?<=\w|\)|\]) < (?=[\w(])", " <= "),
        "gt_to_ge": (r"(?<=\w|\)|\]) > (?=[\w(])", " >= "),
    }
    if operator in simple:
        pattern, replacement = simple[operator]
        if operator in ("lt_to_le", "gt_to_ge") and condition_span(text) is None and "?" not in text:
            return None
        new, count = re.subn(pattern, replacement, text, count=1)
        return new if count else None
    if operator == "invert_condition":
        span = condition_span(text)
        if span is None:
            return None
        start, end = span
        return text[:start] + "!(" + text[start:end] + ")" + text[end:]
    if operator == "swap_constant":
        for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0"), ("'0", "'1"), ("'1", "'0")):
            index = text.find(old)
            if index >= 0 and not (old.startswith("'") and index > 0 and text[index - 1].isalnum()):
                return text[:index] + new + text[index + len(old):]
        return None
    if operator == "drop_enable_term":
        span = condition_span(text) or assignment_rhs(text)
        if span is None:
            return None
        start, end = span
        body = text[start:end]
        depth = 0
        cut = None
        for index in range(len(body) - 3, -1, -1):
            character = body[index]
            if character == ")":
                depth += 1
            elif character == "(":
                depth -= 1
            elif depth == 0 and body[index:index + 4] == " && ":
                cut = index
                break
        if cut is None:
            return None
        return text[:start] + body[:cut] + text[end:]
    if operator == "invert_value":
        span = assignment_rhs(text)
        if span is None:
            return None
        start, end = span
        # an enumerated state or named constant has no inverse of its own type
        if NAMED_CONSTANT.match(text[start:end]):
            return None
        return text[:start] + "~(" + text[start:end] + ")" + text[end:]
    raise ValueError(operator)


def unit_files(unit):
    files = []
    for pattern in UNITS[unit][0]:
        files += sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, pattern)))
    return files


RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")
CONSTANT_VALUE = re.compile(r"^\s*(\d*'[bdh]?[0-9a-fA-F_]+|'[01]|'\{.*\}|\d+|[A-Z][A-Z0-9_]*)\s*$")
NAMED_CONSTANT = re.compile(r"^\s*[A-Z][A-Z0-9_]*\s*$")


def reset_lines(path):
    """Line numbers of the reset test of each register block and of the body of its branch."""
    numbers = set()
    depth = 0
    with open(os.path.join(ROOT, path)) as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0]
            if depth == 0:
                match = RESET_BRANCH.search(code)
                if match:
                    numbers.add(number)
                    depth = len(re.findall(r"\bbegin\b", code[match.end():]))
                continue
            # the branch ends at the end that closes its begin
            for token in re.findall(r"\b(begin|end)\b", code):
                depth += 1 if token == "begin" else -1
                if depth == 0:
                    break
            if depth > 0:
                numbers.add(number)
    return numbers


def changes_logic(code, reset):
    """A row changes logic when its line is outside reset and does more than load a constant."""
    if reset:
        return False
    span = assignment_rhs(code)
    if span is not None and condition_span(code) is None and "?" not in code:
        if CONSTANT_VALUE.match(code[span[0]:span[1]]):
            return False
    return True


def logic_operators(code):
    usable = [operator for operator in OPERATORS if mutate(operator, code)]
    logic = [operator for operator in usable if operator not in ("swap_constant", "invert_value")]
    return logic or usable


def changed_lines(path, since):
    """Line numbers of path that differ from revision since, all of them for a new file."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("git diff against %s failed: %s" % (since, result.stderr.strip()))
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    known = subprocess.run(["git", "cat-file", "-e", "%s:%s" % (since, path)], cwd=ROOT,
                           capture_output=True)
    if known.returncode != 0:
        with open(os.path.join(ROOT, path)) as handle:
            numbers = set(range(1, len(handle.read().splitlines()) + 1))
    return numbers


def candidate_lines(unit, since=None):
    """Candidate lines as (logic control, logic data, reset or constant) lists of path:line."""
    control, data, rest = [], [], []
    for path in unit_files(unit):
        allowed = changed_lines(path, since) if since else None
        in_block_comment = False
        resets = reset_lines(path)
        with open(os.path.join(ROOT, path)) as handle:
            for number, line in enumerate(handle, 1):
                text = line.rstrip("\n")
                if in_block_comment:
                    in_block_comment = "*/" not in text
                    continue
                if text.lstrip().startswith("/*"):
                    in_block_comment = "*/" not in text
                    continue
                code = text.split("//", 1)[0].rstrip()
                # generate branches are structure, not logic
                if not code.strip() or DECLARATION.match(code) or re.search(r"begin\s*:", code):
                    continue
                if not (re.search(r"(?<![=!<>])(<=|=)(?!=)", code) or condition_span(code)):
                    continue
                if not any(mutate(operator, code) for operator in OPERATORS):
                    continue
                if allowed is not None and number not in allowed:
                    continue
                entry = "%s:%d" % (path, number)
                if not changes_logic(code, number in resets):
                    rest.append(entry)
                elif CONTROL.search(code):
                    control.append(entry)
                else:
                    data.append(entry)
    return control, data, rest


def row_line(row):
    """Current line number of a row's text, or None where it is gone or not unique."""
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].split("//", 1)[0].strip() == row["old"]:
        return index + 1
    found = [number for number, line in enumerate(lines, 1)
             if line.split("//", 1)[0].strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def row_changes_logic(row):
    number = row_line(row)
    reset = bool(RESET_BRANCH.search(row["old"])) or \
        (number is not None and number in reset_lines(row["file"]))
    return changes_logic(row["old"], reset)


def read_table(path=TABLE, columns=COLUMNS):
    rows = []
    header = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                header.append(line)
                continue
            if line.startswith("id\t") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(columns, fields)))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as handle:
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]).replace("\t", " ") for column in COLUMNS) + "\n")


def random_source(label):
    with open(SEED_FILE, "rb") as handle:
        seed = handle.read().strip()
    os.makedirs(WORK, exist_ok=True)
    path = os.path.join(WORK, "random-%s.bin" % hashlib.sha256(seed + label.encode()).hexdigest()[:12])
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(seed + label.encode() + block.to_bytes(4, "big")).digest())
    return path, seed


def shuffle_pick(candidates, count, label):
    if count <= 0 or not candidates:
        return []
    source, _ = random_source(label)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(candidates) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def filelist_sources(path, depth=0):
    sources = set()
    if depth > 8 or not os.path.exists(os.path.join(ROOT, path)):
        return sources
    with open(os.path.join(ROOT, path)) as handle:
        words = re.sub(r"//.*|#.*", "", handle.read()).split()
    for index, word in enumerate(words):
        if index > 0 and words[index - 1] in ("-f", "-F"):
            sources |= filelist_sources(word, depth + 1)
        elif word not in ("-f", "-F") and not word.startswith("+"):
            sources.add(os.path.normpath(word))
    return sources


def first_test(unit):
    """The unit's first listed test whose build holds one of the unit's files."""
    path = os.path.join(ROOT, UNITS[unit][1])
    if not os.path.exists(path):
        return None
    files = set(unit_files(unit))
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 2 and files & filelist_sources(words[1]):
                return words[0]
    return None


def command_draw(args):
    if args.unit not in UNITS:
        sys.exit("unknown unit %s (one of %s)" % (args.unit, ", ".join(UNITS)))
    header, rows = read_table()
    test = args.test or first_test(args.unit)
    if test is None:
        sys.exit("unit %s has no test in %s" % (args.unit, UNITS[args.unit][1]))
    taken = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    control, data, rest = candidate_lines(args.unit, args.since)
    control = [entry for entry in control if entry not in taken]
    data = [entry for entry in data if entry not in taken]
    rest = [entry for entry in rest if entry not in taken]
    drawn = sum(1 for row in rows if row["unit"] == args.unit)
    # logic lines first, half of them control where there are enough; reset and constant lines
    # only once the logic lines are used up
    logic_count = min(len(control) + len(data), args.count)
    control_count = min(len(control), (logic_count + 1) // 2)
    data_count = min(len(data), logic_count - control_count)
    control_count = min(len(control), logic_count - data_count)
    rest_count = min(len(rest), args.count - control_count - data_count)
    picks = shuffle_pick(control, control_count, "%s-control-%d" % (args.unit, drawn))
    picks += shuffle_pick(data, data_count, "%s-data-%d" % (args.unit, drawn))
    picks += shuffle_pick(rest, rest_count, "%s-reset-%d" % (args.unit, drawn))
    _, seed = random_source("operators")
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for entry in picks:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0].rstrip()
        usable = logic_operators(code) if changes_logic(code, int(number) in reset_lines(path)) \
            else [operator for operator in OPERATORS if mutate(operator, code)]
        digest = hashlib.sha256(seed + entry.encode()).digest()
        operator = usable[digest[0] % len(usable)]
        rows.append({
            "id": "M%03d" % next_id, "unit": args.unit, "file": path, "line": number,
            "operator": operator, "old": code.strip(), "new": mutate(operator, code).strip(),
            "test": test, "status": "pending",
        })
        print("M%03d %s:%s %s" % (next_id, path, number, operator))
        next_id += 1
    write_table(header, rows)
    print("%d rows drawn for %s (%d logic control, %d logic data, %d reset or constant)" %
          (len(picks), args.unit, control_count, data_count, rest_count))


def command_summary(args):
    _, rows = read_table()
    short = 0
    for unit in UNITS:
        mine = [row for row in rows if row["unit"] == unit]
        logic = [row["id"] for row in mine if row_changes_logic(row)]
        missing = len(mine) < 3 or len(logic) < 2
        short += missing
        print("%-12s %2d rows, %2d change logic (%s)%s" % (unit, len(mine), len(logic),
                                                         " ".join(logic) or "none",
                                                         "  SHORT" if missing else ""))
    print("%d units short of three rows with two that change logic" % short)
    return 1 if short else 0


def command_activate(args):
    header, rows = read_table()
    changed = 0
    for row in rows:
        if row["unit"] in args.units and row["status"] == "pending":
            row["status"] = "active"
            changed += 1
    write_table(header, rows)
    print("%d rows made active" % changed)


def apply_mutant(row, copy_root):
    path = os.path.join(copy_root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != row["old"]:
        found = [number for number, line in enumerate(lines)
                 if line.split("//", 1)[0].strip() == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def names_assertion(log, assertion):
    """The report of a failure of the named assertion in the log, or None. The team simulator
    gives the assertion's scope on the line after the failure, Verilator on the same line."""
    pattern = re.compile(r"\b%s\b" % re.escape(assertion))
    failure = re.compile(r"assert\w* fail|fail\w* assert", re.IGNORECASE)
    try:
        with open(log, errors="replace") as handle:
            lines = [line.strip() for line in handle if not line.startswith("$ ")]
    except OSError:
        return None
    for index, line in enumerate(lines):
        if not failure.search(line):
            continue
        report = " ".join(lines[index:index + 2])
        if pattern.search(report):
            return report[:240]
    return None


def run_one(row, timeout):
    folder = os.path.join(WORK, row["id"])
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    if not apply_mutant(row, folder):
        return row, "line gone", "the line is no longer in %s" % row["file"]
    results = os.path.join(folder, "results.json")
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--only", row["test"],
               "--sim", simulators.TEAM, "--jobs", "1", "--rtl-root", folder,
               "--out", os.path.join(folder, "tests"), "--timeout", str(timeout),
               "--known-issues", os.devnull, "--results", results]
    subprocess.run(command, cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    try:
        return judge(row, results)
    finally:
        prune_copy(os.path.join(folder, "tests"))


def judge(row, results):
    try:
        with open(results) as handle:
            records = json.load(handle)
    except OSError:
        return row, "error", "the test runner wrote no results"
    except ValueError as error:
        return row, "error", "the results of the test runner do not read: %s" % error
    if not records:
        return row, "error", "test %s not found" % row["test"]
    status = records[0]["status"]
    verdict = {"pass": "survived", "fail": "killed", "timeout": "timeout",
               "build error": "build error"}[status]
    if verdict == "killed" and row.get("assertion"):
        named = names_assertion(os.path.join(ROOT, records[0]["log"]), row["assertion"])
        if named is None:
            return row, "not named", "the test failed without a failure of %s (%s)" % (
                row["assertion"], records[0]["message"])
        return row, verdict, named
    return row, verdict, records[0]["message"]


def prune_copy(tests):
    """Keep the logs of a mutant's run and delete its simulator caches, which take up to 600 MB
    a copy."""
    for directory, _, names in os.walk(tests, topdown=False):
        for name in names:
            if not name.endswith(".log"):
                os.remove(os.path.join(directory, name))
        if not os.listdir(directory):
            os.rmdir(directory)


def read_known():
    known = {}
    path = os.path.join(ROOT, "dv", "known_issues.list")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.lstrip().startswith("#"):
                    name, _, reason = line.strip().partition(" ")
                    known[name] = reason.strip()
    return known


def command_copy(args):
    _, rows = read_table()
    chosen = [row for row in rows if row["id"] == args.id]
    if not chosen:
        sys.exit("no such mutant: %s" % args.id)
    folder = os.path.abspath(args.folder)
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    if not apply_mutant(chosen[0], folder):
        sys.exit("the line of %s is no longer in %s" % (args.id, chosen[0]["file"]))
    print("%s applied to %s" % (args.id, os.path.join(folder, "rtl")))
    return 0


def command_run(args):
    if args.checkers:
        _, rows = read_table(CHECKER_TABLE, CHECKER_COLUMNS)
    else:
        _, rows = read_table()
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in chosen}
        if missing:
            sys.exit("no such mutant: %s" % " ".join(sorted(missing)))
    elif args.active:
        chosen = [row for row in rows if row["status"] == "active"]
    else:
        chosen = rows
    known = read_known()
    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.timeout) for row in chosen]
        for future in futures:
            row, verdict, message = future.result()
            if args.checkers:
                label = "%s %s:%s (%s)" % (row["id"], row["file"], row["line"], row["what"])
            else:
                label = "%s %-10s %s:%s %s" % (row["id"], row["unit"], row["file"], row["line"],
                                                row["operator"])
            if verdict == "killed" and args.checkers:
                killed += 1
                print("CAUGHT    %s by %s in %s" % (label, row["assertion"], row["test"]))
                print("          %s" % message)
            elif verdict == "killed":
                killed += 1
                print("KILLED    %s by %s" % (label, row["test"]))
            elif row["id"] in known:
                print("KNOWN     %s %s (%s)" % (label, verdict, known[row["id"]]))
            else:
                failed += 1
                note = {"build error": "does not build, so the row leaves the table",
                        "line gone": "the row leaves the table"}.get(verdict, message)
                print("%-9s %s: %s" % (verdict.upper(), label, note))
            sys.stdout.flush()
    print("%d passed, %d failed" % (killed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw = commands.add_parser("draw", help="add N rows for a unit")
    draw.add_argument("unit")
    draw.add_argument("count", type=int)
    draw.add_argument("--test", help="test that must catch them (default: the unit's first test)")
    draw.add_argument("--since", help="draw only from lines added or changed since this revision")
    copy = commands.add_parser("copy", help="apply one row to a copy of rtl/ in FOLDER, for a proof")
    copy.add_argument("id")
    copy.add_argument("folder")
    commands.add_parser("summary", help="rows per unit, and how many change logic")
    activate = commands.add_parser("activate", help="let make mutants-ci run a unit's rows")
    activate.add_argument("units", nargs="+")
    run = commands.add_parser("run", help="run mutants on copies of rtl/")
    run.add_argument("ids", nargs="*")
    run.add_argument("--active", action="store_true", help="only rows whose status is active")
    run.add_argument("--checkers", action="store_true",
                     help="the rows of dv/checker_faults.tsv, each caught only by its assertion")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--timeout", type=float, default=300.0)
    args = parser.parse_args()
    if args.command == "draw":
        command_draw(args)
    elif args.command == "activate":
        command_activate(args)
    elif args.command == "copy":
        return command_copy(args)
    elif args.command == "summary":
        return command_summary(args)
    else:
        return command_run(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
