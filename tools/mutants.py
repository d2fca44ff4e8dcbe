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
import threading
import time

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
    ("alpha", ["rsl_alpha*.v"], "test-alpha ALPHA_MAX_MBS=8"),
]

# Relative run times of the tests, to start the long ones first
WEIGHT = {"test-top-short": 6, "test-sbuf": 5, "test-rcount": 4, "test-fetch": 3, "test-ent": 3,
          "test-qsearch": 2, "test-pack": 2, "test-csr": 2}

# Line shapes that the draw skips or tracks
DECLARATION = re.compile(
    r"^(wire|reg|integer|genvar|localparam|parameter|input|output|inout|real|function|task|"
    r"`include|`define|`ifdef|`ifndef|`else|`endif|`timescale)\b")
STRUCTURE = re.compile(
    r"^((end\s+)?else(\s+begin)?|(end|begin|endcase|endfunction|endtask|endgenerate|endmodule|"
    r"generate|default\s*:(\s*begin)?)(\s*:\s*\w+)?)$|^(always|for|case|casez|genvar)\b")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
KEYWORDS = {"if", "else", "assign", "begin", "end", "case", "for", "always", "default"}
RESET_IF = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*rst\b")
CONTINUES = (",", "(", "{", "[", "?", "=", "+", "-", "*", "/", "&", "|", "^", "~", "!", "<", ">")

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

# The fixed operator list, in the order tried: swaps of one operator, then the
# arms of a conditional, a constant bit index, a one-bit constant, an if
# condition, a negation and last the value of an assignment
SWAPS = [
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
FLIPS = {"1'b0": "1'b1", "1'b1": "1'b0", "1'd0": "1'd1", "1'd1": "1'd0"}

TOKEN = re.compile(
    r"\s+|(?P<number>(?:\d+)?'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|\d+)|(?P<name>[A-Za-z_$`][\w$]*)|"
    r"(?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|~&|~\||~\^|\^~|.)")


def tokenize(code):
    """Tokens as (kind, text, start, end, bracket depth, paren depth)."""
    tokens = []
    bracket = paren = 0
    for match in TOKEN.finditer(code):
        text = match.group(0)
        if match.lastgroup is None:
            continue
        bracket -= text == "]"
        paren -= text == ")"
        tokens.append((match.lastgroup, text, match.start(), match.end(), bracket, paren))
        bracket += text == "["
        paren += text == "("
    return tokens


def is_operand_end(token):
    return token[0] in ("name", "number") or token[1] in (")", "]", "}")


def assignment_index(tokens):
    """Index of the assignment operator of a line that starts a statement, or -1."""
    depth = 0
    for index, token in enumerate(tokens):
        depth += (token[1] in "[({") - (token[1] in "])}")
        if depth == 0 and token[1] in ("<=", "=") and index > 0 and is_operand_end(tokens[index - 1]):
            return index
    return -1


def replication_counts(tokens):
    """Indexes of tokens inside the parenthesized count of a replication, {(N){...}}."""
    inside = set()
    for index in range(len(tokens) - 1):
        if tokens[index][1] != "{" or tokens[index + 1][1] != "(":
            continue
        depth = 0
        for later in range(index + 1, len(tokens)):
            depth += (tokens[later][1] == "(") - (tokens[later][1] == ")")
            if depth == 0:
                if later + 1 < len(tokens) and tokens[later + 1][1] == "{":
                    inside.update(range(index + 1, later + 1))
                break
    return inside


def ternary_arms(tokens, question):
    """Token spans of the two arms of the conditional at index question, or None."""
    level = tokens[question][5]
    nested = 0
    colon = None
    for index in range(question + 1, len(tokens)):
        text, bracket, paren = tokens[index][1], tokens[index][4], tokens[index][5]
        if paren < level or (paren == level and text in (",", ";", "}")):
            return None
        if bracket == 0 and paren == level and text in ("?", ":"):
            if text == ":" and nested == 0:
                colon = index
                break
            nested += 1 if text == "?" else -1
    if colon is None or colon == question + 1:
        return None
    for last in range(colon + 1, len(tokens)):
        text, bracket, paren = tokens[last][1], tokens[last][4], tokens[last][5]
        if paren < level or (paren == level and bracket == 0 and text in (",", ";", "}", "?", ":")):
            if last == colon + 1 or text in ("?", ":"):
                return None
            return (question + 1, colon - 1), (colon + 1, last - 1)
    return None


def mutate(code, tokens, assign_at):
    """First operator of the fixed list that applies to a line: (name, new code) or None."""
    if not tokens:
        return None
    widths = replication_counts(tokens)
    outside = [i for i, t in enumerate(tokens) if t[4] == 0 and i != assign_at and i not in widths]

    def span(index, text):
        return code[:tokens[index][2]] + text + code[tokens[index][3]:]

    for name, table, binary in SWAPS:
        for index in outside:
            if tokens[index][1] in table and not (
                    binary and (index == 0 or not is_operand_end(tokens[index - 1]))):
                return name, span(index, table[tokens[index][1]])

    # Swap the arms of a conditional
    question = next((i for i in outside if tokens[i][1] == "?"), None)
    arms = question is not None and ternary_arms(tokens, question)
    if arms:
        (a_first, a_last), (b_first, b_last) = arms
        a_start, a_end = tokens[a_first][2], tokens[a_last][3]
        b_start, b_end = tokens[b_first][2], tokens[b_last][3]
        return "ternary", (code[:a_start] + code[b_start:b_end] + code[a_end:b_start] +
                           code[a_start:a_end] + code[b_end:])

    # Move a constant bit index by one
    for index in range(1, len(tokens) - 2):
        number = tokens[index + 1]
        if (tokens[index][1] == "[" and number[0] == "number" and number[1].isdigit()
                and tokens[index + 2][1] == "]"
                and (tokens[index - 1][0] == "name" or tokens[index - 1][1] == "]")):
            value = int(number[1])
            return "bit-index", span(index + 1, str(value - 1 if value > 0 else value + 1))

    for index in outside:
        if tokens[index][1] in FLIPS:
            return "constant", span(index, FLIPS[tokens[index][1]])

    # Invert an if condition that closes on this line, or give up on the line
    for index in range(len(tokens) - 1):
        if tokens[index][1] == "if" and tokens[index + 1][1] == "(":
            opening = tokens[index + 1]
            for close in range(index + 2, len(tokens)):
                if tokens[close][1] == ")" and tokens[close][5] == opening[5]:
                    inner = code[opening[3]:tokens[close][2]]
                    return "condition", code[:opening[3]] + "!(" + inner + ")" + code[tokens[close][2]:]
            return None

    for index in outside:
        if tokens[index][1] in ("!", "~") and index + 1 < len(tokens):
            return "negation", code[:tokens[index][2]] + code[tokens[index][3]:].lstrip()

    # Invert the value of an assignment that ends on this line
    if assign_at >= 0 and tokens[-1][1] == ";" and assign_at + 1 < len(tokens) - 1:
        start, end = tokens[assign_at + 1][2], tokens[-2][3]
        return "invert", code[:start] + "~(" + code[start:end] + ")" + code[end:]
    return None


def base_name(name):
    return re.sub(r"_(reg|next)$", "", name)


def counter_names(lines):
    """Registers of a file that count: a next value of the register plus or minus a step."""
    pattern = re.compile(r"^\s*(\w+)(\[[^=]*\])?\s*<?=\s*(\w+)(\[[^\]]*\])?\s*[-+]\s*[\w']+\s*;")
    matches = [pattern.match(text) for text in lines]
    return {base_name(match.group(1)) for match in matches
            if match and base_name(match.group(1)) == base_name(match.group(3))}


def is_control(text, counters):
    """Whether the names of a statement's target, indexes left out, mark control logic."""
    while re.search(r"\[[^\[\]]*\]", text):
        text = re.sub(r"\[[^\[\]]*\]", "", text)
    for name in re.findall(r"[A-Za-z_]\w*", text):
        parts = [part.lower() for part in name.split("_")]
        base = [part for part in parts if part not in ("reg", "next")]
        if base_name(name) in counters:
            return True

        # Products of the DCT constants (k1 to k7) are datapath whatever their suffix
        if any(re.fullmatch(r"k\d+", part) for part in parts):
            continue
        if any(part in CONTROL_WORDS or part.endswith(CONTROL_ENDINGS) for part in parts):
            return True
        if base and base[-1] == "level":
            return True
    return False


def candidates(path):
    """Statement lines of one RTL file with their kind and fault."""
    with open(path) as handle:
        text = handle.read()
    lines = text.split("\n")

    # Blank the comments, keeping every line and column in place
    codes = re.sub(r"//[^\n]*|/(?=\*).*?(?:\*/|\Z)",
                   lambda match: re.sub(r"[^\n]", " ", match.group()), text, flags=re.S).split("\n")
    found = []
    counters = counter_names(lines)
    context = None
    depth = 0
    target = None
    previous = ""
    begin_depth = 0
    reset_level = None
    for number, (text, code) in enumerate(zip(lines, codes), start=1):
        stripped = code.strip()
        if not stripped:
            continue

        # Skip port lists, declarations and instances up to their end
        if context is None:
            if stripped.startswith("module"):
                context = "header"
            elif DECLARATION.match(stripped) or stripped.startswith("function"):
                context = "declaration"
            elif INSTANCE.match(stripped) and stripped.split()[0] not in KEYWORDS:
                context = "instance"
                depth = 0
        if context is not None:
            depth += stripped.count("(") - stripped.count(")")
            if stripped.endswith(");" if context == "header" else ";") and (
                    context != "instance" or depth <= 0):
                context = None
                depth = 0
            continue

        # Track reset branches and statements that run over several lines
        continuation = previous.endswith(CONTINUES)
        previous = stripped
        in_reset = reset_level is not None and begin_depth > reset_level
        opens_reset = bool(RESET_IF.match(stripped))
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

        # Classify by the statement's target, or by the line where there is none
        tokens = tokenize(code)
        at = -1 if continuation else assignment_index(tokens)
        if at >= 0:
            target = code[tokens[0][3] if tokens[0][1] == "assign" else 0:tokens[at][2]]
        elif not continuation:
            target = None
        fault = mutate(code, tokens, at)
        if fault is None:
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\b", stripped) or is_control(
                stripped if target is None else target, counters):
            kind = "control"
        else:
            kind = "datapath"

        # Reset values of datapath registers are never read before a write
        if in_reset and kind == "datapath":
            continue
        comment = text[len(code.rstrip()):]
        found.append({"line": number, "kind": kind, "operator": fault[0], "old": text.strip(),
                      "new": (fault[1].rstrip() + (comment if comment.strip() else "")).strip()})
    return found


def unit_files():
    for unit, patterns, test in UNITS:
        files = {path for pattern in patterns for path in glob.glob(os.path.join(ROOT, "rtl", pattern))}
        yield unit, sorted(files), test


def all_candidates():
    return [dict(item, unit=unit, file=os.path.relpath(path, ROOT), test=test)
            for unit, files, test in unit_files() for path in files for item in candidates(path)]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows({field: row.get(field, "") for field in FIELDS} for row in rows)


def shuffle(items, seed, label):
    """Shuffle with shuf, from a fixed byte stream expanded from the seed and the label."""
    os.makedirs(os.path.join(WORK, "random"), exist_ok=True)
    source = os.path.join(WORK, "random", re.sub(r"\W", "_", f"{seed}_{label}"))
    with open(source, "wb") as handle:
        for block in range(2048):
            handle.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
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
        open_keys = [key for key in weights if shares[key] < ceiling[key]]
        if not open_keys:
            break
        best = max(open_keys, key=lambda key: ideal[key] - shares[key])
        shares[best] += 1
        left -= 1
    return shares


def added_lines(revision, path, cache={}):
    """Line numbers of path that git shows as added or changed since revision."""
    if path not in cache:
        diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
        numbers = set()
        for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.M):
            numbers.update(range(int(start), int(start) + int(count or 1)))
        cache[path] = numbers
    return cache[path]


def command_draw(args):
    if args.list:
        pool = all_candidates()
        for unit, files, test in unit_files():
            items = [item for item in pool if item["unit"] == unit]
            control = sum(item["kind"] == "control" for item in items)
            print(f"{unit:8s} {len(items):5d} lines, {control:4d} control, {len(files)} files, {test}")
            for item in items:
                print(f"    {item['kind'][0]} {item['file']}:{item['line']} [{item['operator']}] "
                      f"{item['old']}  ->  {item['new']}")
        return 0
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in all_candidates() if (item["file"], item["old"]) not in taken]
    if args.since:
        pool = [item for item in pool if item["line"] in added_lines(args.since, item["file"])]
    by_unit = {unit: [item for item in pool if item["unit"] == unit] for unit, _, _ in UNITS
               if not args.units or unit in args.units.split(",")}
    units = [unit for unit in by_unit if by_unit[unit]]
    control_lines = {unit: sum(item["kind"] == "control" for item in by_unit[unit]) for unit in units}

    # Share the draw between units, at least one each, then split each share
    # into control and datapath lines
    per_unit = largest_remainder({unit: len(by_unit[unit]) for unit in units},
                                 args.control + args.datapath, dict.fromkeys(units, 1),
                                 {unit: len(by_unit[unit]) for unit in units})
    control = largest_remainder(
        {unit: per_unit[unit] * control_lines[unit] / len(by_unit[unit]) for unit in units},
        args.control,
        {unit: max(0, per_unit[unit] - len(by_unit[unit]) + control_lines[unit]) for unit in units},
        {unit: min(per_unit[unit], control_lines[unit]) for unit in units})

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = []
    for unit in units:
        for kind, want in (("control", control[unit]), ("datapath", per_unit[unit] - control[unit])):
            if want == 0:
                continue
            items = {f"{item['file']}:{item['line']}": item
                     for item in by_unit[unit] if item["kind"] == kind}
            for key in shuffle(list(items), args.seed, f"{unit}_{kind}")[:want]:
                added.append(dict(items[key], id=f"m{next_id:02d}", result="", note=""))
                next_id += 1
    for row in added:
        print(f"{row['id']} {row['unit']:8s} {row['kind']:8s} {row['file']}:{row['line']}")
        print(f"    - {row['old']}")
        print(f"    + {row['new']}")
    print(f"drew {len(added)} lines, {sum(row['kind'] == 'control' for row in added)} control")
    write_table(rows + added)


def prepare(name, row):
    """A work tree with its own rtl/, the row's fault planted, and links to the rest."""
    destination = os.path.join(WORK, name)
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(destination, "rtl"))
    if row is not None:
        path = os.path.join(destination, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")

        # Take the row's line, or the nearest line with its text when lines have moved
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if not matches:
            return None
        index = min(matches, key=lambda index: abs(index - int(row["line"]) + 1))
        lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
    for entry in ("Makefile", "dv", "tests", "tools", "sw", "doc"):
        os.symlink(os.path.join(ROOT, entry), os.path.join(destination, entry))
    os.makedirs(os.path.join(destination, "build"))
    os.symlink(os.path.join(ROOT, "build", "model"), os.path.join(destination, "build", "model"))
    return destination


def run_bounded(command, log, limit, cwd=None):
    """Run a command into its log under a wall-clock limit: exit code, or None on time-out."""
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_target(name, row, test, args, make_args):
    """Run one test on a copy of rtl/, with the row's fault or with none."""
    directory = prepare(name, row)
    if directory is None:
        return "gone", ""
    log = os.path.join(directory, "run.log")
    code = run_bounded(["make", "--no-print-directory", "-C", directory, "BUILD=build",
                        f"JOBS={args.make_jobs}"] + make_args + test.split(), log, args.limit)
    with open(log, errors="replace") as handle:
        failed = re.findall(r"make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*?: )?([^\]:]+)\] Error",
                            handle.read())
    if code is None:
        return "timeout", log

    # A failed make got as far as a test when it names a test target
    status = "pass" if code == 0 else "fail" if any(t.startswith("test-") for t in failed) \
        else "no-build"

    # Drop the copy and its build to save space, keeping the log
    if status != "no-build" and not args.keep:
        shutil.rmtree(os.path.join(directory, "build"), ignore_errors=True)
        shutil.rmtree(os.path.join(directory, "rtl"), ignore_errors=True)
    return status, log


def run_proof(row, limit):
    """Prove a mutant equivalent to the real module, with a yosys equivalence script or a
    SymbiYosys miter from dv/mutants."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    equiv = os.path.join(ROOT, "dv", "mutants", f"{module}_equiv.ys")
    miter = os.path.join(ROOT, "dv", "mutants", f"{module}_miter.sv")
    destination = prepare(row["id"], row)
    if destination is None:
        return "gone", ""
    rtl = os.path.join(ROOT, "rtl")
    log = os.path.join(destination, "proof.log")

    # Match the nets of both copies by name and prove them equal by induction
    if os.path.exists(equiv):
        with open(equiv) as handle:
            script = handle.read().format(root=ROOT, rtl=rtl, original=os.path.join(ROOT, row["file"]),
                                          mutant=os.path.join(destination, row["file"]))
        with open(os.path.join(destination, "proof.ys"), "w") as handle:
            handle.write(script)
        code = run_bounded(["yosys", "-q", "-l", log, "proof.ys"],
                           os.path.join(destination, "proof.out"), limit, cwd=destination)
        return {None: "timeout", 0: "proved"}.get(code, "not-proved"), log

    # Otherwise run both copies side by side in the miter
    if not os.path.exists(miter):
        return "no-proof", ""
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
flatten
techmap t:$shiftx
setundef -anyseq
""")
    code = run_bounded(["sby", "-f", "proof.sby"], log, limit, cwd=destination)
    return {None: "timeout", 0: "proved"}.get(code, "not-proved"), log


def command_run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    targets = args.targets.split() if args.targets else None
    waiting = [row for row in rows if targets is not None and row["test"].split()[0] not in targets]
    rows = [row for row in rows if row not in waiting]
    tests = sorted({row["test"] for row in rows})
    make_args = shlex.split(args.make_args or "")
    started = time.time()
    os.makedirs(WORK, exist_ok=True)

    # Build the reference model once, as several tests link it
    subprocess.run(["make", "--no-print-directory", "-C", ROOT,
                    os.path.join(ROOT, "build", "model", "librsl_model.a")],
                   check=True, stdout=subprocess.DEVNULL)
    for row in waiting:
        print(f"{row['id']} waiting, {row['test'].split()[0]} has not joined the mutant run",
              flush=True)

    # Every test must also pass on an unchanged copy, built the same way. Baselines
    # go first, longest tests first, and a test's mutants wait for its baseline, so
    # that their builds find the unchanged C++ in the compiler cache.
    jobs = [(test, None) for test in tests] + [(row["test"], row) for row in rows]
    jobs.sort(key=lambda job: (job[1] is not None, -WEIGHT.get(job[0].split()[0], 1)))
    finished = set()
    results = {}
    turn = threading.Condition()

    def take():
        with turn:
            while jobs:
                job = next((job for job in jobs if job[1] is None or job[0] in finished or
                            job[1]["result"] == "equivalent"), None)
                if job:
                    jobs.remove(job)
                    return job
                turn.wait()
        return None

    def work(test, row):
        start = time.time()
        name = row["id"] if row else "base-" + re.sub(r"[^\w]+", "-", test).strip("-")
        try:
            if row and row["result"] == "equivalent":
                status, log = run_proof(row, args.limit)
            else:
                status, log = run_target(name, row, test, args, make_args)
        except Exception as error:
            status, log = f"error ({error})", ""
        seconds = f"({time.time() - start:.0f} s)"
        if row is None:
            print(f"baseline {test}: {'passes' if status == 'pass' else status} {seconds}", flush=True)
        elif row["result"] == "equivalent":
            print(f"{name}: {status} equivalent {seconds} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}", flush=True)
        else:
            verdict = {"fail": "killed", "pass": "survived"}.get(status, status)
            print(f"{name}: {verdict} {seconds} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}, {test}", flush=True)
            if verdict != "killed" and log:
                print(f"    log {log}", flush=True)
        with turn:
            results[test if row is None else row["id"]] = status
            if row is None:
                finished.add(test)
            turn.notify_all()

    def worker():
        while (job := take()) is not None:
            work(*job)

    threads = [threading.Thread(target=worker) for _ in range(args.parallel)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Count kills, proofs and waivers, each only where its test passes unchanged
    broken = [test for test in tests if results[test] != "pass"]
    failures = []
    for row in rows:
        status = results[row["id"]]
        if status == "pass" and row["result"] == "waived":
            print(f"{row['id']} survives, waived: {row['note']}")
        elif status != "proved" and (status != "fail" or results[row["test"]] != "pass"):
            failures.append(f"{row['id']} {status}")
    for test in broken:
        print(f"FAIL {test} does not pass without a fault, so its kills do not count")
    for failure in failures:
        print(f"FAIL {failure}")
    if args.record:
        table = read_table()
        for row in table:
            if row["id"] in results and row["result"] not in ("waived", "equivalent", "gone"):
                row["result"] = {"fail": "killed", "pass": "survived"}.get(
                    results[row["id"]], results[row["id"]])
        write_table(table)
    print(f"mutants: {len(rows)} run, {len(waiting)} waiting, {time.time() - started:.0f} s")
    print(f"{len(rows) - len(failures)} passed, {len(failures) + len(broken)} failed")
    return 1 if failures or broken else 0


def main():
    parser = argparse.ArgumentParser(description="Draw, plant and run RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="draw new lines and add them to the table")
    draw.add_argument("--seed", default="rossland-venc-1")
    draw.add_argument("--control", type=int, default=15)
    draw.add_argument("--datapath", type=int, default=15)
    draw.add_argument("--list", action="store_true", help="list every candidate line, draw none")
    draw.add_argument("--units", help="draw only from these units, comma-separated")
    draw.add_argument("--since", help="draw only lines added or changed since this git revision")
    draw.set_defaults(handler=command_draw)

    run = commands.add_parser("run", help="run mutants against their tests")
    run.add_argument("ids", nargs="*")
    run.add_argument("--targets", help="test targets that have joined the run")
    run.add_argument("--parallel", type=int, default=3)
    run.add_argument("--make-jobs", default="",
                     help="Verilator build jobs of each copy, none to share the job server")
    run.add_argument("--make-args", help="extra make variables for every run")
    run.add_argument("--limit", type=int, default=3600, help="wall-clock limit per run in s")
    run.add_argument("--record", action="store_true", help="write results into the table")
    run.add_argument("--keep", action="store_true", help="keep every copy and its build")
    run.set_defaults(handler=command_run)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
