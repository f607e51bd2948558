#!/usr/bin/env python3
import difflib
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
PREFIX = "M"
SEED = "blt-mutants-"

# UNITS AND SHARES
UNITS = {
    "deframer": ["rtl/blt_deframer.v"],
    "framer": ["rtl/blt_framer.v", "rtl/blt_prbs31.v", "rtl/blt_crc16.v",
               "rtl/blt_bundle_launch.v", "rtl/blt_bundle_capture.v"],
    "req_engine": ["rtl/blt_req_engine.v"],
    "responder": ["rtl/blt_responder.v"],
    "supervisor": ["rtl/blt_supervisor.v"],
    "registers": ["rtl/blt_regs.v", "rtl/blt_regs_config.v", "rtl/blt_regs_status.v",
                  "rtl/blt_rx_glue.v"],
    "eye": ["rtl/blt_eye_monitor.v", "rtl/blt_eye_search.v", "rtl/blt_eye_capture.v",
            "rtl/blt_adder_tree.v"],
    "climber": ["rtl/blt_hill_climber.v"],
}

# (control, data) rows of each unit, 15 and 15 in all
SHARES = {
    "deframer": (2, 2),
    "framer": (2, 2),
    "req_engine": (2, 1),
    "responder": (1, 2),
    "supervisor": (2, 1),
    "registers": (2, 3),
    "eye": (2, 2),
    "climber": (2, 2),
}

# Units of each draw, in order. A draw is appended once its units are complete,
# and a unit already in the table is never drawn again.
DRAWS = [
    ["deframer", "framer"],
    ["eye"],
    ["climber"],
    ["req_engine", "responder"],
    ["supervisor", "registers"],
]

# Refill draws, in order: label, units and the first row number. A refill is
# drawn once, while no row has that number or a higher one. It takes only the
# rows that its units lack against their shares after rows left the table,
# and never a line that a row of the table already holds.
REFILLS = [
    ("refill-1", ["framer", "registers"], 31),
]

# Catching test of each file's rows
TESTS = {
    "rtl/blt_deframer.v": "deframer",
    "rtl/blt_framer.v": "hs_case",
    "rtl/blt_prbs31.v": "hs_case",
    "rtl/blt_crc16.v": "crc_handshake",
    "rtl/blt_bundle_launch.v": "ppm_traffic",
    "rtl/blt_bundle_capture.v": "hs_case",
    "rtl/blt_eye_monitor.v": "eye",
    "rtl/blt_eye_search.v": "eye",
    "rtl/blt_eye_capture.v": "eye",
    "rtl/blt_adder_tree.v": "eye",
    "rtl/blt_hill_climber.v": "climber",
    "rtl/blt_req_engine.v": "hs_case",
    "rtl/blt_responder.v": "hs_case",
    "rtl/blt_supervisor.v": "restart_causes",
    "rtl/blt_regs.v": "crc_handshake",
    "rtl/blt_regs_config.v": "crc_handshake",
    "rtl/blt_regs_status.v": "crc_handshake",
    "rtl/blt_rx_glue.v": "retrain",
}

# Rows whose fault shows in another test than their file's. A test is a name
# from the unit or top-level list, or name/seed for one of its lines.
ROW_TESTS = {
    "M17": "silent_partner",  # request time-outs and failed results
    "M18": "restart_causes",  # commands accepted in ready come from the climber
    "M22": "offset_sweep",  # our responder serves preset 2
    "M24": "retrain/124",  # build without the background monitor
    "M25": "silent_partner",  # lock not acquired in training
    "M29": "retrain/124",  # build without the background monitor
    "M30": "handover",  # software restart cause
    "M31": "handover",  # training started from CTRL
}

# Rows that do not build in a shipped build leave the table, with the reason
NO_BUILD = {}

# BATAAN-EQ
# Its own table, rows numbered from E01, drawn over the units of the block.
BEQ = {
    "TABLE": os.path.join(ROOT, "dv", "mutants", "beq_mutants.tsv"),
    "WORK": os.path.join(ROOT, "build", "beq", "mutants"),
    "PREFIX": "E",
    "SEED": "beq-mutants-",
    "UNITS": {
        "ffe": ["rtl/beq_ffe.v", "rtl/beq_adder_tree.v"],
        "dfe": ["rtl/beq_dfe.v", "rtl/beq_dfe_prefix.v"],
        "mlsd": ["rtl/beq_mlsd.v", "rtl/beq_mlsd_branch.v", "rtl/beq_acs.v"],
        "out": ["rtl/beq_out.v"],
        # The coefficient registers were part of regs until the adaptation
        # draw, which took them as a unit of their own.
        "regs": ["rtl/beq_regs.v", "rtl/beq_top.v"],
        "adapt": ["rtl/beq_adapt.v", "rtl/beq_adapt_integ.v", "rtl/beq_adapt_update.v",
                  "rtl/beq_adapt_room.v", "rtl/beq_adapt_residual.v"],
        "monitor": ["rtl/beq_monitor.v"],
        "coef": ["rtl/beq_regs_coef.v"],
    },
    "SHARES": {
        "ffe": (2, 4),
        "dfe": (3, 4),
        "mlsd": (3, 5),
        "out": (4, 1),
        "regs": (3, 1),
        "adapt": (2, 3),
        "monitor": (2, 1),
        "coef": (1, 1),
    },
    "DRAWS": [["ffe", "dfe", "mlsd", "out", "regs"], ["adapt", "monitor", "coef"]],
    # E19 and E21 did not build and left the table. E01, E08, E09 and E14
    # lost their lines when the registers and the DFE took the adaptation in,
    # and E33 lost its line when the limits in force moved into flops loaded
    # at the commit. E10 lost its line when the MLSD distance moved to
    # quarter y LSBs, and E41 and E45 lost theirs when the adaptation was
    # split into its integrator, update, room and residual units.
    "REFILLS": [("refill-1", ["ffe", "mlsd"], 31), ("refill-2", ["dfe", "regs"], 33),
                ("refill-3", ["regs"], 37), ("refill-4", ["mlsd"], 48), ("refill-5", ["adapt"], 49),
                ("refill-6", ["dfe"], 51)],
    "TESTS": {
        "rtl/beq_ffe.v": "beq_ffe",
        "rtl/beq_adder_tree.v": "beq_ffe",
        "rtl/beq_dfe.v": "beq_dfe",
        "rtl/beq_dfe_prefix.v": "beq_dfe",
        "rtl/beq_mlsd.v": "beq_mlsd",
        "rtl/beq_mlsd_branch.v": "beq_mlsd",
        "rtl/beq_acs.v": "beq_mlsd",
        "rtl/beq_out.v": "mode_switch",
        "rtl/beq_regs.v": "reg_adapt_reset",
        "rtl/beq_adapt.v": "beq_adapt",
        "rtl/beq_adapt_integ.v": "beq_adapt",
        "rtl/beq_adapt_update.v": "beq_adapt",
        "rtl/beq_adapt_room.v": "beq_adapt",
        "rtl/beq_adapt_residual.v": "beq_adapt",
        "rtl/beq_monitor.v": "beq_monitor",
        "rtl/beq_regs_coef.v": "adapt_commit",
        "rtl/beq_top.v": "agree_ch07",
    },
    "ROW_TESTS": {
        "E24": "agree_ch01/201",  # data port of the build without the MLSD
        "E33": "adapt_limits",  # upper limits are reached only there
        "E47": "adapt_limits",  # limits written and committed
    },
    "NO_BUILD": {
        "E06": "LANES <= 16 in the DFE's build option check refuses the 16-lane build",
    },
}


def select_block(name):
    if name == "beq":
        globals().update(BEQ)


HEADER = [
    "# Deliberate test bugs. Every row is a fault that dv/mutants/run.sh applies to a copy",
    "# of the RTL under {work}/; none of them is ever applied to the product.",
    "# Generated by dv/mutants/draw.py. A row leaves the table only if it does not build",
    "# or its line is gone, and later draws only add rows.",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test", "waiver"]

# LINE SELECTION
SKIP_START = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|inout\b|reg\b|integer\b|genvar\b|"
    r"localparam\b|parameter\b|function\b|endfunction\b|always\b|initial\b|for\s*\(|case\b|"
    r"endcase\b|default\s*:|begin\b|end\b|else\s*(begin)?\s*$|\.|\)|#\()")
INSTANCE = re.compile(r"^\s*\w+\s+(#\(|\w+\s*\()")
DECLARATION_ONLY = re.compile(r"^\s*wire\b[^=]*;\s*(//.*)?$")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CASE_ITEM = re.compile(r"^\s*[A-Z][A-Z0-9_, ]*:(?!:)")
TARGET = re.compile(r"^\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?(\w+)(\[[^=]*\])?\s*<?=[^=]")
SIZED = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
UNSIZED = re.compile(r"(?<![\w'.])(\d+)(?![\w'])")
BIT_SELECT = re.compile(r"\b([a-z]\w*)\[([^\]:+\-]*[^\]:]*)\](?!\s*\[)")
OR_PAIR = re.compile(r"([~!]?[\w.]+(?:\[[^\]]*\])?)(\s*\|\|?\s*)([~!]?[\w.]+(?:\[[^\]]*\])?)(?![\w(\[])")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def include_text(path):
    text = open(os.path.join(ROOT, path)).read()
    for name in re.findall(r'`include\s+"([^"]+)"', text):
        text += open(os.path.join(ROOT, "rtl", "include", name)).read()
    return text


def constant_groups(text):
    # sized localparams of one prefix and width, such as the states of one machine
    groups = {}
    for width, name in re.findall(r"localparam\s+(\[[^\]]+\])\s+([A-Z][A-Z0-9_]*)\s*=\s*\d+'", text):
        groups.setdefault((name.split("_")[0], width), []).append(name)
    return {name: members for members in groups.values() if len(members) > 1 for name in members}


def scan(path):
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    text = "\n".join(lines)
    condition_reads = set()
    for line in lines:
        if CONDITION.match(line) or re.match(r"^\s*case\s*\(", line):
            condition_reads |= set(re.findall(r"\b[a-z]\w*\b", code_part(line)))
    wires = {}
    for line in lines:
        match = re.match(r"^\s*(?:assign\s+(\w+)|wire\s+(?:\[[^\]]*\]\s*)?(\w+))\s*=(.*)", code_part(line))
        if match:
            wires[match.group(1) or match.group(2)] = set(re.findall(r"\b[a-z]\w*\b", match.group(3)))
    changed = True
    while changed:
        changed = False
        for name, reads in wires.items():
            if name in condition_reads and not reads <= condition_reads:
                condition_reads |= reads
                changed = True
    counters = set(re.findall(r"\b(\w+)\s*<=\s*\1\s*[+-]", text))
    states = set(re.findall(r"\b(\w*state\w*)\s*<=", text))

    candidates = []
    depth = 0
    reset_depth = None
    loop_depth = None
    in_function = False
    in_comment = False
    in_header = False
    statement_open = False
    for number, line in enumerate(lines, 1):
        code = code_part(line)
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        if "/*" in code and "*/" not in code:
            in_comment = True
        if in_comment:
            in_comment = "*/" not in code
            continue
        if re.match(r"^\s*module\b", code) or INSTANCE.match(code):
            in_header = not code.endswith(";")
        elif in_header:
            in_header = not code.endswith(";")
            continue
        if re.match(r"^\s*function\b", code):
            in_function = True
        if re.match(r"^\s*endfunction\b", code):
            in_function = False
        skip = (not code.strip() or SKIP_START.match(code) or INSTANCE.match(code)
                or DECLARATION_ONLY.match(code) or reset_depth is not None
                or re.search(r"\w*unused\w*\s*=", code))
        in_loop = loop_depth is not None or in_function
        if re.search(r"if\s*\(\s*!rst_n\s*\)", code) and reset_depth is None:
            reset_depth = depth
            skip = True
        if re.match(r"^\s*for\s*\(", code) and loop_depth is None:
            loop_depth = depth
        if reset_depth is not None and depth - closes <= reset_depth and closes:
            reset_depth = None
        if loop_depth is not None and depth - closes <= loop_depth and closes:
            loop_depth = None
        depth += opens - closes
        continued = statement_open
        statement_open = bool(code.strip()) and not re.search(r"(;|\bbegin|\bend|\)\s*\(|\bcase\s*\(.*\))$", code)
        if skip:
            continue
        target = TARGET.match(code)
        if continued and candidates and candidates[-1][0] == number - 1:
            kind = candidates[-1][2]
        elif CONDITION.match(code) or CASE_ITEM.match(code):
            kind = "control"
        elif target and (target.group(1) in condition_reads or target.group(1) in counters
                         or target.group(1) in states
                         or (one_bit(text, target.group(1)) and not in_loop)):
            kind = "control"
        else:
            kind = "data"
        candidates.append((number, line, kind))
    return candidates


def one_bit(text, name):
    return re.search(r"\b(reg|wire)\s+" + name + r"\b", text) is not None


# OPERATORS
def replace_at(code, start, end, new):
    return code[:start] + new + code[end:]


def binary_positions(code, symbol):
    found = []
    for match in re.finditer(re.escape(symbol), code):
        start, end = match.start(), match.end()
        before = code[:start].rstrip()
        after = code[end:end + 1]
        neighbours = code[start - 1:start] + after
        if not before or before[-1] in "(=?:,{!~&|^<>+-*" or after in "=:" or any(
                char in neighbours for char in symbol[0] + "<>~"):
            continue
        found.append((start, end))
    return found


def assignment_end(code):
    match = re.search(r"[^=!<>]<?=(?!=)", code)
    return match.end() if match else 0


def width_spans(code):
    # a change inside a range or a replication count would alter a width
    spans = [match.span(1) for match in re.finditer(r"\[([^\[\]+\-]*(?:[+\-*][^\[\]:]*)?:[^\]]*)\]", code)
             if "+:" not in match.group(1) and "-:" not in match.group(1)]
    spans += [match.span(1) for match in re.finditer(r"\{([^{},]*)\{", code)]
    return spans


def mutations(code, groups):
    result = []
    spans = width_spans(code)
    condition = CONDITION.match(code)
    right = 0 if CASE_ITEM.match(code) else assignment_end(code)
    if condition:
        open_at = code.index("(", condition.end() - 1)
        level = 0
        for index in range(open_at, len(code)):
            level += {"(": 1, ")": -1}.get(code[index], 0)
            if level == 0:
                result.append(("invert-condition", replace_at(code, open_at + 1, index, "!(" + code[open_at + 1:index] + ")")))
                break
    for match in re.finditer(r"[=!]=(?!=)", code):
        if match.start() < right and not condition:
            continue
        result.append(("eq-ne", replace_at(code, match.start(), match.end(), "!=" if match.group() == "==" else "==")))
    for match in re.finditer(r"(?<![<>=!])(>=|>|<)(?![<>=])", code):
        if match.start() < right and not condition:
            continue
        swap = {">=": ">", ">": ">=", "<": "<="}[match.group()]
        result.append(("lt-le", replace_at(code, match.start(), match.end(), swap)))
    for symbol, swap in (("&&", "||"), ("||", "&&"), ("&", "|"), ("|", "&")):
        for start, end in binary_positions(code, symbol):
            if len(symbol) == 1 and code[start:start + 2] in ("&&", "||") or (start < right and not condition):
                continue
            result.append(("and-or", replace_at(code, start, end, swap)))
    for start, end in binary_positions(code, "^"):
        if start < right and not condition:
            continue
        result.append(("xor-xnor", replace_at(code, start, end, "~^")))
    for symbol, swap in (("+", "-"), ("-", "+")):
        for start, end in binary_positions(code, symbol):
            if start < right and not condition:
                continue
            result.append(("add-sub", replace_at(code, start, end, swap)))
    for match in SIZED.finditer(code):
        if match.start() < right and not condition:
            continue
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {"b": format(value, "0%db" % width), "d": str(value), "h": format(value, "X")}[base]
        result.append(("off-by-one", replace_at(code, match.start(), match.end(), "%d'%s%s" % (width, base, digits))))
    for match in UNSIZED.finditer(code):
        if match.start() >= right or condition:
            result.append(("off-by-one", replace_at(code, match.start(), match.end(), str(int(match.group(1)) + 1))))
    for match in BIT_SELECT.finditer(code):
        if match.start() >= right and "+:" not in match.group(2):
            result.append(("stuck-at-0", replace_at(code, match.start(), match.end(), "1'b0")))
    for match in OR_PAIR.finditer(code):
        if match.start() >= right or condition:
            result.append(("drop-or-term", replace_at(code, match.start(), match.end(), match.group(1))))
    for match in re.finditer(r"\b[A-Z][A-Z0-9_]*\b", code):
        if match.start() < right and not condition:
            continue
        members = groups.get(match.group())
        if members:
            other = members[(members.index(match.group()) + 1) % len(members)]
            result.append(("wrong-state", replace_at(code, match.start(), match.end(), other)))
    plain = re.match(r"^(.*?[^=!<>]<?=)\s*([^;]+?)\s*;$", code)
    operands = re.sub(r"\[[^\]]*\]", "", plain.group(2)) if plain else ""
    if plain and not condition and re.match(r"^[\w{}, ]+$", operands) and re.search(r"\b[a-z]", operands):
        result.append(("stuck-at-0", plain.group(1) + " " + plain.group(2) + " & ~1;"))
    return [(operator, new) for operator, new in result if new != code
            and not any(start <= position < end for start, end in spans
                        for position in [first_difference(code, new)])]


def first_difference(code, new):
    return next((index for index, (a, b) in enumerate(zip(code, new)) if a != b), len(code))


# SHUF
def random_source(label):
    os.makedirs(os.path.join(WORK, "random"), exist_ok=True)
    path = os.path.join(WORK, "random", label + ".bin")
    with open(path, "wb") as stream:
        stream.write(hashlib.shake_256((SEED + label).encode()).digest(1 << 16))
    return path


def shuf(items, label):
    output = subprocess.run(["shuf", "--random-source=" + random_source(label)],
                            input="".join(item + "\n" for item in items), text=True,
                            capture_output=True, check=True).stdout
    return output.splitlines()


# TABLE
def read_table():
    rows = []
    if os.path.exists(TABLE):
        for line in open(TABLE):
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as table:
        table.write("\n".join(HEADER).format(work=os.path.relpath(WORK, ROOT)) + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def shortfall(units, rows):
    return {(unit, kind): SHARES[unit][index] - sum(
        1 for row in rows if row["unit"] == unit and row["class"] == kind)
        for unit in units for index, kind in enumerate(("control", "data"))}


def draw(label, units, rows, need, first=1):
    pool = []
    lines = {}
    taken = set("%s:%s" % (row["file"], locate(row)) for row in rows)
    for unit in units:
        for path in UNITS[unit]:
            groups = constant_groups(include_text(path))
            for number, text, kind in scan(path):
                options = mutations(code_part(text), groups)
                key = "%s:%d" % (path, number)
                if options and key not in taken:
                    lines[key] = (unit, path, number, text, kind, options)
                    pool.append(key)
    for key in shuf(pool, label):
        unit, path, number, text, kind, options = lines[key]
        if need[(unit, kind)] <= 0:
            continue
        need[(unit, kind)] -= 1
        row_id = PREFIX + "%02d" % max([first] + [int(row["id"][1:]) + 1 for row in rows])
        operators = sorted(set(operator for operator, _ in options))
        operator = shuf(operators, row_id + "-operator")[0]
        choices = [new for name, new in options if name == operator]
        new = choices[int(shuf([str(index) for index in range(len(choices))], row_id + "-site")[0])]
        old = code_part(text)
        rows.append({"id": row_id, "unit": unit, "file": path, "line": number,
                     "old": old.strip(), "new": new.strip(), "class": kind,
                     "operator": operator, "test": ROW_TESTS.get(row_id, TESTS[path]),
                     "waiver": "-"})
    short = {key: count for key, count in need.items() if count > 0}
    if short:
        sys.exit("too few candidate lines: %s" % short)


# LOCATING A ROW
# A row keeps the line number of its draw. The file as it was then is taken
# from the commit that added the row, or from the newest earlier version that
# still has the old text on that line, and its lines are matched against the
# current file. Lines of repeated text (several "end else" branches setting the
# same state) are only told apart this way.
def normalized(line):
    return re.sub(r"^\s+", "", code_part(line))


def git_lines(*args):
    result = subprocess.run(["git", "-C", ROOT] + list(args), capture_output=True, text=True)
    return result.stdout.splitlines() if result.returncode == 0 else []


def drawn_version(row):
    added = git_lines("log", "--reverse", "--format=%H", "-G", "^" + row["id"] + "\t", "--",
                      os.path.relpath(TABLE, ROOT))
    if not added:
        return None
    number = int(row["line"])
    for commit in git_lines("log", "--format=%H", "-n", "30", added[0], "--", row["file"]):
        text = git_lines("show", "%s:%s" % (commit, row["file"]))
        if len(text) >= number and normalized(text[number - 1]) == row["old"]:
            return text
    return None


def locate(row):
    current = open(os.path.join(ROOT, row["file"])).read().split("\n")
    hits = [index + 1 for index, line in enumerate(current) if normalized(line) == row["old"]]
    number = int(row["line"])
    drawn = drawn_version(row)
    if drawn is not None:
        matcher = difflib.SequenceMatcher(None, drawn, current, autojunk=False)
        for start, target, size in matcher.get_matching_blocks():
            if start < number <= start + size and target + number - start in hits:
                return target + number - start
    elif number in hits:
        return number
    return hits[0] if len(hits) == 1 else None


def main():
    if "--block" in sys.argv:
        select_block(sys.argv[sys.argv.index("--block") + 1])
    if "--locate" in sys.argv:
        wanted = sys.argv[sys.argv.index("--locate") + 1]
        if wanted.startswith(BEQ["PREFIX"]):
            select_block("beq")
        row = next((row for row in read_table() if row["id"] == wanted), None)
        found = locate(row) if row else None
        if found:
            print(found)
        return
    rows = read_table()
    left = [row["id"] for row in rows if row["id"] in NO_BUILD]
    rows = [row for row in rows if row["id"] not in NO_BUILD]
    if left:
        print("no build: " + " ".join(left))
    if "--drop-gone" in sys.argv:
        gone = [row["id"] for row in rows if locate(row) is None]
        rows = [row for row in rows if row["id"] not in gone]
        if gone:
            print("gone: " + " ".join(gone))
    drawn = set(row["unit"] for row in rows)
    for index, units in enumerate(DRAWS, 1):
        pending = [unit for unit in units if unit not in drawn]
        if pending and len(pending) != len(units):
            sys.exit("draw %d is partly in the table: %s" % (index, pending))
        if pending:
            draw("draw-%d" % index, units, rows, shortfall(units, rows))
    for label, units, first in REFILLS:
        if max([0] + [int(row["id"][1:]) for row in rows]) < first:
            draw(label, units, rows, shortfall(units, rows), first)
    write_table(rows)
    if "--candidates" in sys.argv:
        for unit, paths in UNITS.items():
            counts = {"control": 0, "data": 0}
            for path in paths:
                groups = constant_groups(include_text(path))
                for _, text, kind in scan(path):
                    if mutations(code_part(text), groups):
                        counts[kind] += 1
            print("%-11s control %3d  data %3d" % (unit, counts["control"], counts["data"]))


if __name__ == "__main__":
    main()
