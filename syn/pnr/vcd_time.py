#!/usr/bin/env python3
"""Rescale a VCD to the 360 MHz clock."""

import re
import sys

CLOCK_PS = 2776


def read_header(vcd):
    header = []
    clock_id = None
    for line in vcd:
        header.append(line)
        fields = line.split()
        if clock_id is None and len(fields) >= 5 and fields[0] == "$var" and fields[4] == "clk":
            clock_id = fields[3]
        if line.startswith("$enddefinitions"):
            return header, clock_id
    sys.exit("vcd_time: the header has no $enddefinitions")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: vcd_time.py IN.vcd OUT.vcd")
    source, target = sys.argv[1], sys.argv[2]

    # Measure the simulated clock period from the first two rising edges
    with open(source) as vcd:
        header, clock_id = read_header(vcd)
        if clock_id is None:
            sys.exit("vcd_time: no clk in the header of " + source)
        if not any(re.match(r"\$timescale\s+\d+\s*[munpf]?s\s+\$end", line) for line in header):
            sys.exit("vcd_time: no one-line $timescale in " + source)
        now = 0
        rises = []
        for line in vcd:
            if line.startswith("#"):
                now = int(line[1:])
            elif line.strip() == "1" + clock_id:
                rises.append(now)
                if len(rises) == 2:
                    break
    if len(rises) < 2:
        sys.exit("vcd_time: clk never rises twice in " + source)
    period = rises[1] - rises[0]
    print(f"vcd_time: clock period of {period} time units scaled to {CLOCK_PS} ps")

    # Copy with every time in picoseconds of the real clock
    with open(source) as vcd, open(target, "w") as out:
        for line in read_header(vcd)[0]:
            if line.startswith("$timescale"):
                line = "$timescale 1ps $end\n"
            out.write(line)
        for line in vcd:
            if line.startswith("#"):
                line = f"#{int(line[1:]) * CLOCK_PS // period}\n"
            out.write(line)


if __name__ == "__main__":
    main()
