#!/usr/bin/env python3

import gzip
import os
import re
import sys

GROUP = re.compile(r"\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
KEY_ATTRIBUTES = ("related_pin", "timing_type", "timing_sense", "when")


def read_lines(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read().splitlines(keepends=True)


def timing_groups(lines):
    """Yield (first line, last line, key) for every timing group of a pin."""
    stack = []
    cell = pin = None
    start = None
    attributes = {}
    for number, line in enumerate(lines):
        match = GROUP.match(line)
        if match:
            kind, name = match.group(1), match.group(2).strip().strip('"')
            stack.append(kind)
            if kind == "cell" and len(stack) == 2:
                cell = name
            elif kind == "pin" and len(stack) == 3:
                pin = name
            elif kind == "timing" and len(stack) == 4:
                start, attributes = number, {}
            continue
        if line.rstrip().endswith("}"):
            if not stack:
                raise SystemExit(f"liberty_match: unbalanced braces at line {number + 1}")
            if stack.pop() == "timing" and len(stack) == 3:
                key = (cell, pin) + tuple(attributes.get(name, "") for name in KEY_ATTRIBUTES)
                yield start, number, key
            continue
        if len(stack) == 4 and stack[-1] == "timing":
            match = ATTRIBUTE.match(line)
            if match:
                attributes[match.group(1)] = match.group(2).strip()
    if stack:
        raise SystemExit("liberty_match: the file ends inside a group")


def main():
    if len(sys.argv) != 4:
        raise SystemExit("usage: liberty_match.py LINKED.lib OTHER.lib OUT.lib")
    linked_path, other_path, out_path = sys.argv[1:]

    linked = {key for _, _, key in timing_groups(read_lines(linked_path))}
    cells = {key[0] for key in linked}
    lines = read_lines(other_path)

    # Groups of cells that the linked file does not hold stay as they are
    dropped = []
    keep = [True] * len(lines)
    for start, end, key in timing_groups(lines):
        if key[0] in cells and key not in linked:
            dropped.append(key)
            for number in range(start, end + 1):
                keep[number] = False

    temporary = out_path + ".part"
    with open(temporary, "w") as handle:
        handle.writelines(line for line, kept in zip(lines, keep) if kept)
    os.replace(temporary, out_path)

    with open(out_path + ".dropped", "w") as handle:
        for cell, pin, related, kind, sense, when in dropped:
            handle.write(f"{cell} {related} to {pin} {kind} {sense} when '{when}'\n")
    print(f"liberty_match: {len(dropped)} timing groups dropped from {os.path.basename(other_path)}",
          file=sys.stderr)


if __name__ == "__main__":
    main()
