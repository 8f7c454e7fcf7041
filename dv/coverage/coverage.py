#!/usr/bin/env python3
"""Merges simulator coverage files and checks line, branch and cover point goals."""
import argparse
import collections
import glob
import re
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01']*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME = re.compile(r"``((?:c|cg|cov)_[A-Za-z0-9_.\[\]]+)``")


def read_points(paths):
    points = collections.Counter()
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                line = line.rstrip("\n")
                if not line or line.startswith("#"):
                    continue
                match = POINT.match(line)
                if not match:
                    sys.exit(f"coverage: unparsed line {number} of {path}")
                fields = dict(FIELD.findall(match.group(1)))
                if "t" not in fields or "f" not in fields:
                    sys.exit(f"coverage: point without type or file at line {number} of {path}")
                key = (fields["t"], fields["f"], fields.get("l", "0"), fields.get("n", "0"),
                       fields.get("o", ""), fields.get("h", ""), fields.get("S", ""))
                points[key] += int(match.group(2))
    return points


def read_listed(path, pattern):
    """Returns {key: reason} for the lines of a list of FILE:LINE or known-issue keys."""
    listed = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            key, _, reason = line.partition(" ")
            if not re.fullmatch(pattern, key) or not reason.strip():
                sys.exit(f"coverage: line {number} of {path} needs a key and a reason")
            listed[key] = reason.strip()
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", action="append", required=True, help="folder of coverage data files")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known", help="known-issues list, keys target:NAME and cover:NAME")
    parser.add_argument("--missed", help="file to list every point not reached")
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    files = sorted(path for folder in args.dir for path in glob.glob(f"{folder}/*.dat"))
    if not files:
        sys.exit("coverage: no coverage data files, did the tests run with COVERAGE=1?")
    points = read_points(files)
    excluded = read_listed(args.exclude, r".+:\d+")
    known = {}
    if args.known:
        known = {key: reason for key, reason in read_listed(args.known, r"\w+:\S+").items()
                 if key.startswith(("target:", "cover:"))}
    applied = []
    failed = False

    # LINE AND BRANCH POINTS
    # A point is one source location of rtl/ summed over instances and runs. The
    # macro models stand in for PDK parts and are left out.
    merged = collections.Counter()
    spans = {}
    for (kind, file_name, line, column, other, _, span), count in points.items():
        if kind in ("line", "branch") and file_name.startswith("rtl/") \
                and not file_name.startswith("rtl/macros/"):
            merged[(kind, file_name, int(line), int(column), other)] += count
            spans[(kind, file_name, int(line), int(column), other)] = span
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    used_exclusions = set()
    reached_exclusions = set()
    missed = []
    for point, count in sorted(merged.items()):
        kind, file_name, line = point[:3]
        where = f"{file_name}:{line}"
        if where in excluded:
            used_exclusions.add(where)
            if count:
                reached_exclusions.add(where)
            continue
        per_file[file_name][kind][1] += 1
        per_file[file_name][kind][0] += count > 0
        if not count:
            missed.append(f"{where} {kind} {point[4]} column {point[3]} lines {spans[point] or line}")

    def percent(hit, total):
        return f"{100.0 * hit / total:5.1f}%" if total else "    -"

    totals = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'file':32} {'lines':>18} {'branches':>18}")
    for file_name in sorted(per_file):
        row = per_file[file_name]
        cells = []
        for kind in totals:
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit}/{total} {percent(hit, total)}")
        print(f"{file_name:32} {cells[0]:>18} {cells[1]:>18}")
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            handle.write("".join(f"{item}\n" for item in missed))

    for kind, (hit, total) in totals.items():
        if total == 0:
            print(f"coverage: no {kind} points in rtl/")
            failed = True
            continue
        value = 100.0 * hit / total
        state = "met"
        if value < args.goal:
            state = "MISSED"
            if f"target:{kind}_coverage" in known:
                state = "missed, known issue"
                applied.append(f"target:{kind}_coverage")
            else:
                failed = True
        print(f"{kind} coverage {value:.1f}% ({hit} of {total}), goal {args.goal:.0f}%: {state}")
    print(f"{len(used_exclusions)} excluded lines, each with its reason in the exclusion list")
    for where in sorted(set(excluded) - used_exclusions):
        print(f"coverage: exclusion {where} names no coverage point")
        failed = True
    for where in sorted(reached_exclusions):
        print(f"coverage: excluded line {where} was reached, so its reason is wrong")
        failed = True

    # COVER POINTS OF THE TEST PLAN
    # A cover property is found by its name, a covergroup name by each of its bins.
    with open(args.plan, encoding="utf-8") as handle:
        names = sorted(set(PLAN_NAME.findall(handle.read())))
    if not names:
        print("coverage: the test plan names no cover point")
        failed = True
    properties = collections.Counter()
    bins = collections.Counter()
    for (kind, _, _, _, other, hierarchy, _), count in points.items():
        if kind == "user":
            properties[other] += count
        elif kind == "covergroup":
            bins[hierarchy] += count
    hit_names = 0
    for name in names:
        found = {bin_name: count for bin_name, count in bins.items()
                 if bin_name == name or bin_name.startswith(name + ".")}
        if name in properties:
            found[name] = properties[name]
        if not found:
            print(f"cover point {name}: NOT FOUND in the coverage data")
            failed = True
            continue
        empty = sorted(bin_name for bin_name, count in found.items() if count == 0)
        if not empty:
            hit_names += 1
            continue
        keys = [f"cover:{name}"] + [f"cover:{bin_name}" for bin_name in empty]
        if keys[0] in known or all(key in known for key in keys[1:]):
            print(f"cover point {name}: not hit, known issue ({' '.join(empty)})")
            applied.extend(key for key in keys if key in known)
        else:
            print(f"cover point {name}: NOT HIT ({' '.join(empty)})")
            failed = True
    print(f"cover points: {hit_names} of {len(names)} named in the test plan hit")

    if applied:
        print("Known issues:")
        for key in dict.fromkeys(applied):
            print(f"  {key} {known[key]}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
