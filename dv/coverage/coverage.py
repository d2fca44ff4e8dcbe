#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points from merged Verilator data"""
import argparse
import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    """Sum every coverage point over instances and parameter sets"""
    points = collections.Counter()
    lines = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = POINT.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            source = fields.get("f", "")
            kind = fields.get("t", "")
            name = fields.get("o", "")
            line = int(fields.get("l", "0"))
            hierarchy = fields.get("h", "")
            if kind == "user":
                # Drop a generate block that guards a point by a parameter, which Verilator
                # joins to the point name, so that the label is the same in every build
                scope = re.sub(r"^.*?u_rsl_cover\w*\.?", "", hierarchy)
                scope = re.sub(r"(^|\.)(\w+?__DOT__)*" + re.escape(name) + "$", "", scope)
                key = (source, "user", name, scope)
            else:
                key = (source, kind, name, line, int(fields.get("n", "0")))
                lines[key] = spans(fields.get("S", ""), line)
            points[key] += int(match.group(2))
    return points, lines


def spans(text, line):
    """Source lines of a point from its S field, such as 4-5,7"""
    result = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        result.update(range(int(low), int(high or low) + 1))
    return result or {line}


def read_declared(path):
    """Names of the labelled cover properties of a source file"""
    with open(path, encoding="utf-8") as source:
        return set(re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", source.read(), re.M))


def read_exclusions(path):
    """Lines of the form: rtl/file.v 120-134 reason"""
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
                raise ValueError(f"{path}:{number}: expected 'file lines reason', got '{text}'")
            low, _, high = fields[1].partition("-")
            exclusions.append([fields[0], int(low), int(high or low), fields[2], 0])
    return exclusions


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--cover-file", action="append", dest="cover_files",
                        help="file of test-plan cover points, repeated for each file")
    args = parser.parse_args()
    cover_files = args.cover_files or ["dv/checkers/rsl_cover.sv"]

    try:
        points, point_lines = read_points(args.data)
        exclusions = read_exclusions(args.exclusions)
    except (OSError, ValueError) as error:
        print(f"FAIL: {error}")
        return 1

    # Lines and branches of rtl/, less the exclusions
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    for key, count in points.items():
        source, kind = key[0], key[1]
        if not source.startswith("rtl/") or kind == "user":
            continue
        name, line = key[2], key[3]
        excluded = False
        for exclusion in exclusions:
            if exclusion[0] == source and exclusion[1] <= line <= exclusion[2]:
                exclusion[4] += 1
                excluded = True
        if excluded:
            continue
        for covered in point_lines[key]:
            line_hits[source][covered] = line_hits[source].get(covered, False) or count > 0
        if kind == "branch" or name.startswith("case"):
            branch_hits[source][key] = count > 0

    if not line_hits:
        print("FAIL: no rtl/ coverage points in the data")
        return 1

    # Table per file, most missed lines first
    rows = []
    for source in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[source]
        branches = branch_hits[source]
        rows.append((source, sum(lines.values()), len(lines), sum(branches.values()),
                     len(branches), sorted(line for line, hit in lines.items() if not hit)))
    rows.sort(key=lambda row: (row[1] - row[2], row[3] - row[4]))
    print(f"{'file':<28} {'lines':>15} {'branches':>15}  first uncovered lines")
    for source, hit, total, branch_hit, branch_total, missed in rows:
        branch_text = (f"{branch_hit:>5}/{branch_total:<5} {100.0 * branch_hit / branch_total:5.1f}%"
                       if branch_total else f"{'none':>15}")
        print(f"{source:<28} {hit:>5}/{total:<5} {100.0 * hit / total:5.1f}% {branch_text}  "
              f"{' '.join(map(str, missed[:8]))}")
    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    line_percent = 100.0 * line_hit / line_total
    branch_percent = 100.0 * branch_hit / branch_total if branch_total else 0.0
    print(f"lines    {line_hit} of {line_total}: {line_percent:.2f}%")
    print(f"branches {branch_hit} of {branch_total}: {branch_percent:.2f}%")

    # Exclusions, each with the points it removed
    failed = False
    print(f"{len(exclusions)} exclusions:")
    for source, low, high, reason, removed in exclusions:
        print(f"  {source} {low}-{high}: {removed} points, {reason}")
        if removed == 0:
            print(f"FAIL: exclusion {source} {low}-{high} matches no coverage point")
            failed = True

    # Cover points of the test plan, each hit at least once
    covers = collections.Counter()
    for cover_file in cover_files:
        found = set()
        for key, count in points.items():
            if key[1] == "user" and key[0] == cover_file:
                label = f"{key[3]}.{key[2]}" if key[3] else key[2]
                covers[label] += count
                found.add(key[2])
        if not found:
            print(f"FAIL: no cover points from {cover_file} in the data")
            failed = True
            continue

        # A point of the file that no build instantiated would otherwise go unreported
        try:
            declared = read_declared(cover_file)
        except OSError as error:
            print(f"FAIL: {error}")
            failed = True
            continue
        for name in sorted(declared - found):
            print(f"FAIL: cover point {name} of {cover_file} is in no build's data")
            failed = True
    missed = [label for label, count in covers.items() if count == 0]
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for label in sorted(covers):
        print(f"  {covers[label]:>9}  {label}")
    for label in sorted(missed):
        print(f"FAIL: cover point {label} never hit")
        failed = True

    for name, percent in (("line", line_percent), ("branch", branch_percent)):
        if percent < args.target:
            print(f"FAIL: {name} coverage {percent:.2f}% is below the target of {args.target:.0f}%")
            failed = True
    print("FAIL: coverage" if failed else "PASS: coverage")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
