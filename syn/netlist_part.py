#!/usr/bin/env python3
"""Cut one part out of a hierarchical netlist for an equivalence proof.

A block is written with every module below it, under the name of its source module. The top is
written alone, and its instances of the blocks take the names of the black boxes of the reference.
"""

import argparse
import re
import sys


def read_modules(path):
    modules = {}
    order = []
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            match = re.match(r"module\s+(\\\S+|[\w$]+)\s*\(", line)
            if match and name is None:
                name = match.group(1).lstrip("\\")
                lines = [line]
                continue
            if name is not None:
                lines.append(line)
                if line.strip() == "endmodule":
                    modules[name] = lines
                    order.append(name)
                    name = None
    if name is not None:
        sys.exit("netlist part: module %s of %s has no end" % (name, path))
    return modules, order


def instances(lines, names):
    found = []
    for line in lines[1:]:
        match = re.match(r"\s+(\\\S+|[\w$]+)\s+\S", line)
        if match and match.group(1).lstrip("\\") in names:
            found.append(match.group(1).lstrip("\\"))
    return found


def base_name(name):
    return re.sub(r"(__[0-9a-f]+)?(\$v?\d+)?$", "", name)


def builds_of(block, modules):
    return [name for name in modules if base_name(name) == block]


def rename_definition(lines, old, new):
    head = re.sub(r"^module\s+\\?" + re.escape(old) + r"\s*\(", "module %s(" % new, lines[0])
    return [head] + lines[1:]


def rename_instance(line, old, new):
    return re.sub(r"^(\s+)\\?" + re.escape(old) + r"(\s)", r"\g<1>%s\g<2>" % new, line)


def write_block(modules, order, block, out):
    builds = builds_of(block, modules)
    if len(builds) != 1:
        sys.exit("netlist part: %d builds of %s (%s), one expected" % (len(builds), block, " ".join(builds)))
    wanted = set()
    pending = [builds[0]]
    while pending:
        name = pending.pop()
        if name not in wanted:
            wanted.add(name)
            pending.extend(instances(modules[name], modules))
    for name in order:
        if name in wanted:
            lines = modules[name]
            if name == builds[0]:
                lines = rename_definition(lines, name, block)
            out.writelines(lines)


def box_names(path):
    boxes = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"module\s+([\w$]+)\s*\(", line)
            if match:
                boxes.setdefault(base_name(match.group(1)), []).append(match.group(1))
    return boxes


def write_top(modules, top, blocks, boxes, out):
    if top not in modules:
        sys.exit("netlist part: no module %s" % top)
    renames = {}
    for block in blocks:
        builds = builds_of(block, modules)
        if len(builds) != 1:
            sys.exit("netlist part: %d builds of %s, one expected" % (len(builds), block))
        if len(boxes.get(block, [])) != 1:
            sys.exit("netlist part: %d black boxes of %s in the reference, one expected"
                     % (len(boxes.get(block, [])), block))
        renames[builds[0]] = boxes[block][0]
    used = set(instances(modules[top], modules))
    outside = used - set(renames)
    if outside:
        sys.exit("netlist part: the top holds modules that are not blocks: %s" % " ".join(sorted(outside)))
    missing = set(renames) - used
    if missing:
        sys.exit("netlist part: the top holds no instance of %s" % " ".join(sorted(missing)))
    for line in modules[top]:
        for old, new in renames.items():
            line = rename_instance(line, old, new)
        out.write(line)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--block", help="source module of the block to write")
    parser.add_argument("--top", help="top to write, with the blocks as black boxes")
    parser.add_argument("--blocks", default="", help="source modules of the blocks under the top")
    parser.add_argument("--boxes", help="black boxes of the reference of the top")
    args = parser.parse_args()
    modules, order = read_modules(args.netlist)
    with open(args.output, "w") as out:
        if args.block:
            write_block(modules, order, args.block, out)
        elif args.top and args.boxes:
            write_top(modules, args.top, args.blocks.split(), box_names(args.boxes), out)
        else:
            sys.exit("netlist part: give --block, or --top with --boxes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
