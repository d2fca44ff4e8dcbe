#!/usr/bin/env python3
# Flops per clock region

import argparse
import collections
import json
import os
import resource
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
FLOP_TYPES = ["$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff",
              "$aldffe", "$dffsr", "$dffsre", "$ff"]
ARRAY_LIMIT = 4096
STACK_BYTES = 1 << 30


def region_names(counters, lanes):
    names = ["fetch", "dct0", "dct1", "sbuf"]
    names += [f"coarse{i}" for i in range(counters)]
    names += [f"fine{i}" for i in range(counters)]
    names += ["quant", "coder", "pack", "alpha", "alphabuf", "proxy"]

    # Append the third lane after the proxy so that no region index moves
    if lanes == 3:
        names.append("dct2")
    return names


def run_yosys(work, params):
    """Elaborate flat, keep only flops, memories and clock gates, and write them as JSON."""
    with open(os.path.join(ROOT, "rtl", "macros.f")) as handle:
        macros = [os.path.splitext(os.path.basename(line.strip()))[0] for line in handle
                  if line.strip()]
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in ["rsl_clkgate"] + macros)
    overrides = " ".join(f"-G {param}" for param in params)
    keep = " ".join(f"t:{kind}" for kind in FLOP_TYPES + ["$mem_v2", "rsl_clkgate", "fakeram*"])
    script = f"""
read_slang -U SYNTHESIS -I rtl -f rtl/rsl_venc.f -f rtl/macros.f --top rsl_venc {overrides} {blackboxes}
hierarchy -top rsl_venc
proc
opt -fast
memory -nomap
opt -fast
select -set keep {keep}
select -set enables t:rsl_clkgate %ci16
setattr -set keep 1 @keep @enables w:gate_en
delete t:* @keep @enables %u %d
opt_clean -purge
write_json {work}/flops.json
"""
    path = os.path.join(work, "flops.ys")
    with open(path, "w") as handle:
        handle.write(script)
    env = dict(os.environ, TMPDIR="/tmp")
    log = os.path.join(work, "yosys.log")
    print(f"region-flops: running Yosys, log {log}", flush=True)
    start = time.time()
    # Give Yosys a large stack, as opt_clean recurses deeply on the flat design and has
    # overflowed the default 8 MB
    result = subprocess.run(["yosys", "-q", "-l", log, path], cwd=ROOT, env=env,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                            preexec_fn=lambda: resource.setrlimit(
                                resource.RLIMIT_STACK, (STACK_BYTES, STACK_BYTES)))
    if result.returncode != 0:
        sys.exit(f"region-flops: Yosys failed (exit {result.returncode}), see {log}")
    print(f"region-flops: Yosys done in {time.time() - start:.0f} s", flush=True)
    with open(os.path.join(work, "flops.json")) as handle:
        return json.load(handle)


def instance_of(name, depth):
    """First levels of a flattened hierarchical name."""
    parts = name.lstrip("\\").split(".")[:-1]
    return ".".join(parts[:depth]) if parts else "top"


def count(design, counters, lanes):
    module = design["modules"]["rsl_venc"]
    cells = module["cells"]
    nets = module["netnames"]

    # Name every bit by its deepest visible name, which is where a flop is declared
    bit_name = {}
    for name, net in nets.items():
        if net.get("hide_name", 0):
            continue
        for index, bit in enumerate(net["bits"]):
            if bit not in bit_name or name.count(".") > bit_name[bit][0].count("."):
                bit_name[bit] = (name, index)

    # Find the clock enables of rsl_pwr, one bit per region
    names = region_names(counters, lanes)
    enable_bits = None
    for name, net in nets.items():
        if name.lstrip("\\") == "gate_en":
            enable_bits = net["bits"]
    if enable_bits is None:
        sys.exit("region-flops: no net gate_en at the top level")
    if len(enable_bits) != len(names):
        sys.exit(f"region-flops: gate_en has {len(enable_bits)} bits, the clock regions table "
                 f"has {len(names)} regions at NUM_COUNTERS={counters}, NUM_LANES={lanes}")
    region_of_enable = {bit: region for region, bit in enumerate(enable_bits)}

    # Index the kept cells by the bits they drive
    driver = {}
    for name, cell in cells.items():
        for port, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][port]:
                    driver[bit] = name

    def enable_regions(bit):
        """Regions whose gate_en bit is in the logic cone of a clock gate's enable."""
        found = set()
        seen = set()
        frontier = [bit]
        while frontier:
            bit = frontier.pop()
            if bit in seen or not isinstance(bit, int):
                continue
            seen.add(bit)
            if bit in region_of_enable:
                found.add(region_of_enable[bit])
                continue
            cell = cells.get(driver.get(bit))
            if cell is None or cell["type"] in FLOP_TYPES:
                continue
            for port, direction in cell["port_directions"].items():
                if direction == "input":
                    frontier.extend(cell["connections"][port])
        return found

    # Map gated clocks to regions through their enables
    clk_bits = nets.get("clk", nets.get("\\clk"))["bits"]
    region_of_clock = {clk_bits[0]: None}
    gates = collections.Counter()
    for name, cell in cells.items():
        if cell["type"] != "rsl_clkgate":
            continue
        regions = enable_regions(cell["connections"]["en"][0])
        if len(regions) != 1:
            sys.exit(f"region-flops: clock gate {name} is enabled by gate_en bits "
                     f"{sorted(regions)}, not by exactly one")
        source = cell["connections"]["clk"][0]
        if source != clk_bits[0]:
            sys.exit(f"region-flops: clock gate {name} is fed by {bit_name.get(source)}, not clk")
        region = regions.pop()
        region_of_clock[cell["connections"]["gclk"][0]] = region
        gates[region] += 1

    # Count flop bits by region and instance
    region_flops = collections.Counter()
    ungated = collections.Counter()
    instances = collections.defaultdict(collections.Counter)
    for name, cell in cells.items():
        kind = cell["type"]
        if kind in FLOP_TYPES:
            parts = [(int(cell["parameters"]["WIDTH"], 2), cell["connections"]["CLK"][0])]
            output = cell["connections"]["Q"][0]
        elif kind == "$mem_v2":
            width = int(cell["parameters"]["WIDTH"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            read_ports = int(cell["parameters"]["RD_PORTS"], 2)
            output = cell["connections"]["RD_DATA"][0] if read_ports else None

            # Count the array on its write clock and each registered read port on its own
            # clock; a ROM holds no flops but its registered read ports
            parts = []
            if int(cell["parameters"]["WR_PORTS"], 2) != 0:
                if width * size > ARRAY_LIMIT:
                    sys.exit(f"region-flops: array {name} of {width * size} bits is not behind "
                             f"a RAM macro")
                parts.append((width * size, cell["connections"]["WR_CLK"][0]))
            registered = cell["parameters"]["RD_CLK_ENABLE"][::-1]
            for port in range(read_ports):
                if registered[port] == "1":
                    parts.append((width, cell["connections"]["RD_CLK"][port]))
        else:
            continue
        owner = bit_name.get(output, (name, 0))[0]
        if kind == "$mem_v2" and not name.startswith("$"):
            owner = name
        if owner.startswith("$"):
            source = cell["attributes"].get("src", "unknown").split(":")[0]
            owner = os.path.splitext(os.path.basename(source))[0] + ".rom"
        for bits, clock in parts:
            if clock not in region_of_clock:
                sys.exit(f"region-flops: {kind} {name} is clocked by {bit_name.get(clock)}, "
                         f"neither clk nor a gated clock")
            region = region_of_clock[clock]
            if region is None:
                ungated[instance_of(owner, 1)] += bits
                instances["ungated"][instance_of(owner, 2)] += bits
            else:
                region_flops[region] += bits
                instances[names[region]][instance_of(owner, 2)] += bits
    macros = collections.Counter(cell["type"] for cell in cells.values()
                                 if cell["type"].startswith("fakeram"))
    return names, region_flops, ungated, instances, gates, macros


def write_table(path, params, names, region_flops, ungated, instances, gates, macros):
    total = sum(region_flops.values()) + sum(ungated.values())
    build = ", ".join(params) if params else "default parameters"
    lines = [
        "# Flops per clock region of rsl_venc, " + build,
        "# Generated by syn/region_flops.py (make region-flops); do not edit by hand.",
        "# Yosys elaborates the design flat (proc, opt -fast, memory -nomap). Every flop bit",
        "# is put in the region of the clock gate that drives its clock, and a gate belongs",
        "# to the region whose bit of the top-level gate_en is in its enable's logic cone.",
        "# Flops behind a second gate inside a region count in that region. Arrays in flops",
        "# count one flop per bit, and RAM macros are left out. Flops on the ungated clock",
        "# are listed by the instance that holds them (top for the top level's own, and the",
        "# source module for an unnamed ROM output register) and count as enabled in every",
        "# cycle.",
        "#",
        "# region <r> <flops> <name>, ungated <flops> <unit>, total <flops>",
    ]
    for region, name in enumerate(names):
        lines.append(f"region {region} {region_flops[region]} {name}")
    for unit, bits in sorted(ungated.items()):
        lines.append(f"ungated {bits} {unit}")
    lines.append(f"total {total}")
    lines.append("#")
    lines.append("# Clock gates and largest instances of each region")
    for region, name in enumerate(names):
        top = instances[name].most_common(3)
        gate_text = "1 clock gate" if gates[region] == 1 else f"{gates[region]} clock gates"
        lines.append(f"# {name}: {gate_text}; " +
                     ", ".join(f"{owner} {bits}" for owner, bits in top))
    lines.append("# RAM macros: " + (", ".join(f"{count} {kind}" for kind, count in
                                                sorted(macros.items())) or "none"))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Flops per clock region of rsl_venc")
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tb", "region_flops.txt"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "region_flops"))
    parser.add_argument("--counters", type=int, default=8)
    parser.add_argument("--json", help="count from the JSON of an earlier run")
    parser.add_argument("params", nargs="*", help="top-level parameters, NAME=VALUE")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    counters = args.counters
    lanes = 2
    for param in args.params:
        if param.startswith("NUM_COUNTERS="):
            counters = int(param.split("=", 1)[1])
        if param.startswith("NUM_LANES="):
            lanes = int(param.split("=", 1)[1])
    if args.json:
        print(f"region-flops: reading {args.json}", flush=True)
        with open(args.json) as handle:
            design = json.load(handle)
    else:
        design = run_yosys(args.work, args.params)
    names, region_flops, ungated, instances, gates, macros = count(design, counters, lanes)
    print(f"region-flops: {sum(gates.values())} clock gates, {len(names)} regions, "
          f"{sum(macros.values())} RAM macros", flush=True)
    for region, name in enumerate(names):
        if gates[region] == 0 or region_flops[region] == 0:
            sys.exit(f"region-flops: region {region} ({name}) has {gates[region]} clock gates "
                     f"and {region_flops[region]} flops")
        print(f"  {region:2d} {name:8s} {region_flops[region]:9d} flops, "
              f"{gates[region]} clock gates", flush=True)
    for unit, bits in sorted(ungated.items()):
        print(f"     ungated {unit:12s} {bits:9d}", flush=True)
    write_table(args.out, args.params, names, region_flops, ungated, instances, gates, macros)
    print(f"region-flops: wrote {os.path.relpath(args.out, ROOT)}")


if __name__ == "__main__":
    main()
