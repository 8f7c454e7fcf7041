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
                       fields.get("o", ""), fields.get("h", ""), fields.get("bin", ""))
                points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    excluded = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            where, _, reason = line.partition(" ")
            file_name, _, line_no = where.rpartition(":")
            if not file_name or not line_no.isdigit() or not reason.strip():
                sys.exit(f"coverage: exclusion {number} needs FILE:LINE and a reason")
            excluded[(file_name, line_no)] = reason.strip()
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", action="append", required=True, help="folder of coverage data files")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    files = sorted(path for folder in args.dir for path in glob.glob(f"{folder}/*.dat"))
    if not files:
        sys.exit("coverage: no coverage data files, did the tests run with COVERAGE=1?")
    points = read_points(files)
    excluded = read_exclusions(args.exclude)

    # Line and branch points of the shipped RTL; the macro models stand in for PDK parts.
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    merged = collections.Counter()
    for (kind, file_name, line, column, other, _, _), count in points.items():
        if kind in ("line", "branch") and file_name.startswith("rtl/") \
                and not file_name.startswith("rtl/macros/"):
            merged[(kind, file_name, line, column, other)] += count
    reached_exclusions = []
    used_exclusions = set()
    for (kind, file_name, line, _, _), count in merged.items():
        if (file_name, line) in excluded:
            used_exclusions.add((file_name, line))
            if count:
                reached_exclusions.append(f"{file_name}:{line}")
            continue
        per_file[file_name][kind][1] += 1
        per_file[file_name][kind][0] += count > 0

    totals = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'file':40} {'lines':>14} {'branches':>14}")
    for file_name in sorted(per_file):
        row = per_file[file_name]
        for kind in totals:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        cells = [f"{hit}/{total}" for hit, total in (row["line"], row["branch"])]
        print(f"{file_name:40} {cells[0]:>14} {cells[1]:>14}")

    failed = False
    for kind, (hit, total) in totals.items():
        if total == 0:
            print(f"coverage: no {kind} points in rtl/")
            failed = True
            continue
        percent = 100.0 * hit / total
        state = "met" if percent >= args.goal else "MISSED"
        failed |= percent < args.goal
        print(f"{kind} coverage {percent:.1f}% ({hit} of {total}), goal {args.goal:.0f}%: {state}")
    print(f"{len(used_exclusions)} excluded lines, each with its reason in the exclusion list")
    for where in sorted(set(excluded) - used_exclusions):
        print(f"coverage: exclusion {where[0]}:{where[1]} names no coverage point")
        failed = True
    for where in reached_exclusions:
        print(f"coverage: excluded line {where} was reached, so its reason is wrong")
        failed = True

    # Cover points named in the test plan
    with open(args.plan, encoding="utf-8") as handle:
        names = sorted(set(PLAN_NAME.findall(handle.read())))
    if not names:
        print("coverage: the test plan names no cover point")
        failed = True
    counts = collections.Counter()
    found = set()
    for (kind, _, _, _, other, hierarchy, _), count in points.items():
        for name in names:
            if (kind == "user" and other == name) or \
               (kind == "covergroup" and (hierarchy == name or hierarchy.startswith(name + "."))):
                found.add(name)
                if count == 0 and kind == "covergroup":
                    counts[name + " (bin " + hierarchy + ")"] += 0
                counts[name] += count
    unhit = 0
    for name in names:
        if name not in found:
            print(f"cover point {name}: NOT FOUND in the coverage data")
            unhit += 1
            continue
        empty_bins = [key for key in counts if key.startswith(name + " (bin ")]
        if counts[name] == 0 or empty_bins:
            print(f"cover point {name}: NOT HIT {' '.join(empty_bins)}")
            unhit += 1
    print(f"cover points: {len(names) - unhit} of {len(names)} hit")
    failed |= unhit > 0
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
