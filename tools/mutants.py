#!/usr/bin/env python3
# Mutant draw and run

import argparse, csv, glob, hashlib, os, re, shlex, shutil, signal, subprocess, sys, time
from concurrent.futures import ThreadPoolExecutor, wait

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
BUILD = os.path.join(ROOT, "build")
WORK = os.path.join(BUILD, "mutants")
LIMIT = 3600
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "result", "note"]
TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that tools/mutants.py
# applies to a copy of rtl/ under build/mutants/<id>/, never to rtl/ itself.
# The copy is run against the row's test target, and the test must fail. Where a
# target has several builds, the row names the one build that its run makes, so that a
# copy builds one testbench; make test runs every build of every target.
# Results: killed (the test fails), equivalent (proved at the ports, see the note)
# or waived (with the reason in the note). Rows are only ever added, and a row
# leaves only if it does not build or its line is gone.
"""

# Units and their files. Generated ROMs, the RAM and clock-gate wrappers and the top
# level's wiring are left out.
UNITS = [
    ("common", ["rsl_fifo.v", "rsl_skid.v"]),
    ("csr", ["rsl_csr.v", "rsl_csr_regs.v", "rsl_csr_queue.v", "rsl_csr_frame.v", "rsl_csr_result.v",
             "rsl_csr_check.v"]),
    ("fetch", ["rsl_fetch*.v"]),
    ("dct", ["rsl_dct*.v"]),
    ("sbuf", ["rsl_sbuf*.v", "rsl_scan*.v"]),
    ("core", ["rsl_qpre.v", "rsl_qmul.v", "rsl_tokenize.v", "rsl_chain.v", "rsl_code.v"]),
    ("rcount", ["rsl_rcount*.v"]),
    ("qsearch", ["rsl_qsearch*.v"]),
    ("quant", ["rsl_quant.v"]),
    ("ent", ["rsl_ent*.v"]),
    ("pack", ["rsl_pack*.v"]),
    ("pwr", ["rsl_pwr.v"]),
    ("alpha", ["rsl_alpha*.v"]),
    ("proxy", ["rsl_proxy*.v"]),
]

# The one build that a row runs, at two lanes and at three, by unit or by file. The
# shared coding core runs the quantizer and coder testbenches, and rsl_pwr runs the
# register testbench, which instantiates it twice. A unit without a three-lane build
# is left out of a three-lane draw. The counter bank is one of them, because its
# testbench builds it at two lanes only.
TESTS = {
    "common": ("test-common", None),
    "csr": ("test-csr CSR_BUILDS=default", "test-csr CSR_BUILDS=lanes3"),
    "fetch": ("test-fetch FETCH_BUILDS=default PROXY_BUILDS=",
              "test-fetch FETCH_BUILDS=lanes3 PROXY_BUILDS="),
    "dct": ("test-dct DCT_BUILDS=lanes2", "test-dct DCT_BUILDS=lanes3"),
    "sbuf": ("test-sbuf SBUF_BUILDS=default:8:8", "test-sbuf SBUF_BUILDS=lanes3:8:8:3"),
    "rsl_qpre.v": ("test-ent ENT_BUILDS=quant", "test-ent ENT_BUILDS=quant_lanes3"),
    "rsl_qmul.v": ("test-ent ENT_BUILDS=quant", "test-ent ENT_BUILDS=quant_lanes3"),
    "core": ("test-ent ENT_BUILDS=ent", "test-ent ENT_BUILDS=ent_lanes3"),
    "rsl_rcount_counter.v": ("test-rcount RCOUNT_BUILDS=bank4", "test-rcount RCOUNT_BUILDS=token24"),
    "rcount": ("test-rcount RCOUNT_BUILDS=bank4", None),
    "qsearch": ("test-qsearch QSEARCH_BUILDS=search8", None),
    "quant": ("test-ent ENT_BUILDS=quant", "test-ent ENT_BUILDS=quant_lanes3"),
    "ent": ("test-ent ENT_BUILDS=ent", "test-ent ENT_BUILDS=ent_lanes3"),
    "pack": ("test-pack PACK_BUILDS=w256", None),
    "pwr": ("test-csr CSR_BUILDS=default", "test-csr CSR_BUILDS=lanes3"),
    "alpha": ("test-alpha ALPHA_MAX_MBS=8", None),
    "proxy": ("test-proxy PROXY_UNIT_BUILDS=default", "test-proxy PROXY_UNIT_BUILDS=lanes3"),
}


def row_test(unit, path, lanes):
    tests = TESTS.get(os.path.basename(path), TESTS[unit])
    return tests[0 if lanes == 2 else 1]


# Relative run times of the tests, to start the long ones first
WEIGHT = {"test-sbuf": 5, "test-rcount": 4, "test-fetch": 3, "test-ent": 3, "test-qsearch": 2,
          "test-pack": 2, "test-csr": 2}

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
CONTROL_WORDS = set("""state valid ready count counter cnt ptr pointer flush idle busy done last
    first start stop en enable full empty hold holding pending stall abort rst req ack grant
    granted take release owner round sel select beat beats burst bursts outstanding credit wait
    error err irq status slot push pop issue load advance fire accept gate phase timer inflight
    drain active remaining step pass held blocked submit go reject flight""".split())
CONTROL_ENDINGS = tuple("valid ready last state count ptr held idle busy done full empty".split())

# The fixed operator list, in the order tried: swaps of one operator (binary ones need
# an operand on their left), then the arms of a conditional, a constant bit index, a
# one-bit constant, an if condition, a negation and last the value of an assignment
SWAPS = [("eq", {"==": "!="}, False), ("ne", {"!=": "=="}, False),
         ("relational", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}, True),
         ("and", {"&&": "||"}, False), ("or", {"||": "&&"}, False), ("add", {"+": "-"}, True),
         ("sub", {"-": "+"}, True), ("bitwise", {"&": "|", "|": "&"}, True),
         ("shift", {"<<": ">>", ">>": "<<"}, False)]
FLIPS = {"1'b0": "1'b1", "1'b1": "1'b0", "1'd0": "1'd1", "1'd1": "1'd0"}

TOKEN = re.compile(
    r"\s+|(?P<number>(?:\d+)?'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|\d+)|(?P<name>[A-Za-z_$`][\w$]*)|"
    r"(?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|~&|~\||~\^|\^~|.)")


def tokenize(code):
    # Tokens as (kind, text, start, end, bracket depth, paren depth)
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


def operand_end(token):
    return token[0] in ("name", "number") or token[1] in (")", "]", "}")


def assignment_index(tokens):
    depth = 0
    for index, token in enumerate(tokens):
        depth += (token[1] in "[({") - (token[1] in "])}")
        if depth == 0 and token[1] in ("<=", "=") and index > 0 and operand_end(tokens[index - 1]):
            return index
    return -1


def closing(tokens, opening):
    return next((index for index in range(opening + 1, len(tokens))
                 if tokens[index][1] == ")" and tokens[index][5] == tokens[opening][5]), None)


def replication_counts(tokens):
    # Find the tokens inside the count of a replication, {(N){...}}
    inside = set()
    for index in range(len(tokens) - 1):
        if tokens[index][1] == "{" and tokens[index + 1][1] == "(":
            close = closing(tokens, index + 1)
            if close is not None and close + 1 < len(tokens) and tokens[close + 1][1] == "{":
                inside.update(range(index + 1, close + 1))
    return inside


def ternary_arms(tokens, question):
    # Find the two arms of the conditional at question, as character spans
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
            return (tokens[question + 1][2], tokens[colon - 1][3],
                    tokens[colon + 1][2], tokens[last - 1][3])
    return None


def mutate(code, tokens, assign_at):
    # Take the first operator of the fixed list that applies: (name, new code) or None
    if not tokens:
        return None
    widths = replication_counts(tokens)
    outside = [i for i, t in enumerate(tokens) if t[4] == 0 and i != assign_at and i not in widths]

    def span(index, text):
        return code[:tokens[index][2]] + text + code[tokens[index][3]:]

    for name, table, binary in SWAPS:
        for index in outside:
            if tokens[index][1] in table and not (
                    binary and (index == 0 or not operand_end(tokens[index - 1]))):
                return name, span(index, table[tokens[index][1]])

    # Swap the arms of a conditional
    question = next((i for i in outside if tokens[i][1] == "?"), None)
    arms = question is not None and ternary_arms(tokens, question)
    if arms:
        a_start, a_end, b_start, b_end = arms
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
            close = closing(tokens, index + 1)
            if close is None:
                return None
            start, end = tokens[index + 1][3], tokens[close][2]
            return "condition", code[:start] + "!(" + code[start:end] + ")" + code[end:]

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


def is_control(text, counters):
    # Judge a statement by the names of its target, indexes left out
    while re.search(r"\[[^\[\]]*\]", text):
        text = re.sub(r"\[[^\[\]]*\]", "", text)
    for name in re.findall(r"[A-Za-z_]\w*", text):
        parts = [part.lower() for part in name.split("_")]
        if base_name(name) in counters:
            return True

        # Products of the DCT constants (k1 to k7) are datapath whatever their suffix
        if any(re.fullmatch(r"k\d+", part) for part in parts):
            continue
        if (any(part in CONTROL_WORDS or part.endswith(CONTROL_ENDINGS) for part in parts)
                or [part for part in parts if part not in ("reg", "next")][-1:] == ["level"]):
            return True
    return False


def candidates(path):
    with open(path) as handle:
        text = handle.read()
    lines = text.split("\n")

    # Blank the comments, keeping every line and column in place
    codes = re.sub(r"//[^\n]*|/(?=\*).*?(?:\*/|\Z)",
                   lambda match: re.sub(r"[^\n]", " ", match.group()), text, flags=re.S).split("\n")

    # Find the counters, registers whose next value is their own plus or minus a step
    step = re.compile(r"^\s*(\w+)(\[[^=]*\])?\s*<?=\s*(\w+)(\[[^\]]*\])?\s*[-+]\s*[\w']+\s*;")
    counters = {base_name(match.group(1)) for match in map(step.match, lines)
                if match and base_name(match.group(1)) == base_name(match.group(3))}

    # Find the elaboration checks, generate conditions whose block only stops the build.
    # A fault there either breaks the build or changes nothing in a legal build.
    checks = set()
    filled = [(number, code.strip()) for number, code in enumerate(codes, start=1) if code.strip()]
    for (number, code), (_, following) in zip(filled, filled[1:]):
        if re.match(r"^if\s*\(.*\)\s*begin\b", code) and following.startswith(("$error", "$fatal")):
            checks.add(number)

    found = []
    context = target = reset_level = None
    depth = begin_depth = 0
    previous = ""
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
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*rst\s*\)", stripped) or number in checks:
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
        control = re.match(r"^(end\s+)?(else\s+)?if\b", stripped) or is_control(
            stripped if target is None else target, counters)

        # Skip reset values of datapath registers, which are never read before a write
        if in_reset and not control:
            continue
        comment = text[len(code.rstrip()):]
        found.append({"line": number, "kind": "control" if control else "datapath",
                      "operator": fault[0], "old": text.strip(),
                      "new": (fault[1].rstrip() + (comment if comment.strip() else "")).strip()})
    return found


def unit_files(patterns):
    return sorted({path for pattern in patterns
                   for path in glob.glob(os.path.join(ROOT, "rtl", pattern))})


def all_candidates(lanes=2):
    return [dict(item, unit=unit, file=os.path.relpath(path, ROOT), test=row_test(unit, path, lanes))
            for unit, patterns in UNITS for path in unit_files(patterns)
            if row_test(unit, path, lanes) for item in candidates(path)]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows({field: row.get(field, "") for field in FIELDS} for row in rows)


def shuffle(items, seed, label):
    # Feed shuf a fixed byte stream expanded from the seed and the label
    os.makedirs(os.path.join(WORK, "random"), exist_ok=True)
    source = os.path.join(WORK, "random", re.sub(r"\W", "_", f"{seed}_{label}"))
    with open(source, "wb") as handle:
        for block in range(2048):
            handle.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def largest_remainder(weights, total, floor, ceiling):
    # Share out total in proportion to weights, within floor and ceiling
    shares = dict(floor)
    weight_sum = sum(weights.values())
    for _ in range(total - sum(shares.values()) if weight_sum else 0):
        open_keys = [key for key in weights if shares[key] < ceiling[key]]
        if not open_keys:
            break
        best = max(open_keys, key=lambda key: total * weights[key] / weight_sum - shares[key])
        shares[best] += 1
    return shares


def added_lines(revision, path, skip):
    # Lines last changed after the revision. Blame follows lines moved or copied from
    # another file, so that a split module counts only its new lines, and lines whose
    # commit starts with one of the skip prefixes are left out.
    blame = subprocess.run(["git", "blame", "-w", "-M", "-C", "--line-porcelain",
                            f"{revision}..HEAD", "--", path], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout
    numbers = set()
    commit = number = None
    boundary = False
    for line in blame.split("\n"):
        header = re.match(r"^([0-9a-f]{40}) \d+ (\d+)", line)
        if header:
            commit, number, boundary = header.group(1), int(header.group(2)), False
        elif line == "boundary":
            boundary = True
        elif line.startswith("\t") and not boundary and not any(
                commit.startswith(prefix) for prefix in skip):
            numbers.add(number)
    return numbers


def command_draw(args):
    pool = all_candidates(args.lanes)
    if args.list:
        for unit, patterns in UNITS:
            items = [item for item in pool if item["unit"] == unit]
            control = sum(item["kind"] == "control" for item in items)
            files = len(unit_files(patterns))
            print(f"{unit:8s} {len(items):5d} lines, {control:4d} control, {files} files")
            for item in items:
                print(f"    {item['kind'][0]} {item['file']}:{item['line']} [{item['operator']}] "
                      f"{item['old']}  ->  {item['new']}  ({item['test']})")
        return 0

    # Leave out lines already in the table, and with --since lines that have not changed
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in pool if (item["file"], item["old"]) not in taken]
    if args.since:
        skip = set(args.skip.split(",")) if args.skip else set()
        changed = {path: added_lines(args.since, path, skip)
                   for path in {item["file"] for item in pool}}
        pool = [item for item in pool if item["line"] in changed[item["file"]]]
    by_unit = {unit: [item for item in pool if item["unit"] == unit] for unit, _ in UNITS
               if not args.units or unit in args.units.split(",")}
    units = [unit for unit in by_unit if by_unit[unit]]
    sizes = {unit: len(by_unit[unit]) for unit in units}
    control_lines = {unit: sum(item["kind"] == "control" for item in by_unit[unit]) for unit in units}

    # Share the draw between units, at least one each, then split each share
    # into control and datapath lines
    per_unit = largest_remainder(sizes, args.control + args.datapath, dict.fromkeys(units, 1), sizes)
    control = largest_remainder(
        {unit: per_unit[unit] * control_lines[unit] / sizes[unit] for unit in units},
        args.control,
        {unit: max(0, per_unit[unit] - sizes[unit] + control_lines[unit]) for unit in units},
        {unit: min(per_unit[unit], control_lines[unit]) for unit in units})

    # Shuffle each unit's lines of a kind and take its share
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
    return 0


def prepare(name, row):
    destination = os.path.join(WORK, name)
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(destination, "rtl"))

    # Plant the fault on the row's line, or on the nearest line with its text when lines
    # have moved
    if row is not None:
        path = os.path.join(destination, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if not matches:
            return None
        index = min(matches, key=lambda index: abs(index - int(row["line"]) + 1))
        lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))

    # Link the rest of the tree and the reference model build
    for entry in ("Makefile", "dv", "tests", "tools", "sw", "doc"):
        os.symlink(os.path.join(ROOT, entry), os.path.join(destination, entry))
    os.makedirs(os.path.join(destination, "build"))
    os.symlink(os.path.join(BUILD, "model"), os.path.join(destination, "build", "model"))
    return destination


def run_bounded(command, log, cwd, stop_at_failure=False):
    # Return the exit code, FAILED_CASE when a test case printed its failure and the run
    # was stopped there, or None when the wall-clock limit ran out
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = time.time() + LIMIT
        while True:
            try:
                return process.wait(timeout=2 if stop_at_failure else LIMIT)
            except subprocess.TimeoutExpired:
                pass
            if stop_at_failure and failed_case(log):
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return FAILED_CASE
            if time.time() >= deadline:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None


# A line that a testbench or a test script prints for a failed case. Every testbench
# ends in an error exit once one of its cases has failed, and a passing run prints no
# such line, so a mutant's run stops at the first one.
FAILED_CASE = "failed case"
FAILED_LINE = re.compile(r"^\s*FAIL\b", re.MULTILINE)


def failed_case(log):
    with open(log, errors="replace") as handle:
        return FAILED_LINE.search(handle.read()) is not None


def prove(directory, row):
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    equiv = os.path.join(ROOT, "dv", "mutants", f"{module}_equiv.ys")
    miter = os.path.join(ROOT, "dv", "mutants", f"{module}_miter.sv")
    rtl = os.path.join(ROOT, "rtl")
    original = os.path.join(ROOT, row["file"])
    mutant = os.path.join(directory, row["file"])
    log = os.path.join(directory, "proof.log")

    # Pair the nets of both copies by name and prove them equal by induction
    if os.path.exists(equiv):
        with open(equiv) as handle:
            script = handle.read().format(root=ROOT, rtl=rtl, original=original, mutant=mutant)
        with open(os.path.join(directory, "proof.ys"), "w") as handle:
            handle.write(script)
        code = run_bounded(["yosys", "-q", "-l", log, "proof.ys"],
                           os.path.join(directory, "proof.out"), directory)

    # Otherwise run both copies side by side in the miter
    elif os.path.exists(miter):
        with open(os.path.join(directory, "proof.sby"), "w") as handle:
            handle.write(f"""[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I{rtl} {mutant}
rename {module} {module}_mutant
read_verilog -I{rtl} {original}
read_verilog -formal {miter}
prep -top {module}_miter
flatten
techmap t:$shiftx
setundef -anyseq
""")
        code = run_bounded(["sby", "-f", "proof.sby"], log, directory)
    else:
        return "no-proof", ""
    return {None: "timeout", 0: "proved"}.get(code, "not-proved"), log


def run_copy(name, test, row, make_args):
    directory = prepare(name, row)
    if directory is None:
        return "gone", ""
    if row is not None and row["result"] == "equivalent":
        return prove(directory, row)
    log = os.path.join(directory, "run.log")
    code = run_bounded(["make", "--no-print-directory", "-C", directory, "BUILD=build", "JOBS="]
                       + make_args + test.split(), log, None, stop_at_failure=row is not None)
    if code is None:
        return "timeout", log
    if code == FAILED_CASE:
        shutil.rmtree(os.path.join(directory, "build"), ignore_errors=True)
        shutil.rmtree(os.path.join(directory, "rtl"), ignore_errors=True)
        return "fail", log

    # Count a failed make as a failed test only when it names a test target
    with open(log, errors="replace") as handle:
        failed = re.findall(r"make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*?: )?([^\]:]+)\] Error",
                            handle.read())
    if code != 0 and not any(target.startswith("test-") for target in failed):
        return "no-build", log

    # Drop the copy and its build, keeping the log
    shutil.rmtree(os.path.join(directory, "build"), ignore_errors=True)
    shutil.rmtree(os.path.join(directory, "rtl"), ignore_errors=True)
    return "pass" if code == 0 else "fail", log


def command_run(args):
    # Take the copies and the reference model from the build folder of the make that started us
    global BUILD, WORK
    BUILD = os.path.join(ROOT, args.build)
    WORK = os.path.join(BUILD, "mutants")
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    left_out = set((args.leave_out or "").split())
    for row in rows:
        if row["id"] in left_out:
            print(f"{row['id']} left out of this run, {row['test']}", flush=True)
    rows = [row for row in rows if row["id"] not in left_out]
    targets = args.targets.split() if args.targets else None
    waiting = [row for row in rows if targets is not None and row["test"].split()[0] not in targets]
    rows = [row for row in rows if row not in waiting]
    tests = sorted({row["test"] for row in rows})
    make_args = shlex.split(args.make_args or "")
    started = time.time()
    os.makedirs(WORK, exist_ok=True)

    # Build the reference model once, as several tests link it
    subprocess.run(["make", "--no-print-directory", "-C", ROOT, f"BUILD={args.build}",
                    os.path.join(BUILD, "model", "librsl_model.a")],
                   check=True, stdout=subprocess.DEVNULL)
    for row in waiting:
        print(f"{row['id']} waiting, {row['test'].split()[0]} has not joined the mutant run",
              flush=True)

    results = {}
    queued = []

    def job(test, row):
        start = time.time()
        name = row["id"] if row else "base-" + re.sub(r"[^\w]+", "-", test).strip("-")
        try:
            status, log = run_copy(name, test, row, make_args)
        except Exception as error:
            status, log = f"error ({error})", ""
        seconds = f"({time.time() - start:.0f} s)"
        if row is None:
            print(f"baseline {test}: {'passes' if status == 'pass' else status} {seconds}", flush=True)
        else:
            verdict = {"fail": "killed", "pass": "survived",
                       "proved": "proved equivalent"}.get(status, status)
            where = f"\n    log {log}" if status not in ("fail", "proved") and log else ""
            print(f"{row['id']}: {verdict} {seconds} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}, {test}{where}", flush=True)
        results[test if row is None else row["id"]] = status

        # Queue a test's mutants once its baseline is built, so that their builds find
        # the unchanged C++ in the compiler cache
        if row is None:
            queued.extend(pool.submit(job, test, mutant) for mutant in ordered
                          if mutant["test"] == test and mutant["result"] != "equivalent")

    # Start the baselines, longest tests first, and then the proofs
    ordered = sorted(rows, key=lambda row: -WEIGHT.get(row["test"].split()[0], 1))
    with ThreadPoolExecutor(args.parallel) as pool:
        first = [pool.submit(job, test, None)
                 for test in sorted(tests, key=lambda test: -WEIGHT.get(test.split()[0], 1))]
        first += [pool.submit(job, row["test"], row) for row in ordered
                  if row["result"] == "equivalent"]
        wait(first)
        wait(queued)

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
    draw.add_argument("--skip", help="with --since, leave out the lines of these commits, "
                      "comma-separated")
    draw.add_argument("--lanes", type=int, choices=(2, 3), default=2,
                      help="lane count of the build that each drawn row runs")
    draw.set_defaults(handler=command_draw)

    run = commands.add_parser("run", help="run mutants against their tests")
    run.add_argument("ids", nargs="*")
    run.add_argument("--targets", help="test targets that have joined the run")
    run.add_argument("--parallel", type=int, default=3)
    run.add_argument("--build", default="build", help="build folder, relative to the repository")
    run.add_argument("--make-args", help="extra make variables for every run")
    run.add_argument("--leave-out", help="row ids to leave out of this run, each printed")
    run.set_defaults(handler=command_run)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
