#!/usr/bin/env python3
"""Per-bit toggle counts of a VCD."""

import re
import sys


def parse_header(vcd):
    scopes = []
    signals = {}
    for line in vcd:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "$scope":
            scopes.append(fields[2])
        elif fields[0] == "$upscope":
            scopes.pop()
        elif fields[0] == "$var":
            # $var TYPE WIDTH ID NAME [RANGE] $end
            width, code, name = int(fields[2]), fields[3], fields[4]
            low = 0
            if len(fields) > 6:
                match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", fields[5])
                if not match:
                    sys.exit(f"vcd_activity: unparsed range in {line.strip()}")
                high = int(match.group(1))
                low = int(match.group(2) if match.group(2) is not None else high)
                if high < low:
                    sys.exit(f"vcd_activity: ascending range in {line.strip()}")
            path = "/".join(scopes + [name])
            signals.setdefault(code, []).append((path, width, low))
        elif fields[0] == "$enddefinitions":
            return signals
    sys.exit("vcd_activity: the header has no $enddefinitions")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: vcd_activity.py IN.vcd SCOPE OUT.txt")
    source, scope, target = sys.argv[1:]
    prefix = scope.replace(".", "/") + "/"

    with open(source) as vcd:
        signals = parse_header(vcd)

        # Keep the signals below the scope, and find the clock for the cycle count
        clock_code = None
        kept = {}
        for code, names in signals.items():
            if any(path.endswith("/clk") and width == 1 for path, width, _ in names):
                clock_code = clock_code or code
            inside = [entry for entry in names if entry[0].startswith(prefix)]
            if inside:
                kept[code] = (max(width for _, width, _ in inside), inside)
        if clock_code is None:
            sys.exit("vcd_activity: no clk in " + source)
        print(f"vcd_activity: {len(kept)} signals below {scope}")

        # Count toggles and high time per bit, from the first time stamp on
        value = {}
        toggles = {code: [0] * width for code, (width, _) in kept.items()}
        high_time = {code: [0] * width for code, (width, _) in kept.items()}
        rise = {code: [0] * width for code, (width, _) in kept.items()}
        start = None
        now = 0
        rises = 0
        for line in vcd:
            head = line[0]
            if head == "#":
                now = int(line[1:])
                if start is None:
                    start = now
                continue
            if head in "01xzXZ":
                bits, code = line[0], line[1:].strip()
            elif head in "bB":
                bits, code = line[1:].split()
            elif head == "$" or line.strip() == "" or head in "rR":
                continue
            else:
                sys.exit(f"vcd_activity: unparsed line {line.strip()}")
            if code == clock_code and bits == "1":
                rises += 1
            if code not in kept:
                continue
            number = int(bits.translate(str.maketrans("xzXZ", "0000")), 2)
            previous = value.get(code)
            value[code] = number
            if previous is None:
                for bit in range(kept[code][0]):
                    if number >> bit & 1:
                        rise[code][bit] = now
                continue
            changed = previous ^ number
            while changed:
                bit = (changed & -changed).bit_length() - 1
                changed &= changed - 1
                toggles[code][bit] += 1
                if number >> bit & 1:
                    rise[code][bit] = now
                else:
                    high_time[code][bit] += now - rise[code][bit]
        end = now

    if rises < 2 or start is None or end <= start:
        sys.exit("vcd_activity: the clock does not run in " + source)

    # Write toggles per clock cycle and duty per bit, with each scope's path from the block
    lines = 0
    with open(target, "w") as out:
        out.write(f"cycles {rises}\n")
        for code, (width, names) in kept.items():
            last = value.get(code, 0)
            for bit in range(width):
                high = high_time[code][bit]
                if last >> bit & 1:
                    high += end - rise[code][bit]
                activity = toggles[code][bit] / rises
                duty = high / (end - start)
                for path, name_width, low in names:
                    if bit >= name_width:
                        continue
                    name = path
                    if name_width > 1:
                        name += f"[{low + bit}]"
                    out.write(f"{name} {activity:.6g} {duty:.6g}\n")
                    lines += 1
    print(f"vcd_activity: {lines} bits over {rises} clock cycles written to {target}")


if __name__ == "__main__":
    main()
