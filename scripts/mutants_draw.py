#!/usr/bin/env python3
"""Draw lines of one unit with shuf and append a fault for each to the mutant table."""

import argparse
import hashlib
import math
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
# shuf reads its random bytes from a stream hashed from this string and the unit
SEED = "gallarate-l1d mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "waiver", "old", "new"]

CELLS = ["rtl/gl_eb.sv", "rtl/gl_fifo.sv", "rtl/gl_credit_tx.sv", "rtl/gl_credit_rx.sv"]

# Name parts that mark a signal as control rather than payload. A line is
# control when it tests a condition, sets a flag or state, or writes such a
# signal, and data otherwise.
CONTROL_PARTS = {
    "valid", "stop", "ready", "gnt", "grant", "state", "count", "cnt", "credit", "credits",
    "ptr", "full", "empty", "busy", "kill", "fire", "push", "pop", "send", "give", "owed",
    "lock", "sel", "pending", "free", "alloc", "hit", "miss", "en", "enable", "ack", "done",
    "last", "first", "head", "tail", "level", "wait", "hold", "burst", "take", "move", "up",
    "req", "err", "error", "dead", "drop", "onehot", "beat", "left", "turn", "active",
    "num", "used", "bad", "upgrade", "ok", "match", "blocked", "res", "held", "clear", "room",
    "avail", "taken", "pick", "above", "seen", "joined", "fresh", "st", "age", "to", "mask",
    "is", "wake",
}

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|localparam|parameter|typedef|"
    r"import|module|endmodule|function|endfunction|genvar|automatic|default|struct|enum)\b")

# A declaration of a user type: `type [range] name [range];`
TYPED_NAME = re.compile(
    r"^\s*[A-Za-z_][\w:]*\s*(?:\[[^\]]*\]\s*)*\s[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)*;$")

ASSIGN = re.compile(
    r"^(?P<lhs>[A-Za-z_][\w$]*(?:\s*\[[^\]]*\]|\.[A-Za-z_]\w*)*)"
    r"(?P<op>\s*(?:<=|=)\s*)(?P<rhs>.+);$")


# LINE PARSING
def split_comment(text):
    index = text.find("//")
    if index < 0:
        return text.rstrip(), ""
    return text[:index].rstrip(), text[index:]


def balanced_end(text, start):
    """Index just past the parenthesis that closes the one at text[start]."""
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i + 1
    return -1


def statement_part(code):
    """Prefix (indent, assign or a one-line if) and the assignment after it."""
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?)(if\s*\()", code)
    prefix_end = 0
    if match:
        close = balanced_end(code, match.end(2) - 1)
        if close < 0:
            return None, None
        prefix_end = close
    else:
        match = re.match(r"^\s*(?:assign\s+)?", code)
        prefix_end = match.end()
    prefix = code[:prefix_end]
    rest = code[prefix_end:]
    body = rest.lstrip()
    prefix += rest[:len(rest) - len(body)]
    if ASSIGN.match(body):
        return prefix, body
    return None, None


def name_parts(text):
    parts = set()
    for word in re.findall(r"[A-Za-z_]\w*", text):
        parts.update(part.lower() for part in word.split("_") if part)
    return parts


def classify(code):
    if re.search(r"\b(if|case|for)\s*\(", code) or " ? " in code:
        return "control"
    if re.search(r" (==|!=|<|>|>=|&&|\|\|) |!(?!=)", code):
        return "control"
    _, body = statement_part(code)
    if body:
        lhs = ASSIGN.match(body).group("lhs")
        # a flag or a state constant
        if re.fullmatch(r"1'b[01]|[A-Z][a-z]\w*", ASSIGN.match(body).group("rhs").strip()):
            return "control"
        return "control" if name_parts(re.sub(r"\[.*", "", lhs)) & CONTROL_PARTS else "data"
    port = re.match(r"^\s*\.(\w+)\s*\(", code)
    if port:
        return "control" if name_parts(port.group(1)) & CONTROL_PARTS else "data"
    return "control" if name_parts(code) & CONTROL_PARTS else "data"


# OPERATORS
# Each takes the code part of a line and returns the mutated code, or None
# when it does not apply. Only the first match on the line is changed.
def op_invert_if(code, reset):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_at = match.end() - 1
    close = balanced_end(code, open_at)
    if close < 0:
        return None
    return code[:open_at + 1] + "!(" + code[open_at + 1:close - 1] + "))" + code[close:]


def op_drop_negation(code, reset):
    match = re.search(r"(~|!)(?!=)(?=[A-Za-z_(])", code)
    if not match or "rst_ni" in code[match.end():match.end() + 7]:
        return None
    return code[:match.start()] + code[match.end():]


def op_swap_logic(code, reset):
    match = re.search(r" (&&|\|\|) ", code)
    if not match:
        return None
    other = "||" if match.group(1) == "&&" else "&&"
    return code[:match.start(1)] + other + code[match.end(1):]


def op_swap_bitwise(code, reset):
    match = re.search(r" (&|\||\^) ", code)
    if not match:
        return None
    other = {"&": "|", "|": "&", "^": "&"}[match.group(1)]
    return code[:match.start(1)] + other + code[match.end(1):]


def op_compare(code, reset):
    match = re.search(r" (==|!=|>=|>|<) ", code)
    if not match:
        return None
    other = {"==": "!=", "!=": "==", ">=": ">", ">": ">=", "<": "<="}[match.group(1)]
    return code[:match.start(1)] + other + code[match.end(1):]


def op_swap_arith(code, reset):
    match = re.search(r" (\+|-) ", code)
    if not match:
        return None
    other = "-" if match.group(1) == "+" else "+"
    return code[:match.start(1)] + other + code[match.end(1):]


NUMBER = re.compile(r"(?<![\w'$.])(?:(\d+)'([bdhBDH])([0-9a-fA-F_]+)|(\d+))(?![\w'.])")


def op_constant(code, reset):
    match = NUMBER.search(code)
    if not match:
        return None
    if match.group(4) is not None:
        new = str(int(match.group(4)) + 1)
    else:
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16}[match.group(2).lower()]
        digits = match.group(3).replace("_", "")
        value = (int(digits, base) + 1) % (1 << width)
        text = {2: format(value, "b").zfill(len(digits)), 10: str(value),
                16: format(value, "x").zfill(len(digits))}[base]
        new = f"{match.group(1)}'{match.group(2)}{text}"
    return code[:match.start()] + new + code[match.end():]


def op_index(code, reset):
    # Reads only: Verilator stops with an internal error on some shifted
    # writes inside loops.
    prefix, body = statement_part(code)
    start = 0
    if body is not None:
        parts = ASSIGN.match(body)
        start = len(prefix) + parts.start("rhs")
    match = re.compile(r"\[([A-Za-z_]\w*)\]").search(code, start)
    if not match:
        return None
    return code[:match.start()] + f"[{match.group(1)} + 1]" + code[match.end():]


def op_stuck(code, reset):
    prefix, body = statement_part(code)
    if body is None:
        return None
    parts = ASSIGN.match(body)
    rhs = parts.group("rhs").strip()
    fill = "'1" if rhs in ("'0", "1'b0", "0") else "'0"
    # The cast lets the fill reach an enum or a struct.
    lhs = parts.group("lhs")
    return prefix + lhs + parts.group("op") + f"type({lhs})'({fill});"


def op_drop_reset(code, reset):
    if not reset:
        return None
    prefix, body = statement_part(code)
    if body is None:
        return None
    parts = ASSIGN.match(body)
    if parts.group("rhs").strip() == parts.group("lhs"):
        return None
    return prefix + parts.group("lhs") + parts.group("op") + parts.group("lhs") + ";"


def op_swap_ternary(code, reset):
    prefix, body = statement_part(code)
    if body is None or body.count(" ? ") != 1 or body.count(" : ") != 1:
        return None
    parts = ASSIGN.match(body)
    condition, branches = parts.group("rhs").split(" ? ")
    first, second = branches.split(" : ")
    for text in (first, second):
        if text.count("(") != text.count(")"):
            return None
    return prefix + parts.group("lhs") + parts.group("op") + f"{condition} ? {second} : {first};"


OPERATORS = [
    ("invert_if", op_invert_if),
    ("drop_negation", op_drop_negation),
    ("swap_logic", op_swap_logic),
    ("swap_bitwise", op_swap_bitwise),
    ("compare", op_compare),
    ("swap_arith", op_swap_arith),
    ("constant_plus_one", op_constant),
    ("index_plus_one", op_index),
    ("stuck_rhs", op_stuck),
    ("drop_reset", op_drop_reset),
    ("swap_ternary", op_swap_ternary),
]


def mutations(code, reset):
    found = []
    for name, function in OPERATORS:
        new = function(code, reset)
        if new is not None and new != code:
            found.append((name, new))
    return found


# CANDIDATE LINES
def candidates(path):
    """Lines of one file that a fault can be put on, with their class and faults."""
    lines = path.read_text().splitlines()
    result = []
    conditionals = []  # one flag per open `ifdef: True when it depends on SYNTHESIS
    reset_depth = 0
    for number, text in enumerate(lines, start=1):
        code, _ = split_comment(text)
        directive = re.match(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditionals.append(macro == "SYNTHESIS")
            elif kind == "endif" and conditionals:
                conditionals.pop()
            continue

        # Reset branch: from `if (!rst_ni)` to the end that closes it
        in_reset = False
        if reset_depth > 0:
            for token in re.findall(r"\b(?:begin|end)\b", code):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
            in_reset = reset_depth > 0 or not re.match(r"^\s*end\b", code)
        reset_head = re.search(r"\bif\s*\(\s*!\s*rst_ni\s*\)", code)
        if reset_head:
            if code[reset_head.end():].strip() == "begin":
                reset_depth = 1
            continue

        if any(conditionals) or not code.strip() or "\t" in text:
            continue
        if DECLARATION.match(code) or TYPED_NAME.match(code):
            continue
        if re.search(r"\$(error|fatal|display|bits|clog2)|begin\s*:\s*g_", code):
            continue
        statement = (statement_part(code)[1] is not None
                     or re.search(r"\b(if|for|case|return)\b", code)
                     or re.match(r"^\s*\.\w+\s*\(", code)
                     or re.match(r"^\s*[\w\[\]().' ]*(==|!=|&&|\|\||[&|^~!?<>+-])", code))
        if not statement:
            continue
        faults = mutations(code, in_reset)
        if faults:
            result.append((number, text, code, classify(code), faults))
    return result


def unit_files(unit):
    if unit == "cells":
        return [ROOT / name for name in CELLS]
    files = [ROOT / "rtl" / f"gl_{unit}.sv"] + sorted((ROOT / "rtl").glob(f"gl_{unit}_*.sv"))
    return [path for path in files if path.exists()]


def pick(seed, file_name, code, faults):
    digest = hashlib.sha256(f"{seed}\0{file_name}\0{code.strip()}".encode()).hexdigest()
    return faults[int(digest, 16) % len(faults)]


def shuffled(keys, source_text):
    """Order keys with shuf, its random bytes hashed from source_text."""
    with tempfile.NamedTemporaryFile() as source:
        for counter in range(1 << 14):
            source.write(hashlib.sha256(f"{source_text}:{counter}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(keys) + "\n", capture_output=True, text=True,
                                check=True)
    return [line for line in result.stdout.splitlines() if line]


# TABLE
def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for text in path.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}: row with {len(fields)} fields: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def test_names():
    names = set()
    for listing in (ROOT / "dv").glob("*/tests.list"):
        for text in listing.read_text().splitlines():
            text = text.strip()
            if text and not text.startswith("#") and ":" in text:
                names.add(text.split(":", 1)[0].strip())
    return names


HEADER = """\
# Mutant table. Every row is a deliberate test bug, a one-line fault put into
# a copy of the RTL under build/ to check that the named test catches it. No
# row is ever applied to rtl/.
# Rows are appended by scripts/mutants_draw.py and run by make mutants. The
# line is the line number at the draw, and a run finds the text if it moved.
# A row is removed only when it does not build or its line is gone. The waiver
# column gives the reason a surviving mutant is accepted, at most two rows.
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--test", required=True, help="test from a tests.list that runs the unit")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the rows, append nothing")
    args = parser.parse_args()

    if args.test not in test_names():
        sys.exit(f"no tests.list names the test {args.test}")
    files = unit_files(args.unit)
    if not files:
        sys.exit(f"no RTL file for unit {args.unit}")

    rows = read_table(args.table)
    # A text already drawn in a file is not drawn again, even on another line.
    taken = {(row["file"], " ".join(row["old"].split())) for row in rows}

    # Lines by class, in a fixed order before shuffling
    pool = {"control": {}, "data": {}}
    for path in files:
        file_name = str(path.relative_to(ROOT))
        for number, text, code, klass, faults in candidates(path):
            if (file_name, " ".join(text.split())) in taken:
                continue
            pool[klass][f"{file_name}:{number}"] = (file_name, number, text, code, faults)

    # Half of all rows are control lines, counted over the whole table
    total = len(rows) + args.count
    control_have = sum(row["class"] == "control" for row in rows)
    want = {"control": min(args.count, max(0, math.ceil(total / 2) - control_have))}
    want["data"] = args.count - want["control"]
    for klass, other in (("control", "data"), ("data", "control")):
        short = want[klass] - len(pool[klass])
        if short > 0:
            want[klass] -= short
            want[other] += short
            print(f"only {len(pool[klass])} {klass} lines, {short} more {other} lines drawn")
    if want["control"] + want["data"] > len(pool["control"]) + len(pool["data"]):
        sys.exit("not enough candidate lines")

    drawn = []
    for klass in ("control", "data"):
        keys = sorted(pool[klass], key=lambda key: (key.split(":")[0], int(key.split(":")[1])))
        order = shuffled(keys, f"{SEED} {args.unit} {klass}")
        for key in order[:want[klass]]:
            drawn.append((klass, pool[klass][key]))

    # Append only
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    output = []
    for klass, (file_name, number, text, code, faults) in drawn:
        operator, new_code = pick(SEED, file_name, code, faults)
        indent = len(text) - len(text.lstrip())
        new_text = (new_code + text[len(code):])[indent:]
        fields = [f"m{next_id:02d}", args.unit, klass, file_name, str(number), operator,
                  args.test, "", text.strip(), new_text.strip()]
        output.append("\t".join(fields))
        next_id += 1

    if args.dry_run:
        print("\n".join(output))
        return
    new_file = not args.table.exists()
    args.table.parent.mkdir(parents=True, exist_ok=True)
    with args.table.open("a") as table:
        if new_file:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        for text in output:
            table.write(text + "\n")
    print("\n".join(output))
    print(f"appended {len(output)} rows to {args.table}")


if __name__ == "__main__":
    main()
