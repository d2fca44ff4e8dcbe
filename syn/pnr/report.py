#!/usr/bin/env python3
"""Rossland-VENC layout summary."""

import glob
import json
import math
import os
import re
import sys

CORNERS = ("WC", "BC")
LINE_FORMATS = {
    "block": r"(\S+)",
    "cells": r"(\d+)",
    "area_um2": r"([\d.]+)",
    "macros": r"(\d+)",
    "unrouted_nets": r"(\d+)",
    "unclocked_pins": r"(\d+)",
    "unconstrained_endpoints": r"(\d+)",
    "clock_gates": r"(\d+)",
    "vcd_scope": r"(\S+)",
    "vcd_pins": r"(\d+ \d+)",
    "vcd_flops": r"(\d+ \d+)",
}
for kind in ("setup", "hold"):
    for total in ("wns", "tns"):
        LINE_FORMATS[f"{kind}_{total}"] = r"(WC|BC) (-?[\d.]+)"
for source in ("default", "vcd"):
    LINE_FORMATS[f"power_{source}"] = r"(WC|BC)" + r" (-?[\d.e+-]+)" * 4
# Clock port or gate, sinks, then earliest and latest arrival at WC and BC
LINE_FORMATS["clock_tree"] = r"(\S+) (\d+)" + r" (-?[\d.]+)" * 4
CLOCK_PORTS = ("clk", "gclk")
REQUIRED = ["block", "cells", "area_um2", "unrouted_nets", "unclocked_pins",
            "unconstrained_endpoints", "clock_gates", "vcd_scope", "vcd_pins", "vcd_flops"]


UNTRACED_LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "untraced_flops.txt")


class Missing(Exception):
    pass


def read_untraced():
    """Flops of a block allowed to go without clip activity, from the list with reasons."""
    allowed = {}
    with open(UNTRACED_LIST) as listing:
        for number, line in enumerate(listing, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or not fields[1].isdigit():
                sys.exit(f"{UNTRACED_LIST}:{number}: want BLOCK FLOPS REASON")
            allowed[fields[0]] = int(fields[1])
    return allowed


def flop_share(figures, block, allowed):
    """Share of flops with clip activity, and a problem if more are untraced than listed."""
    matched, flops = (int(value) for value in figures["vcd_flops"].split())
    untraced = flops - matched
    # Round the percentage down, so that a share short of 100% never prints as 100
    percent = math.floor(10000 * matched / flops) / 100 if flops else 100.0
    share = f"{matched:,} of {flops:,} ({percent:.2f}%)"
    if untraced > allowed.get(block, 0):
        return share, f"{untraced} flops without clip activity"
    return share, None


def read_signoff(path):
    if not os.path.exists(path):
        raise Missing(f"no sign-off report {path}")
    figures = {}
    with open(path) as report:
        for number, line in enumerate(report, 1):
            key, _, rest = line.strip().partition(" ")
            match = re.fullmatch(LINE_FORMATS.get(key, "(?!)"), rest)
            if not match:
                raise Missing(f"{path}:{number}: unparsed line: {line.strip()}")
            groups = match.groups()
            if len(groups) == 1:
                figures[key] = groups[0]
            else:
                figures[(key, groups[0])] = [float(value) for value in groups[1:]]
    wanted = REQUIRED + [(f"{kind}_{total}", corner) for kind in ("setup", "hold")
                         for total in ("wns", "tns") for corner in CORNERS]
    wanted += [(f"power_{source}", corner) for source in ("default", "vcd") for corner in CORNERS]
    for key in wanted:
        if key not in figures:
            raise Missing(f"{path}: no {key} line")
    trees = [key[1] for key in figures if isinstance(key, tuple) and key[0] == "clock_tree"]
    if not any(name in CLOCK_PORTS for name in trees):
        raise Missing(f"{path}: no clock_tree line for the clock port")
    gates = [name for name in trees if name not in CLOCK_PORTS]
    if len(gates) != int(figures["clock_gates"]):
        raise Missing(f"{path}: {len(gates)} gated clock trees for {figures['clock_gates']} clock gates")
    return figures


def read_drc(work, unit):
    path = os.path.join(work, "logs/asap7", unit, "base/5_2_route.json")
    if not os.path.exists(path):
        raise Missing(f"no detailed-route metrics {path}")
    with open(path) as metrics:
        data = json.load(metrics)
    key = "detailedroute__route__drc_errors"
    if key not in data:
        raise Missing(f"{path}: no {key}")
    return int(data[key])


def read_runtime(work, unit):
    seconds = 0.0
    peak_kb = 0
    logs = sorted(glob.glob(os.path.join(work, "logs/asap7", unit, "base/[1-6]_*.log")))
    if not logs:
        raise Missing(f"no flow logs in {work}")
    for path in logs:
        timed = False
        with open(path, errors="replace") as log:
            for line in log:
                match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                                 r"Peak memory: (\d+)KB", line)
                if match:
                    hours, minutes, secs, memory = match.groups()
                    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                    peak_kb = max(peak_kb, int(memory))
                    timed = True
        if not timed:
            raise Missing(f"{path}: no elapsed time line")
    return seconds, peak_kb


def report_flops(pnr_dir, blocks, allowed):
    """Shares of flops with clip activity in the synthesized netlists."""
    rows = []
    failures = []
    print("pnr: flops with clip activity after synthesis")
    for block in blocks:
        work = os.path.join(pnr_dir, re.sub("[:,=]", "_", block))
        path = os.path.join(work, "flops.txt")
        figures = {}
        if os.path.exists(path):
            with open(path) as report:
                for line in report:
                    key, _, rest = line.strip().partition(" ")
                    figures[key] = rest
        if not re.fullmatch(LINE_FORMATS["vcd_flops"], figures.get("vcd_flops", "")):
            failures.append(block)
            rows.append(f"| {block} | | | FAIL, no flop count in {path} |")
            continue
        share, untraced = flop_share(figures, block, allowed)
        if untraced:
            failures.append(block)
        rows.append(f"| {block} | {share} | {allowed.get(block, 0)} "
                    f"| {'FAIL, ' + untraced if untraced else 'pass'} |")
    print("\n".join(["| block | flops with clip activity | untraced flops listed | result |",
                     "|" + "---|" * 4] + rows))
    if failures:
        print(f"pnr: FAIL, {len(failures)} of {len(blocks)} blocks: {' '.join(failures)}")
        sys.exit(1)
    print(f"pnr: every one of {len(blocks)} blocks has its flops traced or listed")


def main():
    flops_only = len(sys.argv) > 1 and sys.argv[1] == "--flops"
    arguments = sys.argv[2:] if flops_only else sys.argv[1:]
    if len(arguments) < 2:
        sys.exit("usage: report.py [--flops] PNR_DIR NAME[:PARAM=VALUE,...] ...")
    pnr_dir, blocks = arguments[0], arguments[1:]
    allowed = read_untraced()
    if flops_only:
        report_flops(pnr_dir, blocks, allowed)
        return
    rows = []
    trees = []
    failures = []
    header = ("| block | cells | area (um2) | setup WNS / TNS at WC (ps) | hold WNS at BC (ps) "
              "| worst other corner setup / hold (ps) | DRC | unrouted | power at WC, default "
              "/ VCD (mW) | pins with VCD activity | flops with clip activity | flow time (min) | peak memory (GB) | result |")
    print("pnr: layout summary")
    for block in blocks:
        unit = block.split(":")[0]
        work = os.path.join(pnr_dir, re.sub("[:,=]", "_", block))
        try:
            figures = read_signoff(os.path.join(work, "signoff.txt"))
            drc = read_drc(work, unit)
            seconds, peak_kb = read_runtime(work, unit)
        except (Missing, OSError, ValueError) as error:
            failures.append(block)
            rows.append(f"| {block} |" + " |" * 12 + f" FAIL, {error} |")
            continue

        setup_wc = figures[("setup_wns", "WC")][0]
        setup_tns = figures[("setup_tns", "WC")][0]
        hold_bc = figures[("hold_wns", "BC")][0]
        setup_bc = figures[("setup_wns", "BC")][0]
        hold_wc = figures[("hold_wns", "WC")][0]
        unrouted = int(figures["unrouted_nets"])
        problems = []
        # Count a slack rounded to -0.0 as negative, because it was below zero before rounding
        if any(math.copysign(1, slack) < 0 for slack in (setup_wc, setup_bc)):
            problems.append("setup")
        if any(math.copysign(1, slack) < 0 for slack in (hold_bc, hold_wc)):
            problems.append("hold")
        if drc:
            problems.append("DRC")
        if unrouted:
            problems.append("unrouted nets")
        if int(figures["unclocked_pins"]):
            problems.append("unclocked register pins")
        if int(figures["unconstrained_endpoints"]):
            problems.append("unconstrained endpoints")
        share, untraced = flop_share(figures, block, allowed)
        if untraced:
            problems.append(untraced)
        if problems:
            failures.append(block)
        for key, values in figures.items():
            if isinstance(key, tuple) and key[0] == "clock_tree":
                sinks, wc_early, wc_late, bc_early, bc_late = values
                trees.append(f"| {block} | {key[1]} | {sinks:.0f} | {wc_late:.0f} | {wc_late - wc_early:.0f} "
                             f"| {bc_late:.0f} | {bc_late - bc_early:.0f} |")
        power_default = figures[("power_default", "WC")][3]
        power_vcd = figures[("power_vcd", "WC")][3]
        rows.append(
            f"| {block} | {figures['cells']} | {float(figures['area_um2']):.0f} "
            f"| {setup_wc:+.0f} / {setup_tns:.0f} | {hold_bc:+.0f} | {setup_bc:+.0f} / {hold_wc:+.0f} "
            f"| {drc} | {unrouted} | {power_default * 1e3:.3f} / {power_vcd * 1e3:.3f} "
            f"| {figures['vcd_pins'].replace(' ', ' of ')} | {share} "
            f"| {seconds / 60:.0f} | {peak_kb / 1048576:.1f} "
            f"| {'FAIL, ' + ', '.join(problems) if problems else 'pass'} |")

    table = "\n".join([header, "|" + "---|" * 14] + rows)
    print(table)
    tree_header = ("| block | clock port or gate | sinks | insertion delay at WC (ps) | skew at WC (ps) "
                   "| insertion delay at BC (ps) | skew at BC (ps) |")
    tree_table = "\n".join([tree_header, "|" + "---|" * 7] + trees)
    print("pnr: clock trees, latest arrival from the clock port and its spread over the sinks")
    print(tree_table)
    with open(os.path.join(pnr_dir, "report.md"), "w") as out:
        out.write(table + "\n\n" + tree_table + "\n")
    if failures:
        print(f"pnr: FAIL, {len(failures)} of {len(blocks)} blocks: {' '.join(failures)}")
        sys.exit(1)
    print(f"pnr: every one of {len(blocks)} blocks met")


if __name__ == "__main__":
    main()
