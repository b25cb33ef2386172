#!/usr/bin/env python3
"""Print chosen signals of a counterexample trace, one row per clock cycle."""

import re
import sys


def main():
    path, names = sys.argv[1], sys.argv[2:]
    ids = {}
    scope = []
    rows = []
    values = {}
    time = None
    for line in open(path):
        line = line.strip()
        if line.startswith("$scope"):
            scope.append(line.split()[2])
        elif line.startswith("$upscope"):
            scope.pop()
        elif line.startswith("$var"):
            parts = line.split()
            full = ".".join(scope[1:] + [parts[4]])
            for name in names:
                if full == name:
                    ids.setdefault(parts[3], name)
        elif line.startswith("#"):
            if time is not None:
                rows.append((time, dict(values)))
            time = int(line[1:])
        elif line.startswith("b"):
            value, code = line[1:].split()
            if code in ids:
                values[ids[code]] = hex(int(value, 2)) if "x" not in value else value
        elif line and line[0] in "01xz" and line[1:] in ids:
            values[ids[line[1:]]] = line[0]
    rows.append((time, dict(values)))
    print("time " + " ".join(names))
    last = None
    for time, row in rows:
        text = " ".join(str(row.get(name, "-")) for name in names)
        if text != last:
            print(f"{time} {text}")
            last = text


if __name__ == "__main__":
    main()
