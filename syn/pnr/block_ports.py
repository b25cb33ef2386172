#!/usr/bin/env python3
"""Check the block ports that config.mk lists for each layout part against the top's RTL.

A part's port is a block port when the top connects it to one of its own ports, straight or
through its assigns, and not to another part. config.mk lists these for each part as
PNR_BLOCK_PORTS_<module>, by the part's port names, and the constraints time them from the clk
port. The check fails when a list differs from what the top connects, so that a changed top
cannot leave a block port timed as a port between parts.
"""

import argparse
import re
import sys

IDENT = r"[A-Za-z_]\w*"


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def top_ports(text):
    # the ANSI header: every declaration up to the closing ");" ends with its name
    header = re.search(r"\)\s*\((.*?)\);", text, flags=re.S)
    if not header:
        sys.exit("block ports: no port list in the top")
    ports = {}
    for declaration in header.group(1).split(","):
        words = declaration.split()
        if words and words[0] in ("input", "output", "inout"):
            ports[re.findall(IDENT, declaration)[-1]] = words[0]
    return ports


def base(expression):
    # the signal an expression names, without its selects and fields; None for a constant
    match = re.match(r"\s*(" + IDENT + r")", expression)
    return match.group(1) if match else None


def instances(text, modules):
    # the named connections of each instance of a listed module, by instance
    found = []
    pattern = re.compile(r"\b(" + IDENT + r")(?:\s+|\s*#\s*\((?:[^()]|\([^()]*\))*\)\s*)(" + IDENT
                         + r")\s*\(((?:[^;])*?)\)\s*;", flags=re.S)
    for match in pattern.finditer(text):
        module, name, body = match.groups()
        if module not in modules:
            continue
        connections = {}
        for port, expression in re.findall(r"\.(" + IDENT + r")\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", body):
            connections[port] = expression
        found.append((module, name, connections))
    return found


def aliases(text):
    # the top's assigns between two signals, as pairs of their names
    pairs = []
    for left, right in re.findall(r"\bassign\s+([^=;]+?)\s*=\s*([^;]+);", text):
        if base(left) and base(right):
            pairs.append((base(left), base(right)))
    return pairs


def derive(top_path, modules):
    text = strip_comments(open(top_path).read())
    ports = top_ports(text)
    links = {}
    for left, right in aliases(text):
        links.setdefault(left, set()).add(right)
        links.setdefault(right, set()).add(left)

    def reached(signal):
        # the top's ports that a signal reaches through the assigns
        seen, pending = set(), [signal]
        while pending:
            name = pending.pop()
            if name not in seen:
                seen.add(name)
                pending.extend(links.get(name, ()))
        return {name for name in seen if name in ports}

    users = {}
    found = instances(text, modules)
    for module, name, connections in found:
        for port, expression in connections.items():
            if base(expression):
                users.setdefault(base(expression), set()).add((module, port))

    derived, errors = {}, []
    for module, name, connections in found:
        ours = derived.setdefault(module, {})
        for port, expression in connections.items():
            signal = base(expression)
            pins = reached(signal) if signal else set()
            pins.discard("clk")
            if pins and any(ports[pin] != "input" for pin in pins):
                # an output of the block may be read by another part as well, which the text of
                # the top cannot tell from the driver
                others = {user for user in users.get(signal, ()) if user != (module, port)}
                if others:
                    errors.append("%s.%s drives the block's %s and reaches %s too; extend this check"
                                  % (module, port, " ".join(sorted(pins)), " ".join(
                                      "%s.%s" % user for user in sorted(others))))
            block = bool(pins)
            if ours.get(port, block) != block:
                errors.append("%s.%s meets the block's ports in one instance and not in another"
                              % (module, port))
            ours[port] = ours.get(port, False) or block
    return {module: {port for port, block in ours.items() if block} for module, ours in derived.items()}, errors


def listed(config_path):
    lists = {}
    with open(config_path) as handle:
        text = handle.read().replace("\\\n", " ")
    for line in text.splitlines():
        match = re.match(r"PNR_BLOCK_PORTS_(" + IDENT + r")\s*=(.*)$", line)
        if match:
            lists[match.group(1)] = set(match.group(2).split())
    return lists


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True, help="the layout's config.mk")
    parser.add_argument("--top", required=True, help="RTL of the top")
    parser.add_argument("--parts", required=True, help="the modules laid out as parts")
    args = parser.parse_args()
    parts = args.parts.split()
    lists = listed(args.config)
    derived, errors = derive(args.top, set(parts))
    for module in sorted(set(lists) - set(parts)):
        errors.append("%s lists block ports of %s, which is no layout part" % (args.config, module))
    for module in parts:
        if module not in derived:
            errors.append("%s is no instance of %s" % (module, args.top))
            continue
        have, want = lists.get(module, set()), derived[module]
        if have - want:
            errors.append("PNR_BLOCK_PORTS_%s names %s, which the top does not connect to its own ports"
                          % (module, " ".join(sorted(have - want))))
        if want - have:
            errors.append("PNR_BLOCK_PORTS_%s lacks %s, which the top connects to its own ports"
                          % (module, " ".join(sorted(want - have))))
    for error in errors:
        print("block ports: %s" % error)
    if errors:
        print("block ports: FAILED, the lists of %s do not match %s" % (args.config, args.top))
        return 1
    print("block ports: the lists of %s match %s (%s)" % (args.config, args.top, ", ".join(
        "%s %d" % (module, len(derived[module])) for module in parts if derived[module])))
    return 0


if __name__ == "__main__":
    sys.exit(main())
