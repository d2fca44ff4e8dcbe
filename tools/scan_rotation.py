#!/usr/bin/env python3
# Scan tables and bank rotations of the slice buffers

import argparse
import difflib
import sys

# Raster index 8v + u of every scan position, as listed in the bitstream format
ZIGZAG = [
    0, 1, 8, 16, 9, 2, 3, 10, 17, 24, 32, 25, 18, 11, 4, 5,
    12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6, 7, 14, 21, 28,
    35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
    58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63,
]
FIELD = [
    0, 8, 1, 16, 9, 24, 2, 17, 32, 10, 25, 40, 3, 18, 33, 48,
    11, 26, 41, 56, 4, 19, 34, 49, 12, 27, 42, 57, 5, 20, 35, 50,
    13, 28, 43, 58, 6, 21, 36, 51, 14, 29, 44, 59, 7, 22, 37, 52,
    15, 30, 45, 60, 23, 38, 53, 31, 46, 61, 39, 54, 47, 62, 55, 63,
]

# The zigzag rotations are kept as they were first solved, so progressive
# groups keep their bank mapping
ZIGZAG_R2 = [0, 3, 7, 4, 6, 5, 5, 7, 4, 6, 6, 5, 7, 4, 0, 3]
ZIGZAG_R4 = [0, 2, 6, 0, 7, 4, 7, 7, 2, 6, 1, 1, 5, 6, 4, 4,
             4, 3, 5, 1, 2, 5, 5, 6, 3, 4, 4, 3, 7, 5, 2, 3]

SCANS = ("zigzag", "field")
BUILDS = (1, 2, 4, 8)
MACROS = 12
ODD_PAIRS = (1, 3, 5, 7)


def inverse(order):
    table = [0] * 64
    for position, raster in enumerate(order):
        table[raster] = position
    return table


def check_orders():
    if sorted(ZIGZAG) != list(range(64)) or sorted(FIELD) != list(range(64)):
        sys.exit("a scan table is not a permutation of the 64 raster indices")
    rule = sorted(range(64), key=lambda raster: (2 * (raster % 8) + raster // 8, raster // 8))
    if FIELD != rule:
        sys.exit("the field scan does not order positions by 2u + v, then by rising v")
    print("scan tables: both are permutations, the field scan follows its rule")


# Solve a rotation table so that the eight rows of every column land in eight
# banks. A table entry covers `span` consecutive positions, and a position p
# starts at bank (step * p + entry) mod 8 for the pair index 0.
def solve(order, span, step):
    position_of = inverse(order)
    columns = [[position_of[8 * v + u] for v in range(8)] for u in range(8)]
    entries = 64 // span
    table = [None] * entries

    def consistent(index):
        for column in columns:
            banks = [(step * p + table[p // span]) % 8 for p in column
                     if table[p // span] is not None and p // span <= index]
            if len(banks) != len(set(banks)):
                return False
        return True

    def place(index):
        if index == entries:
            return True
        for value in range(8):
            table[index] = value
            if consistent(index) and place(index + 1):
                return True
        table[index] = None
        return False

    if not place(0):
        return None
    return table


def column_banks_distinct(order, table, span, step):
    position_of = inverse(order)
    for u in range(8):
        banks = {(step * position_of[8 * v + u] + table[position_of[8 * v + u] // span]) % 8
                 for v in range(8)}
        if len(banks) != 8:
            return False
    return True


# Bank of every pair of a half buffer of the three-lane build whose pairs per
# position are odd, where no rotation exists. Pair h = p * pairs + j sits in row
# h // 8, and the eight pairs of every row and of every column (u, j) take eight
# different banks. The rows and the columns form a bipartite graph of degree 8,
# so eight perfect matchings, found one after another, give the banks.
def solve_odd(order, pairs):
    rows = 8 * pairs
    column_of = [order[p] % 8 for p in range(64)]
    edges = [(h // 8, column_of[h // pairs] * pairs + h % pairs) for h in range(64 * pairs)]
    remaining = set(range(len(edges)))
    banks = [None] * len(edges)
    sys.setrecursionlimit(10000)
    for bank in range(8):
        links = [[] for _ in range(rows)]
        for edge in sorted(remaining):
            links[edges[edge][0]].append(edge)
        owner = {}

        def augment(row, seen):
            for edge in links[row]:
                column = edges[edge][1]
                if column in seen:
                    continue
                seen.add(column)
                if column not in owner or augment(edges[owner[column]][0], seen):
                    owner[column] = edge
                    return True
            return False

        for row in range(rows):
            if not augment(row, set()):
                return None
        for edge in owner.values():
            banks[edge] = bank
            remaining.discard(edge)
    return banks


class Tables:
    def __init__(self, field_r2, field_r4, odd):
        self.order = {"zigzag": ZIGZAG, "field": FIELD}
        self.position = {"zigzag": inverse(ZIGZAG), "field": inverse(FIELD)}
        self.r2 = {"zigzag": ZIGZAG_R2, "field": field_r2}
        self.r4 = {"zigzag": ZIGZAG_R4, "field": field_r4}
        self.odd = odd

    # Bank of pair j of position p in a half of the three-lane build, as
    # rsl_sbuf_lane computes it
    def half_bank(self, scan, position, pairs, index):
        entry = position * pairs + index
        if pairs % 2:
            return self.odd[scan][pairs][entry]
        return (entry + self.rotation(scan, position, pairs)) % 8

    # Bank rotation of a scan position, as rsl_scan_rot computes it
    def rotation(self, scan, position, pairs):
        low = pairs % 8
        if low == 0:
            return self.order[scan][position] // 8
        if low == 2:
            return self.r2[scan][position // 4]
        if low == 4:
            return self.r4[scan][position // 2]
        return (8 - self.r2[scan][position // 4]) % 8


# Walk one group through the fill and one reader, as the RTL addresses it, and
# fail on any RAM accessed twice in a cycle, any word written twice or any pair
# read from the wrong word
def check_group(tables, scan, max_mb, chroma444, slice_log2, group_mbs):
    depth = 32 * max_mb
    half = 16 * max_mb
    width = 1 << slice_log2
    stored = {}
    writes = 0
    reads = 0

    def place(comp, wide, beat, bank):
        if not comp:
            return bank, beat
        if not wide:
            return bank, half + beat
        if bank < 4:
            return 8 + bank, beat
        return 4 * (beat % 2) + bank - 4, half + beat // 2

    # Column writes from the DCT
    for mb in range(group_mbs):
        for comp in (0, 1):
            wide = comp == 1 and chroma444
            for pair in range(4 if wide else 2):
                for u in range(8):
                    mb_local = mb % width
                    mb_first = mb - mb_local
                    mbs = min(group_mbs - mb_first, width)
                    if wide:
                        index, pairs, base = 4 * mb_local + pair, 4 * mbs, 32 * mb_first
                    else:
                        index, pairs, base = 2 * mb_local + pair, 2 * mbs, 16 * mb_first
                    used = set()
                    for v in range(8):
                        position = tables.position[scan][8 * v + u]
                        entry = position * pairs + index
                        bank = (entry + tables.rotation(scan, position, pairs)) % 8
                        macro, address = place(comp, wide, base + entry // 8, bank)
                        if macro in used:
                            return f"write of mb {mb} comp {comp} pair {pair} column {u} " \
                                f"hits macro {macro} twice"
                        used.add(macro)
                        if not 0 <= address < depth:
                            return f"write address {address} outside the {depth}-word RAM"
                        if (macro, address) in stored:
                            return f"macro {macro} word {address} written twice"
                        stored[(macro, address)] = (comp, mb, pair, 8 * v + u)
                    writes += 1

    # Scan-order reads, slice by slice and component by component
    for mb_first in range(0, group_mbs, width):
        mbs = min(group_mbs - mb_first, width)
        for comp in (0, 1):
            wide = comp == 1 and chroma444
            per_mb = 4 if wide else 2
            pairs = per_mb * mbs
            base = (32 if wide else 16) * mb_first
            for b in range(8 * pairs):
                beat = base + b
                if not comp:
                    enabled, low, high = set(range(8)), beat, beat
                elif not wide:
                    enabled, low, high = set(range(8)), half + beat, beat
                else:
                    enabled = set(range(4, 12)) if beat % 2 else set(range(4)) | set(range(8, 12))
                    low, high = half + beat // 2, beat
                rotation = tables.rotation(scan, (8 * b) // pairs, pairs)
                used = set()
                for m in range(8):
                    logical = (m + rotation) % 8
                    if not wide:
                        macro = logical
                    elif logical < 4:
                        macro = 8 + logical
                    else:
                        macro = 4 * (beat % 2) + logical - 4
                    if macro in used or macro not in enabled:
                        return f"read beat {b} of comp {comp} at mb {mb_first} selects macro " \
                            f"{macro} twice or outside its enables"
                    used.add(macro)
                    address = low if macro < 8 else high
                    q = 8 * b + m
                    position, index = q // pairs, q % pairs
                    expected = (comp, mb_first + index // per_mb, index % per_mb,
                                tables.order[scan][position])
                    if stored.get((macro, address)) != expected:
                        return f"read beat {b} pair {m} of comp {comp} at mb {mb_first} " \
                            f"finds {stored.get((macro, address))}, expected {expected}"
                reads += 1
    if reads != writes:
        return f"{writes} column writes against {reads} beat reads"
    return None


# Walk one group through the three-lane fill and one reader. Pair j of a slice
# goes to half j % 2 of the sixteen RAMs, as pair j // 2 of a component with half
# the pairs per position, and a reader takes a row of sixteen pairs (eight from
# each half, one address) per read. Fail on any column write that leaves its
# half or uses one RAM twice, any word written twice, any row read that uses a
# RAM twice, and any pair read from the wrong word.
def check_group_three(tables, scan, max_mb, chroma444, slice_log2, group_mbs):
    depth = 24 * max_mb
    chroma_base = 8 * max_mb
    width = 1 << slice_log2
    stored = {}
    writes = 0
    reads = 0

    def geometry(mb_first, comp):
        mbs = min(group_mbs - mb_first, width)
        wide = comp == 1 and chroma444
        per_mb = 4 if wide else 2
        base = (chroma_base if comp else 0) + (16 if wide else 8) * mb_first
        return mbs, per_mb, per_mb * mbs, base

    for mb in range(group_mbs):
        mb_first = mb - mb % width
        for comp in (0, 1):
            mbs, per_mb, pairs, base = geometry(mb_first, comp)
            for pair in range(per_mb):
                index = per_mb * (mb - mb_first) + pair
                half = index % 2
                for u in range(8):
                    used = set()
                    for v in range(8):
                        position = tables.position[scan][8 * v + u]
                        bank = tables.half_bank(scan, position, pairs // 2, index // 2)
                        entry = position * (pairs // 2) + index // 2
                        macro, address = 8 * half + bank, base + entry // 8
                        if macro in used:
                            return f"write of mb {mb} comp {comp} pair {pair} column {u} " \
                                f"hits macro {macro} twice"
                        used.add(macro)
                        if not 0 <= address < depth:
                            return f"write address {address} outside the {depth}-word RAM"
                        if (macro, address) in stored:
                            return f"macro {macro} word {address} written twice"
                        stored[(macro, address)] = (comp, mb, pair, 8 * v + u)
                    writes += 1

    for mb_first in range(0, group_mbs, width):
        for comp in (0, 1):
            mbs, per_mb, pairs, base = geometry(mb_first, comp)
            half_pairs = pairs // 2
            for row in range(8 * half_pairs):
                position = (16 * row) // pairs
                if half_pairs % 2:
                    selects = [tables.odd[scan][half_pairs][8 * row + n] for n in range(8)]
                else:
                    rotation = tables.rotation(scan, position, half_pairs)
                    selects = [(n + rotation) % 8 for n in range(8)]
                if sorted(selects) != list(range(8)):
                    return f"row {row} of comp {comp} at mb {mb_first} reads a bank twice"
                for n in range(16):
                    q = 16 * row + n
                    position, index = q // pairs, q % pairs
                    expected = (comp, mb_first + index // per_mb, index % per_mb,
                                tables.order[scan][position])
                    macro = 8 * (n % 2) + selects[n // 2]
                    if stored.get((macro, base + row)) != expected:
                        return f"row {row} pair {n} of comp {comp} at mb {mb_first} " \
                            f"finds {stored.get((macro, base + row))}, expected {expected}"
                reads += 1
    if 2 * reads != writes:
        return f"{writes} column writes against {reads} row reads"
    return None


def check_geometries(tables):
    failures = 0
    for max_mb in BUILDS:
        groups = 0
        for scan in SCANS:
            for chroma444 in (False, True):
                for slice_log2 in range(max_mb.bit_length()):
                    for group_mbs in range(1, max_mb + 1):
                        fault = check_group(tables, scan, max_mb, chroma444, slice_log2, group_mbs)
                        groups += 1
                        if fault:
                            failures += 1
                            print(f"FAIL MAX_SLICE_MB {max_mb}, {scan}, "
                                  f"{'4:4:4' if chroma444 else '4:2:2'}, slice width "
                                  f"{1 << slice_log2}, {group_mbs} mb: {fault}")
        print(f"MAX_SLICE_MB {max_mb}: {groups} group geometries checked, both scans")
    for max_mb in BUILDS:
        groups = 0
        for scan in SCANS:
            for chroma444 in (False, True):
                for slice_log2 in range(max_mb.bit_length()):
                    for group_mbs in range(1, max_mb + 1):
                        fault = check_group_three(tables, scan, max_mb, chroma444, slice_log2,
                                                  group_mbs)
                        groups += 1
                        if fault:
                            failures += 1
                            print(f"FAIL three lanes, MAX_SLICE_MB {max_mb}, {scan}, "
                                  f"{'4:4:4' if chroma444 else '4:2:2'}, slice width "
                                  f"{1 << slice_log2}, {group_mbs} mb: {fault}")
        print(f"three lanes, MAX_SLICE_MB {max_mb}: {groups} group geometries checked, "
              f"both scans")
    return failures


# A packed table lists its last entry first, so entry i sits at bits width*i
def packed(name, entries, width, comment):
    values = ", ".join(f"{width}'d{value}" for value in reversed(entries))
    text = [f"  // {comment}", f"  localparam [{len(entries)}*{width}-1:0] {name} = {{"]
    line = "     "
    for item in values.split(", "):
        if len(line) + len(item) + 2 > 100:
            text.append(line.rstrip())
            line = "     "
        line += f" {item},"
    text.append(line.rstrip(","))
    text.append("  };")
    return text


# Verible would put every entry on a line of its own
def tables_block(parts):
    lines = ["  // verilog_format: off"]
    for index, part in enumerate(parts):
        if index:
            lines.append("")
        lines += part
    return lines + ["  // verilog_format: on"]


HEADER = [
    "//",
    "// Generated by tools/scan_rotation.py from the scan tables of the bitstream format",
    "// and the bank rotations it solves. Regenerate rather than edit.",
]


def position_module(tables):
    lines = ["// Scan position of a raster index"] + HEADER + [
        "module rsl_scan_pos (",
        "    input  wire       field,",
        "    input  wire [5:0] raster,",
        "    output wire [5:0] position",
        ");",
        "",
    ]
    lines += tables_block([
        packed("ZIGZAG_POSITION", tables.position["zigzag"], 6,
               "Zigzag position of every raster index, from index 63 down to 0"),
        packed("FIELD_POSITION", tables.position["field"], 6,
               "Field scan position of every raster index"),
    ])
    lines += [
        "",
        "  assign position = field ? FIELD_POSITION[6*raster+:6] : ZIGZAG_POSITION[6*raster+:6];",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def raster_module():
    lines = ["// Raster index of a scan position"] + HEADER + [
        "module rsl_scan_raster (",
        "    input  wire       field,",
        "    input  wire [5:0] position,",
        "    output wire [5:0] raster",
        ");",
        "",
    ]
    lines += tables_block([
        packed("ZIGZAG_RASTER", ZIGZAG, 6,
               "Raster index of every zigzag position, from position 63 down to 0"),
        packed("FIELD_RASTER", FIELD, 6, "Raster index of every field scan position"),
    ])
    lines += [
        "",
        "  assign raster = field ? FIELD_RASTER[6*position+:6] : ZIGZAG_RASTER[6*position+:6];",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def rotation_module(tables):
    lines = ["// Bank rotation of a scan position"] + HEADER + [
        "module rsl_scan_rot (",
        "    input  wire       field,",
        "    input  wire [5:0] position,",
        "    input  wire [2:0] pairs_low,",
        "    output reg  [2:0] rotation",
        ");",
        "",
        "  localparam [2:0] PAIRS_MOD_0 = 3'd0;",
        "  localparam [2:0] PAIRS_MOD_2 = 3'd2;",
        "  localparam [2:0] PAIRS_MOD_4 = 3'd4;",
        "",
    ]
    lines += tables_block([
        packed("ZIGZAG_ROW", [raster // 8 for raster in ZIGZAG], 3,
               "Row v of every zigzag position, from position 63 down to 0"),
        packed("FIELD_ROW", [raster // 8 for raster in FIELD], 3,
               "Row v of every field scan position"),
        packed("ZIGZAG_QUAD", tables.r2["zigzag"], 3,
               "Zigzag rotation of every run of four positions (R2)"),
        packed("FIELD_QUAD", tables.r2["field"], 3,
               "Field scan rotation of every run of four positions"),
        packed("ZIGZAG_PAIR", tables.r4["zigzag"], 3,
               "Zigzag rotation of every run of two positions (R4)"),
        packed("FIELD_PAIR", tables.r4["field"], 3,
               "Field scan rotation of every run of two positions"),
    ])
    lines += [
        "",
        "  wire [2:0] row;",
        "  wire [2:0] quad_rotation;",
        "  wire [2:0] pair_rotation;",
        "",
        "  // Look up the tables of the scan",
        "  assign row = field ? FIELD_ROW[3*position+:3] : ZIGZAG_ROW[3*position+:3];",
        "  assign quad_rotation = field ? FIELD_QUAD[3*position[5:2]+:3] : ZIGZAG_QUAD[3*position[5:2]+:3];",
        "  assign pair_rotation = field ? FIELD_PAIR[3*position[5:1]+:3] : ZIGZAG_PAIR[3*position[5:1]+:3];",
        "",
        "  // Pick the table for the pairs per position, modulo 8",
        "  always @(*) begin",
        "    case (pairs_low)",
        "      PAIRS_MOD_0: rotation = row;",
        "      PAIRS_MOD_2: rotation = quad_rotation;",
        "      PAIRS_MOD_4: rotation = pair_rotation;",
        "      default: rotation = 3'd0 - quad_rotation;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


# Odd tables of both lookups, entry h of the table for `pairs` at slot offset + h
ODD_OFFSET = {1: 0, 3: 64, 5: 256, 7: 576}
ODD_SLOTS = 1024


def odd_table(tables, scan):
    slots = [0] * ODD_SLOTS
    for pairs in ODD_PAIRS:
        for entry, bank in enumerate(tables.odd[scan][pairs]):
            slots[ODD_OFFSET[pairs] + entry] = bank
    return slots


def odd_tables_block(tables):
    return tables_block([
        packed("ZIGZAG_BANK", odd_table(tables, "zigzag"), 3,
               "Zigzag bank of every pair, tables for 1, 3, 5 and 7 pairs from slot 0, 64, 256, 576"),
        packed("FIELD_BANK", odd_table(tables, "field"), 3, "Field scan bank of every pair"),
    ])


def odd_bank_module(tables):
    lines = ["// Half-buffer bank of a pair at odd pairs per position"] + HEADER + [
        "module rsl_scan_odd_bank (",
        "    input  wire       field,",
        "    input  wire [1:0] pairs_odd,",
        "    input  wire [8:0] entry,",
        "    output wire [2:0] bank",
        ");",
        "",
    ]
    lines += odd_tables_block(tables)
    lines += [
        "",
        "  reg [9:0] slot;",
        "",
        "  // Find the slot of the entry in the table of its pairs per position",
        "  always @(*) begin",
        "    case (pairs_odd)",
        "      2'd0: slot = {1'b0, entry};",
        "      2'd1: slot = 10'd64 + {1'b0, entry};",
        "      2'd2: slot = 10'd256 + {1'b0, entry};",
        "      default: slot = 10'd576 + {1'b0, entry};",
        "    endcase",
        "  end",
        "",
        "  assign bank = field ? FIELD_BANK[3*slot+:3] : ZIGZAG_BANK[3*slot+:3];",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def odd_row_module(tables):
    lines = ["// Half-buffer banks of a row at odd pairs per position"] + HEADER + [
        "module rsl_scan_odd_row (",
        "    input  wire        field,",
        "    input  wire [ 1:0] pairs_odd,",
        "    input  wire [ 5:0] row,",
        "    output wire [23:0] banks",
        ");",
        "",
    ]
    lines += odd_tables_block(tables)
    lines += [
        "",
        "  reg [6:0] slot;",
        "",
        "  // Find the first slot of the row in the table of its pairs per position",
        "  always @(*) begin",
        "    case (pairs_odd)",
        "      2'd0: slot = {1'b0, row};",
        "      2'd1: slot = 7'd8 + {1'b0, row};",
        "      2'd2: slot = 7'd32 + {1'b0, row};",
        "      default: slot = 7'd72 + {1'b0, row};",
        "    endcase",
        "  end",
        "",
        "  assign banks = field ? FIELD_BANK[24*slot+:24] : ZIGZAG_BANK[24*slot+:24];",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl", help="folder of the generated RTL tables")
    parser.add_argument("--write", action="store_true",
                        help="write the RTL tables instead of comparing them with the files")
    args = parser.parse_args()

    check_orders()

    # Keep the zigzag tables and solve the field tables
    for name, table, span, step in (("R2", ZIGZAG_R2, 4, 2), ("R4", ZIGZAG_R4, 2, 4)):
        if not column_banks_distinct(ZIGZAG, table, span, step):
            sys.exit(f"zigzag {name} puts two rows of a column in one bank")
    field_r2 = solve(FIELD, 4, 2)
    field_r4 = solve(FIELD, 2, 4)
    if field_r2 is None or field_r4 is None:
        sys.exit("no rotation table exists for the field scan")
    print("field R2: " + " ".join(map(str, field_r2)))
    print("field R4: " + " ".join(map(str, field_r4)))
    odd = {}
    for scan in SCANS:
        odd[scan] = {}
        for pairs in ODD_PAIRS:
            odd[scan][pairs] = solve_odd(ZIGZAG if scan == "zigzag" else FIELD, pairs)
            if odd[scan][pairs] is None:
                sys.exit(f"no bank table exists for {pairs} {scan} pairs per position")
    print("odd pairs per position: bank tables found for " +
          ", ".join(str(pairs) for pairs in ODD_PAIRS) + " pairs in both scans")
    tables = Tables(field_r2, field_r4, odd)

    failures = check_geometries(tables)
    if failures:
        sys.exit(f"scan_rotation: {failures} group geometries fail")
    print("every geometry: no RAM accessed twice in a cycle, every pair read from its own word")

    status = 0
    for name, text in (("rsl_scan_pos", position_module(tables)),
                       ("rsl_scan_raster", raster_module()),
                       ("rsl_scan_rot", rotation_module(tables)),
                       ("rsl_scan_odd_bank", odd_bank_module(tables)),
                       ("rsl_scan_odd_row", odd_row_module(tables))):
        path = f"{args.rtl}/{name}.v"
        if args.write:
            with open(path, "w") as handle:
                handle.write(text)
            print(f"wrote {path}")
            continue
        try:
            with open(path) as handle:
                current = handle.read()
        except OSError:
            current = ""
        if current == text:
            print(f"{path} matches the tables")
        else:
            status = 1
            print(f"FAIL {path} differs from the tables")
            sys.stdout.writelines(difflib.unified_diff(current.splitlines(True), text.splitlines(True),
                                                       path, "generated", n=1))
    if status:
        sys.exit("scan_rotation: FAIL")
    print("scan_rotation: PASS")


if __name__ == "__main__":
    main()
