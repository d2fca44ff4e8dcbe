#!/usr/bin/env python3
# Mutant draw and run

import argparse
import csv
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
WORK = os.path.join(ROOT, "build", "mutants")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "result", "note"]
TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that tools/mutants.py
# applies to a copy of rtl/ under build/mutants/<id>/, never to rtl/ itself.
# The copy is run against the row's test target, and the test must fail.
# Results: killed (the test fails), equivalent (proved at the ports, see the note)
# or waived (with the reason in the note). Rows are only ever added, and a row
# leaves only if it does not build or its line is gone.
"""

# Units, their files and the tests their mutants run. Generated ROMs, the RAM and
# clock-gate wrappers and the top level's wiring are left out. The sbuf and fetch
# mutants run the default build of their testbench only, and the shared coding core
# runs the quantizer and coder testbenches, which build in a fraction of the time.
UNITS = [
    ("common", ["rsl_fifo.v", "rsl_skid.v"], "test-common"),
    ("csr", ["rsl_csr.v", "rsl_csr_check.v"], "test-csr"),
    ("fetch", ["rsl_fetch*.v"], "test-fetch FETCH_BUILDS=default"),
    ("dct", ["rsl_dct*.v"], "test-dct"),
    ("sbuf", ["rsl_sbuf*.v", "rsl_scan*.v"], "test-sbuf SBUF_BUILDS=default:8:8"),
    ("core", ["rsl_qpre.v", "rsl_qmul.v", "rsl_tokenize.v", "rsl_chain.v", "rsl_code.v"],
     "test-ent"),
    ("rcount", ["rsl_rcount*.v"], "test-rcount"),
    ("qsearch", ["rsl_qsearch*.v"], "test-qsearch"),
    ("quant", ["rsl_quant.v"], "test-ent"),
    ("ent", ["rsl_ent*.v"], "test-ent"),
    ("pack", ["rsl_pack*.v"], "test-pack"),
    ("pwr", ["rsl_pwr.v"], "test-top-short"),
]

# Relative run times of the tests, to start the long ones first
WEIGHT = {"test-top-short": 6, "test-sbuf": 5, "test-rcount": 4, "test-fetch": 3, "test-ent": 3,
          "test-qsearch": 2, "test-pack": 2, "test-csr": 2}

DECLARATION = re.compile(
    r"^(wire|reg|integer|genvar|localparam|parameter|input|output|inout|real|function|task|"
    r"`include|`define|`ifdef|`ifndef|`else|`endif|`timescale)\b")
STRUCTURE = re.compile(
    r"^((end\s+)?else(\s+begin)?|(end|begin|endcase|endfunction|endtask|endgenerate|endmodule|"
    r"generate|default\s*:(\s*begin)?)(\s*:\s*\w+)?)$|^(always|for|case|casez|genvar)\b")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
KEYWORDS = {"if", "else", "assign", "begin", "end", "case", "for", "always", "default"}

# Name words that mark a statement as control logic
CONTROL_WORDS = {
    "state", "valid", "ready", "count", "counter", "cnt", "ptr", "pointer", "flush", "idle",
    "busy", "done", "last", "first", "start", "stop", "en", "enable", "full", "empty", "hold",
    "holding", "pending", "stall", "abort", "rst", "req", "ack", "grant", "granted", "take",
    "release", "owner", "round", "sel", "select", "beat", "beats", "burst", "bursts",
    "outstanding", "credit", "wait", "error", "err", "irq", "status", "slot", "push", "pop",
    "issue", "load", "advance", "fire", "accept", "gate", "phase", "timer", "inflight",
    "drain", "active", "remaining", "step", "pass", "held", "blocked", "submit", "go",
    "reject", "flight",
}
CONTROL_ENDINGS = ("valid", "ready", "last", "state", "count", "ptr", "held", "idle", "busy",
                   "done", "full", "empty")

TOKEN = re.compile(
    r"\s+|(?P<number>(\d+)?'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|\d+)|(?P<name>[A-Za-z_$`][\w$]*)|"
    r"(?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|~&|~\||~\^|\^~|.)")


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        text = match.group(0)
        if text.isspace():
            continue
        kind = "number" if match.group("number") else "name" if match.group("name") else "op"
        tokens.append((kind, text, match.start(), match.end()))
    return tokens


def split_comment(text, in_block):
    """Return (code, in_block) with comments blanked, keeping column positions."""
    code = []
    index = 0
    while index < len(text):
        if in_block:
            end = text.find("*/", index)
            if end < 0:
                code.append(" " * (len(text) - index))
                return "".join(code), True
            code.append(" " * (end + 2 - index))
            index = end + 2
            in_block = False
        elif text.startswith("//", index):
            code.append(" " * (len(text) - index))
            break
        elif text.startswith("/*", index):
            in_block = True
        else:
            code.append(text[index])
            index += 1
    return "".join(code), in_block


def annotate(tokens):
    """Give every token its bracket and paren depth."""
    bracket = 0
    paren = 0
    result = []
    for kind, text, start, end in tokens:
        if text == "]":
            bracket -= 1
        if text == ")":
            paren -= 1
        result.append((kind, text, start, end, bracket, paren))
        if text == "[":
            bracket += 1
        if text == "(":
            paren += 1
    return result


def replication_counts(tokens):
    """Indexes of tokens inside the parenthesized count of a replication, {(N){...}}."""
    inside = set()
    for index in range(len(tokens) - 1):
        if tokens[index][1] == "{" and tokens[index + 1][1] == "(":
            depth = 0
            for later in range(index + 1, len(tokens)):
                if tokens[later][1] == "(":
                    depth += 1
                elif tokens[later][1] == ")":
                    depth -= 1
                    if depth == 0:
                        if later + 1 < len(tokens) and tokens[later + 1][1] == "{":
                            inside.update(range(index + 1, later + 1))
                        break
    return inside


def is_operand_end(token):
    return token[0] in ("name", "number") or token[1] in (")", "]", "}")


def assignment_index(tokens):
    """Index of the assignment operator of a line that starts a statement, or -1."""
    depth = 0
    for index, token in enumerate(tokens):
        text = token[1]
        if text in ("[", "(", "{"):
            depth += 1
        elif text in ("]", ")", "}"):
            depth -= 1
        elif depth == 0 and text in ("<=", "=") and index > 0 and is_operand_end(tokens[index - 1]):
            return index
    return -1


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def ternary_arms(tokens, question):
    """Token spans of the two arms of the conditional at index question, or None."""
    base_paren = tokens[question][5]
    nested = 0
    colon = None
    for index in range(question + 1, len(tokens)):
        kind, text, start, end, bracket, paren = tokens[index]
        if paren < base_paren or (paren == base_paren and text in (",", ";", "}")):
            return None
        if bracket == 0 and paren == base_paren:
            if text == "?":
                nested += 1
            elif text == ":":
                if nested == 0:
                    colon = index
                    break
                nested -= 1
    if colon is None or colon == question + 1:
        return None
    last = None
    for index in range(colon + 1, len(tokens)):
        kind, text, start, end, bracket, paren = tokens[index]
        if paren < base_paren or (paren == base_paren and bracket == 0 and
                                  text in (",", ";", "}", "?", ":")):
            last = index
            break
    if last is None or last == colon + 1:
        return None
    if tokens[last][1] in ("?", ":"):
        return None
    return (question + 1, colon - 1), (colon + 1, last - 1)


def mutate(code, continuation=False):
    """First operator of the fixed list that applies to a line: (name, new code) or None."""
    raw = tokenize(code)
    tokens = annotate(raw)
    if not tokens:
        return None
    assign_at = -1 if continuation else assignment_index(raw)
    widths = replication_counts(tokens)
    outside = [i for i, t in enumerate(tokens) if t[4] == 0 and i != assign_at and i not in widths]

    def first(texts, binary=False):
        for index in outside:
            if tokens[index][1] in texts:
                if binary and (index == 0 or not is_operand_end(tokens[index - 1])):
                    continue
                return index
        return None

    swaps = [
        ("eq", {"==": "!="}, False),
        ("ne", {"!=": "=="}, False),
        ("relational", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}, True),
        ("and", {"&&": "||"}, False),
        ("or", {"||": "&&"}, False),
        ("add", {"+": "-"}, True),
        ("sub", {"-": "+"}, True),
        ("bitwise", {"&": "|", "|": "&"}, True),
        ("shift", {"<<": ">>", ">>": "<<"}, False),
    ]
    for name, table, binary in swaps:
        index = first(table, binary)
        if index is not None:
            token = tokens[index]
            return name, replace(code, token[2], token[3], table[token[1]])

    # Swap the arms of a conditional
    for index in outside:
        if tokens[index][1] == "?":
            arms = ternary_arms(tokens, index)
            if arms:
                (a_first, a_last), (b_first, b_last) = arms
                arm_a = code[tokens[a_first][2]:tokens[a_last][3]]
                arm_b = code[tokens[b_first][2]:tokens[b_last][3]]
                new = (code[:tokens[a_first][2]] + arm_b + code[tokens[a_last][3]:tokens[b_first][2]]
                       + arm_a + code[tokens[b_last][3]:])
                return "ternary", new
            break

    # Move a constant bit index by one
    for index, token in enumerate(tokens):
        if (token[1] == "[" and index + 2 < len(tokens) and tokens[index + 1][0] == "number"
                and tokens[index + 1][1].isdigit() and tokens[index + 2][1] == "]" and index > 0
                and (tokens[index - 1][0] == "name" or tokens[index - 1][1] == "]")):
            value = int(tokens[index + 1][1])
            moved = value - 1 if value > 0 else value + 1
            number = tokens[index + 1]
            return "bit-index", replace(code, number[2], number[3], str(moved))

    # Flip a one-bit constant
    flips = {"1'b0": "1'b1", "1'b1": "1'b0", "1'd0": "1'd1", "1'd1": "1'd0"}
    for index in outside:
        if tokens[index][1] in flips:
            token = tokens[index]
            return "constant", replace(code, token[2], token[3], flips[token[1]])

    # Invert an if condition that closes on this line
    for index, token in enumerate(tokens):
        if token[1] == "if" and index + 1 < len(tokens) and tokens[index + 1][1] == "(":
            open_paren = tokens[index + 1]
            for close in range(index + 2, len(tokens)):
                if tokens[close][1] == ")" and tokens[close][5] == open_paren[5]:
                    inner = code[open_paren[3]:tokens[close][2]]
                    return "condition", (code[:open_paren[3]] + "!(" + inner + ")" +
                                         code[tokens[close][2]:])
            return None

    # Drop a logical or bitwise negation
    for index in outside:
        if tokens[index][1] in ("!", "~") and index + 1 < len(tokens):
            token = tokens[index]
            return "negation", code[:token[2]] + code[token[3]:].lstrip()

    # Invert the value of an assignment that ends on this line
    if assign_at >= 0 and tokens[-1][1] == ";" and assign_at + 1 < len(tokens) - 1:
        value_start = tokens[assign_at + 1][2]
        value_end = tokens[-2][3]
        return "invert", (code[:value_start] + "~(" + code[value_start:value_end] + ")" +
                          code[value_end:])
    return None


def base_name(name):
    return re.sub(r"_(reg|next)$", "", name)


def counter_names(lines):
    """Registers of a file that count: a next value of the register plus or minus a step."""
    names = set()
    pattern = re.compile(r"^\s*(\w+)(\[[^=]*\])?\s*<?=\s*(\w+)(\[[^\]]*\])?\s*[-+]\s*[\w']+\s*;")
    for text in lines:
        match = pattern.match(text)
        if match and base_name(match.group(1)) == base_name(match.group(3)):
            names.add(base_name(match.group(1)))
    return names


def control_words(text, counters=frozenset()):
    """Control words in the names of a statement's target, indexes left out."""
    while re.search(r"\[[^\[\]]*\]", text):
        text = re.sub(r"\[[^\[\]]*\]", "", text)
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", text):
        if base_name(name) in counters:
            words.add("counter")
            continue
        parts = [part.lower() for part in name.split("_")]

        # Products of the DCT constants (k1 to k7) are datapath whatever their suffix
        if any(re.fullmatch(r"k\d+", part) for part in parts):
            continue
        words.update(part for part in parts if part in CONTROL_WORDS)
        words.update(part for part in parts if part.endswith(CONTROL_ENDINGS))
        base = [part for part in parts if part not in ("reg", "next")]
        if base and base[-1] == "level":
            words.add("level")
    return words


CONTINUES = (",", "(", "{", "[", "?", "=", "+", "-", "*", "/", "&", "|", "^", "~", "!", "<", ">")


def candidates(path):
    """Statement lines of one RTL file with their kind and fault."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = []
    counters = counter_names(lines)
    in_block = False
    context = None
    depth = 0
    statement_lhs = None
    previous = ""
    begin_depth = 0
    reset_level = None
    for number, text in enumerate(lines, start=1):
        code, in_block = split_comment(text, in_block)
        stripped = code.strip()
        if not stripped:
            continue

        # Skip port lists, declarations and instances up to their end
        if context is None:
            if stripped.startswith("module"):
                context = "header"
            elif DECLARATION.match(stripped) and not stripped.startswith("function"):
                context = "declaration"
            elif stripped.startswith("function"):
                context = "declaration"
            elif INSTANCE.match(stripped) and stripped.split()[0] not in KEYWORDS:
                context = "instance"
                depth = 0
        if context is not None:
            for char in stripped:
                if char == "(":
                    depth += 1
                elif char == ")":
                    depth -= 1
            done = (context == "header" and stripped.endswith(");")) or \
                (context == "declaration" and stripped.endswith(";")) or \
                (context == "instance" and depth <= 0 and stripped.endswith(";"))
            if done:
                context = None
                depth = 0
            continue
        # Track reset branches and statements that run over several lines
        continuation = previous.endswith(CONTINUES) or previous.endswith(("&&", "||"))
        previous = stripped
        in_reset = reset_level is not None and begin_depth > reset_level
        opens_reset = bool(re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*rst\b", stripped))
        if opens_reset and reset_level is None:
            reset_level = begin_depth
        for word in re.findall(r"\b(begin|end)\b", stripped):
            begin_depth += 1 if word == "begin" else -1
            if reset_level is not None and begin_depth <= reset_level and not opens_reset:
                reset_level = None
        if STRUCTURE.match(stripped) or stripped.startswith((".", "$")):
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*rst\s*\)", stripped):
            continue

        raw = tokenize(code)
        at = -1 if continuation else assignment_index(raw)
        is_condition = bool(re.match(r"^(end\s+)?(else\s+)?if\b", stripped))
        if at >= 0:
            statement_lhs = code[:raw[at][2]]
            if raw[0][1] == "assign":
                statement_lhs = code[raw[0][3]:raw[at][2]]
        elif not continuation:
            statement_lhs = None
        fault = mutate(code, continuation)
        if fault is None:
            continue
        if is_condition:
            kind = "control"
        elif statement_lhs is not None and control_words(statement_lhs, counters):
            kind = "control"
        elif statement_lhs is None and control_words(stripped, counters):
            kind = "control"
        else:
            kind = "datapath"

        # Reset values of datapath registers are never read before a write
        if in_reset and kind == "datapath":
            continue
        found.append({
            "line": number,
            "kind": kind,
            "operator": fault[0],
            "old": text.strip(),
            "new": new_line(text, code, fault[1]),
        })
    return found


def new_line(text, code, new_code):
    """The mutated line, keeping its comment."""
    comment = text[len(code.rstrip()):] if text[len(code.rstrip()):].strip() else ""
    return (new_code.rstrip() + comment).strip()


def unit_files():
    result = []
    for unit, patterns, test in UNITS:
        files = []
        for pattern in patterns:
            files.extend(sorted(glob.glob(os.path.join(ROOT, "rtl", pattern))))
        result.append((unit, sorted(set(files)), test))
    return result


def all_candidates():
    pool = []
    for unit, files, test in unit_files():
        for path in files:
            for item in candidates(path):
                item.update(unit=unit, file=os.path.relpath(path, ROOT), test=test)
                pool.append(item)
    return pool


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({field: row.get(field, "") for field in FIELDS})


def random_source(seed, label):
    """A fixed byte stream for shuf, expanded from the seed and the list's label."""
    os.makedirs(os.path.join(WORK, "random"), exist_ok=True)
    path = os.path.join(WORK, "random", re.sub(r"\W", "_", f"{seed}_{label}"))
    with open(path, "wb") as handle:
        for block in range(2048):
            handle.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    return path


def shuffle(items, seed, label):
    source = random_source(seed, label)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def largest_remainder(weights, total, floor, ceiling):
    """Integer shares of total in proportion to weights, within floor and ceiling."""
    shares = dict(floor)
    left = total - sum(shares.values())
    weight_sum = sum(weights.values())
    if left < 0 or weight_sum == 0:
        return shares
    ideal = {key: total * weights[key] / weight_sum for key in weights}
    while left > 0:
        best = None
        for key in weights:
            if shares[key] >= ceiling[key]:
                continue
            gap = ideal[key] - shares[key]
            if best is None or gap > best[0]:
                best = (gap, key)
        if best is None:
            break
        shares[best[1]] += 1
        left -= 1
    return shares


def command_draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in all_candidates() if (item["file"], item["old"]) not in taken]
    units = [unit for unit, files, test in UNITS]
    by_unit = {unit: [item for item in pool if item["unit"] == unit] for unit in units}
    units = [unit for unit in units if by_unit[unit]]
    counts = {unit: {kind: sum(1 for item in by_unit[unit] if item["kind"] == kind)
                     for kind in ("control", "datapath")} for unit in units}

    # Share the draw between units, at least one each
    total = args.control + args.datapath
    weights = {unit: len(by_unit[unit]) for unit in units}
    floor = {unit: 1 for unit in units}
    ceiling = {unit: len(by_unit[unit]) for unit in units}
    per_unit = largest_remainder(weights, total, floor, ceiling)

    # Split each unit's share into control and datapath lines
    ideal = {unit: per_unit[unit] * counts[unit]["control"] / max(1, len(by_unit[unit]))
             for unit in units}
    low = {unit: max(0, per_unit[unit] - counts[unit]["datapath"]) for unit in units}
    high = {unit: min(per_unit[unit], counts[unit]["control"]) for unit in units}
    control = largest_remainder(ideal, args.control, low, high)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = []
    for unit in units:
        for kind, want in (("control", control[unit]), ("datapath", per_unit[unit] - control[unit])):
            if want == 0:
                continue
            items = [item for item in by_unit[unit] if item["kind"] == kind]
            keys = [f"{item['file']}:{item['line']}" for item in items]
            order = shuffle(keys, args.seed, f"{unit}_{kind}")
            lookup = dict(zip(keys, items))
            for key in order[:want]:
                item = lookup[key]
                added.append(dict(item, id=f"m{next_id:02d}", result="", note=""))
                next_id += 1
    for row in added:
        print(f"{row['id']} {row['unit']:8s} {row['kind']:8s} {row['file']}:{row['line']}")
        print(f"    - {row['old']}")
        print(f"    + {row['new']}")
    print(f"drew {len(added)} lines, "
          f"{sum(1 for row in added if row['kind'] == 'control')} control")
    write_table(rows + added)


def command_candidates(args):
    pool = all_candidates()
    for unit, files, test in unit_files():
        items = [item for item in pool if item["unit"] == unit]
        control = sum(1 for item in items if item["kind"] == "control")
        print(f"{unit:8s} {len(items):5d} lines, {control:4d} control, {len(files)} files, {test}")
        if args.verbose:
            for item in items:
                print(f"    {item['kind'][0]} {item['file']}:{item['line']} [{item['operator']}] "
                      f"{item['old']}  ->  {item['new']}")


def locate(lines, row):
    """Index of the row's line in a file, or None when the line is gone."""
    wanted = row["old"]
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == wanted:
        return number
    matches = [index for index, line in enumerate(lines) if line.strip() == wanted]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - number))


def apply(row, destination):
    """Copy rtl/ to destination/rtl and plant the row's fault there."""
    rtl = os.path.join(destination, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl)
    if row is None:
        return True
    path = os.path.join(destination, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def prepare(name, row):
    """A work tree with its own rtl/ and links to everything else."""
    destination = os.path.join(WORK, name)
    shutil.rmtree(destination, ignore_errors=True)
    os.makedirs(destination)
    if not apply(row, destination):
        return None
    for entry in ("Makefile", "dv", "tests", "tools", "sw", "doc"):
        os.symlink(os.path.join(ROOT, entry), os.path.join(destination, entry))
    os.makedirs(os.path.join(destination, "build"))
    os.symlink(os.path.join(ROOT, "build", "model"), os.path.join(destination, "build", "model"))
    return destination


def run_target(name, row, test, jobs, limit, make_args, keep=False):
    """Run one test on a copy of rtl/, with the row's fault or with none."""
    start = time.time()
    directory = prepare(name, row)
    if directory is None:
        return "gone", 0.0, ""
    log = os.path.join(directory, "run.log")
    command = (["make", "--no-print-directory", "-C", directory, "BUILD=build", f"JOBS={jobs}"] +
               make_args + test.split())
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.time() - start, log
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code == 0:
        status = "pass"
    elif built(text):
        status = "fail"
    else:
        status = "no-build"

    # Drop the copy and its build to save space, keeping the log
    if status in ("pass", "fail") and not keep:
        shutil.rmtree(os.path.join(directory, "build"), ignore_errors=True)
        shutil.rmtree(os.path.join(directory, "rtl"), ignore_errors=True)
    return status, time.time() - start, log


def run_proof(row, limit):
    """Prove a mutant equivalent to the real module at its ports with SymbiYosys."""
    start = time.time()
    destination = prepare(row["id"], row)
    if destination is None:
        return "gone", 0.0, ""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    miter = os.path.join(ROOT, "dv", "mutants", f"{module}_miter.sv")
    if not os.path.exists(miter):
        return "no-proof", 0.0, ""
    rtl = os.path.join(ROOT, "rtl")
    with open(os.path.join(destination, "proof.sby"), "w") as handle:
        handle.write(f"""[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I{rtl} {os.path.join(destination, row["file"])}
rename {module} {module}_mutant
read_verilog -I{rtl} {os.path.join(ROOT, row["file"])}
read_verilog -formal {miter}
prep -top {module}_miter
""")
    log = os.path.join(destination, "proof.log")
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "proof.sby"], cwd=destination, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.time() - start, log
    return ("proved" if code == 0 else "not-proved"), time.time() - start, log


def built(text):
    """Whether a failed make got as far as a test: make names the failed target."""
    failed = re.findall(r"make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*?: )?([^\]:]+)\] Error", text)
    return any(target.startswith("test-") for target in failed)


def command_run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    targets = set(args.targets.split()) if args.targets else None
    waiting = [row for row in rows if targets is not None and row["test"].split()[0] not in targets]
    rows = [row for row in rows if row not in waiting]
    tests = sorted({row["test"] for row in rows})
    make_args = shlex.split(args.make_args) if args.make_args else []
    started = time.time()
    os.makedirs(WORK, exist_ok=True)

    # Build the reference model once, as several tests link it
    subprocess.run(["make", "--no-print-directory", "-C", ROOT,
                    os.path.join(ROOT, "build", "model", "librsl_model.a")],
                   check=True, stdout=subprocess.DEVNULL)

    for row in waiting:
        print(f"{row['id']} waiting, {row['test'].split()[0]} has not joined the mutant run",
              flush=True)

    # Every test must also pass on an unchanged copy, built the same way
    jobs = []
    if not args.no_baseline:
        jobs += [("base-" + re.sub(r"[^\w]+", "-", test).strip("-"), None, test) for test in tests]
    jobs += [(row["id"], row, row["test"]) for row in rows]
    results = {}
    baseline = {}

    def work(job):
        name, row, test = job
        if row is not None and row["result"] == "equivalent":
            status, seconds, log = run_proof(row, args.limit)
            results[name] = status
            print(f"{name}: {status} equivalent ({seconds:.0f} s) {row['unit']} "
                  f"{row['file']}:{row['line']} {row['operator']}", flush=True)
            return name
        status, seconds, log = run_target(name, row, test, args.make_jobs, args.limit, make_args,
                                          args.keep)
        results[name] = status
        if row is None:
            baseline[test] = status
            verdict = "passes" if status == "pass" else status
            print(f"baseline {test}: {verdict} ({seconds:.0f} s)", flush=True)
        else:
            verdict = {"fail": "killed", "pass": "survived"}.get(status, status)
            print(f"{name}: {verdict} ({seconds:.0f} s) {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}, {test}", flush=True)
            if verdict != "killed" and log:
                print(f"    log {log}", flush=True)
        return name

    # Longest tests first so that the pool drains evenly
    jobs.sort(key=lambda job: WEIGHT.get(job[2].split()[0], 1), reverse=True)
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        list(pool.map(work, jobs))

    # Count kills, waivers and failures
    passed = 0
    failed = 0
    for test in tests:
        if not args.no_baseline and baseline[test] != "pass":
            print(f"FAIL {test} does not pass without a fault, so its kills do not count")
            failed += 1
    for row in rows:
        status = results[row["id"]]
        baseline_ok = args.no_baseline or baseline[row["test"]] == "pass"
        if status == "fail" and baseline_ok:
            passed += 1
        elif status == "proved":
            passed += 1
        elif status == "pass" and row["result"] == "waived":
            print(f"{row['id']} survives, {row['result']}: {row['note']}")
            passed += 1
        else:
            failed += 1
            print(f"FAIL {row['id']} {status}")
    if args.record:
        table = read_table()
        for row in table:
            if row["id"] in results and row["result"] not in ("waived", "equivalent", "gone"):
                row["result"] = {"fail": "killed", "pass": "survived"}.get(
                    results[row["id"]], results[row["id"]])
        write_table(table)
    print(f"mutants: {len(rows)} run, {len(waiting)} waiting, {time.time() - started:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def command_prove(args):
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None:
        print(f"no mutant {args.id}")
        return 1
    status, seconds, log = run_proof(row, args.limit)
    print(f"{args.id}: {status} ({seconds:.0f} s), log {log}")
    return 0 if status == "proved" else 1


def command_apply(args):
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None:
        print(f"no mutant {args.id}")
        return 1
    destination = prepare(args.id, row)
    if destination is None:
        print(f"{args.id}: line is gone from {row['file']}")
        return 1
    print(f"{args.id} planted in {destination}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw, plant and run RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="draw new lines and add them to the table")
    draw.add_argument("--seed", default="rossland-venc-1")
    draw.add_argument("--control", type=int, default=15)
    draw.add_argument("--datapath", type=int, default=15)

    listing = commands.add_parser("candidates", help="count candidate lines per unit")
    listing.add_argument("--verbose", action="store_true")

    planting = commands.add_parser("apply", help="plant one mutant in build/mutants/<id>")
    planting.add_argument("id")

    proving = commands.add_parser("prove", help="prove one mutant equivalent at its ports")
    proving.add_argument("id")
    proving.add_argument("--limit", type=int, default=1800)

    run = commands.add_parser("run", help="run mutants against their tests")
    run.add_argument("ids", nargs="*")
    run.add_argument("--targets", help="test targets that have joined the run")
    run.add_argument("--parallel", type=int, default=3)
    run.add_argument("--make-jobs", type=int, default=2)
    run.add_argument("--make-args", help="extra make variables for every run")
    run.add_argument("--limit", type=int, default=3600, help="wall-clock limit per run in s")
    run.add_argument("--no-baseline", action="store_true")
    run.add_argument("--record", action="store_true", help="write results into the table")
    run.add_argument("--keep", action="store_true", help="keep every copy and its build")

    args = parser.parse_args()
    if args.command == "draw":
        return command_draw(args)
    if args.command == "candidates":
        return command_candidates(args)
    if args.command == "apply":
        return command_apply(args)
    if args.command == "prove":
        return command_prove(args)
    return command_run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
