#!/usr/bin/env python3
"""Rossland-VENC synthesis report."""

import re
import sys

NUMBER = r"-?[0-9.]+(?:e[-+]?[0-9]+)?"
PATTERNS = {
    "worst_slack": re.compile(rf"worst_slack ({NUMBER})$"),
    "searched": re.compile(rf"searched_endpoints ([0-9]+) ({NUMBER})$"),
    "path": re.compile(rf"path ({NUMBER}) (\S+) (\S+) ([0-9]+)$"),
    "unit": re.compile(rf"unit (\S+) (\S+) ([0-9]+) ([0-9]+) ([0-9]+) ([0-9]+) ({NUMBER}|none)$"),
    "macro": re.compile(r"macro (\S+) ([0-9]+)$"),
}
REQUIRED = ("worst_slack", "searched", "path", "unit")


def fail(message):
    print(f"report: FAIL, {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 4:
        fail("usage: report.py TIMING_FILE TITLE REPORT_FILE")
    timing_file, title, report_file = sys.argv[1:]

    # Parse every line of the timing results
    records = {kind: [] for kind in PATTERNS}
    try:
        with open(timing_file) as timing:
            lines = timing.read().splitlines()
    except OSError as error:
        fail(f"cannot read {timing_file} ({error.strerror})")
    for number, line in enumerate(lines, 1):
        for kind, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                records[kind].append(match.groups())
                break
        else:
            fail(f"{timing_file}:{number}: unparsed line: {line}")

    # Check that every section is there
    for kind in REQUIRED:
        if not records[kind]:
            fail(f"{timing_file} has no {kind} line")
    if len(records["worst_slack"]) != 1 or len(records["searched"]) != 1:
        fail(f"{timing_file} has more than one summary line")

    worst = float(records["worst_slack"][0][0])
    searched, last_slack = records["searched"][0]
    units = records["unit"]
    total_cells = sum(int(unit[2]) for unit in units)
    total_flops = sum(int(unit[3]) for unit in units)
    total_macros = sum(int(unit[5]) for unit in units)
    if total_macros != sum(int(count) for _, count in records["macro"]):
        fail("macro counts of the units and of the macro list differ")

    # Write the report
    text = [f"## {title}", ""]
    text += [
        "| cells | flops | RAM macros | worst setup slack (ps) |",
        "|---|---|---|---|",
        f"| {total_cells} | {total_flops} | {total_macros} | {worst:.0f} |",
        "",
        "| slack (ps) | start | end | largest fanout |",
        "|---|---|---|---|",
    ]
    for slack, start, end, fanout in records["path"]:
        text.append(f"| {float(slack):.0f} | {start} | {end} | {fanout} |")
    text += [
        "",
        f"Unit slacks are the worst over the {searched} worst endpoints of the design, "
        f"down to {float(last_slack):.0f} ps. A unit marked none has no endpoint among them.",
        "",
        "| unit | module | cells | flops | latches | macros | worst slack (ps) |",
        "|---|---|---|---|---|---|---|",
    ]
    for name, module, cells, flops, latches, macros, slack in units:
        slack_text = slack if slack == "none" else f"{float(slack):.0f}"
        text.append(f"| {name} | {module.split('$')[0]} | {cells} | {flops} | {latches} | {macros} | {slack_text} |")
    text += ["", "| macro | count |", "|---|---|"]
    for name, count in records["macro"]:
        text.append(f"| {name} | {count} |")
    if not records["macro"]:
        text.append("| none | 0 |")

    with open(report_file, "w") as report:
        report.write("\n".join(text) + "\n")
    print("\n".join(text))


if __name__ == "__main__":
    main()
