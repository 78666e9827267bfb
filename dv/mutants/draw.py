#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and write them to the mutant table."""

import argparse
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
SEED = "2026"

# Unit, its files, and how many control and data lines it gets
UNITS = [
    ("regs", ["nat_regs*.sv"], 3, 2),
    ("sched", ["nat_sched*.sv"], 4, 4),
    ("group", ["nat_group.sv"], 2, 1),
    ("desc", ["nat_desc*.sv"], 2, 3),
    ("watch", ["nat_watch.sv"], 1, 1),
    ("egress", ["nat_egress*.sv"], 2, 2),
    ("power", ["nat_power.sv"], 1, 2),
]

COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "status"]

HEADER = """\
# Mutant table. Every row is a deliberate test bug: a one-line fault that is
# applied to a copy of the RTL, never to rtl/ itself, and must make the named
# test fail. Lines were drawn with shuf by dv/mutants/draw.py and each fault
# comes from its fixed operator list. A row leaves the table only if its
# mutant does not build or its line is gone, and later draws only add rows.
# The old and new columns hold the whole source line exactly.
"""

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|logic|wire|reg|typedef|"
    r"import|genvar|always_ff|always_comb|always_latch|always|begin|end|endcase|"
    r"endgenerate|generate|for|foreach|case|unique|priority|default|function|"
    r"endfunction|return|assert|assume|cover|property|endproperty|bind|\)|\.|`|"
    r"nat_\w+\s*#|nat_\w+\s+u_|timestamp_t|epoch_t|buffer_t|length_t|rate_t|burst_t|"
    r"e2f_t|mrt_t|counter_t|state_t|\w+_t\s)"
)

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "load", "select", "write", "we", "state", "request",
    "req", "grant", "ack", "busy", "full", "empty", "stall", "hit", "match", "fire", "accept",
    "push", "pop", "take", "taken", "pending", "flag", "flags", "changed", "reached", "failed",
    "error", "due", "running", "owed", "urgent", "wrap", "last", "first", "eligible", "ok",
    "refuse", "refused", "clear", "kick", "strobe", "go", "win", "stop", "bypass", "forward",
    "same", "late", "early", "expired", "drop", "discard", "done", "active", "mapped",
    "writable", "readable", "allowed", "legal", "read", "respond", "behind", "order",
}

# A name that ends in one of these holds data whatever control word it contains
DATA_WORDS = {
    "data", "length", "buffer", "time", "queue", "address", "stream", "group", "count",
    "epoch", "value", "pointer", "arrival", "id", "key", "index", "lane", "slot", "word",
    "sum", "carry", "product", "rate", "burst",
}

# Text helpers

def depth_map(text):
    """Nesting depth of every character in parentheses, brackets and braces."""
    depths = []
    depth = 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths, depth


def inside_brackets(text):
    marks = []
    depth = 0
    for char in text:
        if char == "]":
            depth -= 1
        marks.append(depth > 0)
        if char == "[":
            depth += 1
    return marks


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def split_statement(line):
    """Split an assignment into prefix, left side, operator and right side."""
    body = line
    prefix_end = 0
    match = re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", body)
    if match:
        close = closing_paren(body, match.end() - 1)
        if close < 0:
            return None
        prefix_end = close + 1
    else:
        match = re.match(r"^\s*(?:else\s+|assign\s+)", body)
        if match:
            prefix_end = match.end()
        else:
            # case item label
            label = re.match(r"^\s*[\w:'\.]+\s*:\s+(?=\S)", body)
            if label and "?" not in label.group(0) and not label.group(0).strip().endswith("::"):
                prefix_end = label.end()
    rest = body[prefix_end:]
    depths, _ = depth_map(rest)
    for index, char in enumerate(rest):
        if depths[index] != 0:
            continue
        if rest.startswith("<=", index):
            return body[:prefix_end], rest[:index], "<=", rest[index + 2:]
        if char == "=" and (index == 0 or rest[index - 1] not in "=!<>") \
                and not rest.startswith("==", index):
            if index and rest[index - 1] in "|&^+-":
                # compound assignment
                return body[:prefix_end], rest[:index - 1], rest[index - 1:index + 1], rest[index + 1:]
            return body[:prefix_end], rest[:index], "=", rest[index + 1:]
    return None


def join_statement(parts, new_right):
    prefix, left, operator, _ = parts
    return f"{prefix}{left}{operator}{new_right}"


def if_condition(line):
    match = re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", line)
    if not match:
        return None
    close = closing_paren(line, match.end() - 1)
    if close < 0:
        return None
    return match.end(), close


def top_level(text, tokens):
    """Positions of the tokens at nesting depth zero, longest token first."""
    depths, _ = depth_map(text)
    found = []
    index = 0
    while index < len(text):
        for token in tokens:
            if text.startswith(token, index) and depths[index] == 0:
                found.append((index, token))
                index += len(token) - 1
                break
        index += 1
    return found


def expression_of(line):
    """The expression an operator may change: the condition of an if, else the right side."""
    span = if_condition(line)
    if span:
        return span
    parts = split_statement(line)
    if parts:
        start = len(parts[0]) + len(parts[1]) + len(parts[2])
        end = line.rfind(";")
        return start, (end if end >= start else len(line))
    stripped = line.lstrip()
    if stripped[:2] in ("||", "&&") or stripped[:1] in "|&^+?:":
        end = line.rfind(";")
        return len(line) - len(stripped), (end if end >= 0 else len(line))
    return None


def replace_span(line, start, end, text):
    return line[:start] + text + line[end:]


# Fault operators, in their fixed order

def op_invert_condition(line):
    span = if_condition(line)
    if not span:
        return None
    start, end = span
    return replace_span(line, start, end, f"!({line[start:end]})")


def op_swap_and_or(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    swaps = {"&&": "||", "||": "&&", " & ": " | ", " | ": " & "}
    for token in ("&&", "||", " & ", " | "):
        index = text.find(token)
        if index >= 0:
            return replace_span(line, start + index, start + index + len(token), swaps[token])
    return None


def op_equal_to_not_equal(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    for token, other in ((" == ", " != "), (" != ", " == ")):
        index = text.find(token)
        if index >= 0:
            return replace_span(line, start + index, start + index + len(token), other)
    return None


def op_compare_bound(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    match = re.search(r" (<=|>=|<|>) ", text)
    if not match:
        return None
    swaps = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
    return replace_span(line, start + match.start(1), start + match.end(1), swaps[match.group(1)])


def op_increment_sign(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    brackets = inside_brackets(text)
    for match in re.finditer(r"([+-])(\s*)((?:\w+')?\(?1\)?|\d*'[bd]1|1'b1)\b", text):
        if brackets[match.start()]:
            continue
        sign = "-" if match.group(1) == "+" else "+"
        return replace_span(line, start + match.start(1), start + match.end(1), sign)
    return None


def op_constant_by_one(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    brackets = inside_brackets(text)
    pattern = r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'])'([01])\b|(?<![\w'])(\d+)\b(?!')"
    for match in re.finditer(pattern, text):
        if brackets[match.start()]:
            continue
        if match.group(4) is not None:
            new = "'1" if match.group(4) == "0" else "'0"
        elif match.group(1) is not None:
            width = int(match.group(1))
            base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
            new = f"{width}'{match.group(2)}{digits}"
        else:
            value = int(match.group(5))
            new = str(value + 1 if value == 0 else value - 1)
        return replace_span(line, start + match.start(), start + match.end(), new)
    return None


def op_swap_mux(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    marks = top_level(text, ["?", ":"])
    questions = [index for index, token in marks if token == "?"]
    colons = [index for index, token in marks if token == ":"]
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0]:
        return None
    first = text[questions[0] + 1:colons[0]]
    second = text[colons[0] + 1:]
    new = f"{text[:questions[0] + 1]} {second.strip()} : {first.strip()}"
    return replace_span(line, start, end, new)


def op_force(line, value):
    span = if_condition(line)
    if span:
        return replace_span(line, span[0], span[1], "1'b1" if value else "1'b0")
    parts = split_statement(line)
    if not parts or not control_name(parts[1]):
        return None
    right = parts[3]
    semicolon = right.rfind(";")
    if semicolon < 0:
        return None
    if re.fullmatch(r"\s*(\d*'[bdh]?[0-9a-fA-F_]+|\d+)\s*", right[:semicolon]):
        # Already a constant, which constant_by_one covers
        return None
    return join_statement(parts, (" '1" if value else " '0") + right[semicolon:])


def op_force_enable(line):
    # Forced high or low, whichever shuf picks for this line
    value = shuffled(["1", "0"], f" force {line.strip()}")[0] == "1"
    return op_force(line, value)


def op_drop_term(line):
    span = expression_of(line)
    if not span:
        return None
    start, end = span
    text = line[start:end]
    if top_level(text, ["?"]):
        return None
    marks = [(index, token) for index, token in top_level(text, ["||", "&&", " | ", " & ", " ^ ", " + ", " - "])]
    if not marks:
        return None
    index, _ = marks[-1]
    return line[:start] + text[:index].rstrip() + line[end:]


def op_drop_update(line):
    parts = split_statement(line)
    if not parts or parts[2] != "<=" or parts[0].strip():
        return None
    left = parts[1].strip()
    right = parts[3]
    semicolon = right.rfind(";")
    if semicolon < 0 or right[:semicolon].strip() == left:
        return None
    return join_statement(parts, f" {left}{right[semicolon:]}")


OPERATORS = {
    "control": [
        ("invert_condition", op_invert_condition),
        ("swap_and_or", op_swap_and_or),
        ("equal_to_not_equal", op_equal_to_not_equal),
        ("compare_bound", op_compare_bound),
        ("force_enable", op_force_enable),
        ("drop_term", op_drop_term),
        ("swap_mux", op_swap_mux),
    ],
    "data": [
        ("swap_mux", op_swap_mux),
        ("increment_sign", op_increment_sign),
        ("constant_by_one", op_constant_by_one),
        ("drop_term", op_drop_term),
        ("drop_update", op_drop_update),
    ],
}


# Candidate lines

def is_statement(stripped):
    if not stripped or stripped.startswith(("//", "/*", "*")):
        return False
    if SKIP_START.match(stripped) and not re.match(r"^end\s+else\s+if\b", stripped):
        return False
    if re.match(r"^(else\s+)?if\s*\(", stripped):
        return True
    if stripped[:2] in ("||", "&&") or stripped[:1] in "|&^+?:":
        return True
    return split_statement(stripped) is not None


def single_bits(paths):
    """Names declared as one bit wide."""
    names = set()
    pattern = re.compile(r"^\s*(?:input\s+|output\s+)?(?:var\s+)?logic\s+(\w+(?:\s*,\s*\w+)*)\s*[;,]?\s*$")
    for path in paths:
        for line in path.read_text().splitlines():
            match = pattern.match(line)
            if match:
                names.update(name.strip() for name in match.group(1).split(","))
    return names


ONE_BIT = single_bits(sorted(RTL.glob("if/*.sv")))


def control_name(left, one_bit=frozenset()):
    base = re.sub(r"\[.*?\]", "", left).strip().split(".")[-1]
    if base in one_bit or base in ONE_BIT:
        return True
    words = base.lower().split("_")
    if words[-1] in DATA_WORDS:
        return False
    return any(word in CONTROL_WORDS for word in words)


def classify(line, one_bit):
    stripped = line.strip()
    if if_condition(line):
        return "control"
    parts = split_statement(line)
    text = parts[3] if parts else stripped
    if parts and control_name(parts[1], one_bit):
        return "control"
    if re.search(r"==|!=|&&|\|\||(?<![<>=])[<>](?![<>=])|>=|time_at_or_before|!\w", text):
        return "control"
    return "data"


def candidates(path):
    lines = path.read_text().splitlines()
    one_bit = single_bits([path])
    result = []
    reset_indent = None
    in_comment = False
    for number, line in enumerate(lines, start=1):
        stripped = line.strip()
        indent = len(line) - len(line.lstrip())
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
            continue
        if reset_indent is not None:
            if stripped.startswith("end") and indent == reset_indent:
                reset_indent = None
            continue
        if "rst_n" in stripped:
            # Reset branches are left out
            if re.match(r"^if\s*\(\s*!\s*rst_n\s*\)\s*begin$", stripped):
                reset_indent = indent
            continue
        if not is_statement(stripped):
            continue
        result.append((number, line, classify(line, one_bit)))
    return result


def shuffled(items, salt=""):
    if not items:
        return []
    text = "".join(f"{item}\n" for item in items)
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {shlex.quote(SEED + salt)})"],
        input=text, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def builds(relative, number, new_line):
    with tempfile.TemporaryDirectory() as scratch:
        copy = Path(scratch) / "rtl"
        shutil.copytree(RTL, copy)
        target = copy / relative
        lines = target.read_text().splitlines(keepends=True)
        lines[number - 1] = new_line + "\n"
        target.write_text("".join(lines))
        result = subprocess.run(
            ["slang", "--quiet", "-F", str(copy / "nat_ats.f"), "-F", str(copy / "nat_checkers.f"),
             "--top", "nat_ats"], capture_output=True, text=True)
        return result.returncode == 0


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            values = line.split("\t")
            if values[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, values + [""] * (len(COLUMNS) - len(values)))))
    return rows


def draw(unit, patterns, wanted, taken, verbose):
    files = sorted({path for pattern in patterns for path in RTL.glob(pattern)})
    pool = {"control": [], "data": []}
    for path in files:
        for number, line, kind in candidates(path):
            pool[kind].append(f"{path.name}:{number}")
    rows = []
    for kind in ("control", "data"):
        count = wanted[kind]
        for item in shuffled(pool[kind], f" {unit} {kind}"):
            if count == 0:
                break
            name, number = item.rsplit(":", 1)
            number = int(number)
            line = (RTL / name).read_text().splitlines()[number - 1]
            if (name, line) in taken:
                continue
            applicable = []
            for operator, function in OPERATORS[kind]:
                new = function(line)
                if new is not None and new != line:
                    applicable.append((operator, new))
            if not applicable:
                continue
            choice = shuffled([operator for operator, _ in applicable], f" {name}:{number}")[0]
            new = dict(applicable)[choice]
            if not builds(name, number, new):
                if verbose:
                    print(f"redraw {name}:{number} {choice}: does not build", file=sys.stderr)
                continue
            taken.add((name, line))
            rows.append({"file": f"rtl/{name}", "line": str(number), "unit": unit, "class": kind,
                         "operator": choice, "old": line, "new": new, "test": "tbd", "status": ""})
            count -= 1
        if count:
            print(f"{unit}: only {wanted[kind] - count} {kind} lines could be drawn", file=sys.stderr)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", nargs="*", metavar="UNIT:CLASS:COUNT",
                        help="append rows to an existing table instead of the first draw")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    rows = read_table()
    if rows and args.add is None:
        print("the table exists and is only ever extended, use --add", file=sys.stderr)
        return 1
    taken = {(Path(row["file"]).name, row["old"]) for row in rows}

    if args.add:
        plan = {}
        for request in args.add:
            unit, kind, count = request.split(":")
            plan.setdefault(unit, {"control": 0, "data": 0})[kind] = int(count)
    else:
        plan = {unit: {"control": control, "data": data} for unit, _, control, data in UNITS}

    new_rows = []
    for unit, patterns, _, _ in UNITS:
        if unit in plan:
            new_rows += draw(unit, patterns, plan[unit], taken, args.verbose)

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for row in new_rows:
        row["id"] = f"m{next_id:02d}"
        next_id += 1
    for row in rows + new_rows:
        if "\t" in row["old"] + row["new"]:
            print(f"{row['id']}: a tab in the line cannot go into the table", file=sys.stderr)
            return 1

    with open(TABLE, "w") as out:
        out.write(HEADER)
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows + new_rows:
            out.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows drawn, {len(rows) + len(new_rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
