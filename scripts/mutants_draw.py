#!/usr/bin/env python3
# =============================================================================
# mutants_draw.py : draw mutant lines and pick their faults
# =============================================================================

import argparse
import csv
import hashlib
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.csv"
REMOVED = ROOT / "dv" / "mutants" / "removed.csv"
SEED = 20261220
DRAW_SIZE = 30
MIN_PER_UNIT = 2

COLUMNS = [
    "id", "unit", "file", "line", "class", "operator", "old", "new", "above",
    "tests", "in_ci", "status", "waiver",
]

# -----------------------------------------------------------------------------
# Units, their files and the tests that should catch them
# -----------------------------------------------------------------------------
UNITS = {
    "sdw_ingress": (["rtl/sdw_ingress.sv", "rtl/sdw_ingress_hold.sv"], "ingress top:corners"),
    "sdw_ordtab": (["rtl/sdw_ordtab.sv", "rtl/sdw_ordtab_stash.sv",
                    "rtl/sdw_ordtab_scrub.sv"], "ordtab top:corners"),
    "sdw_deep": (["rtl/sdw_deep.sv", "rtl/sdw_deep_find.sv"], "levelpipe top:corners"),
    "sdw_ovf": (["rtl/sdw_ovf.sv"], "ovf top:corners"),
    "sdw_ladder": (["rtl/sdw_ladder.sv", "rtl/sdw_ladder_pass.sv"], "ladder top:corners"),
    "sdw_sched": (None, "levelpipe top:corners"),
    "sdw_egress": (["rtl/sdw_egress.sv", "rtl/sdw_snap.sv", "rtl/sdw_snap_queue.sv"],
                   "snap top:corners"),
    "sdw_regs": (["rtl/sdw_regs.sv"], "regs top:corners"),
}

# -----------------------------------------------------------------------------
# Line rules
# -----------------------------------------------------------------------------
SKIP_START = re.compile(
    r"^(//|end\b|endcase|endmodule|endfunction|endgenerate|begin\b|module\b|"
    r"import\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"localparam\b|parameter\b|typedef\b|genvar\b|always_ff\b|always_comb\b|"
    r"always_latch\b|always\b|initial\b|for\s*\(|case\s*\(|unique\b|priority\b|"
    r"function\b|return\b|default\s*:\s*$|else\s*$|else\s+begin|\.|#|\)|\()")
RESET_CONDITION = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
IF_LINE = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
ASSIGN_LINE = re.compile(r"^(assign\s+)?[A-Za-z_][\w.\[\]:+\-*' ]*?\s*(<=|=)(?!=)")
CASE_ITEM = re.compile(r"^[A-Za-z_][\w, ]*:\s+[A-Za-z_]")

STAGE_SUFFIX = re.compile(r"q|d|n|next|[sf]\d+")
HANDSHAKE_WORDS = {"valid", "ready", "state", "en", "enable", "req", "ack", "grant", "stall", "we"}
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "req", "ack", "grant",
    "stall", "busy", "state", "count", "cnt", "ptr", "full", "empty", "hit",
    "done", "start", "clear", "wait", "pending", "fire", "stale", "accept",
    "push", "pop", "capture", "commit", "go", "kill", "flush", "retire",
    "match", "inc", "dec", "wrap", "lock", "idle", "step", "busy", "sel",
    "select", "allow", "block", "hold", "load", "shift", "insert", "delete",
    "we", "write", "read", "issue", "found", "gap", "drop", "keep", "armed",
}


def strip_comment(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def depth_map(text):
    depths = []
    depth = 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths


def bracket_map(text):
    """Mark index, part-select and cast-width text, which no operator touches."""
    inside = []
    depth = 0
    for char in text:
        if char == "]":
            depth -= 1
        inside.append(depth > 0)
        if char == "[":
            depth += 1
    for match in re.finditer(r"\)'\(|\)\s*\{", text):
        depth = 0
        for index in range(match.start(), -1, -1):
            if text[index] == ")":
                depth += 1
            elif text[index] == "(":
                depth -= 1
            inside[index] = True
            if depth == 0:
                break
    return inside


def split_line(code):
    """Return (kind, target, start, end) of the expression to mutate."""
    stripped = code.strip()
    offset = code.index(stripped)
    if IF_LINE.match(stripped):
        open_index = stripped.index("(")
        depth = 0
        for index in range(open_index, len(stripped)):
            if stripped[index] == "(":
                depth += 1
            elif stripped[index] == ")":
                depth -= 1
                if depth == 0:
                    rest = stripped[index + 1:].strip()
                    if rest not in ("", "begin") and not rest.endswith(";"):
                        return None
                    return ("if", "", offset + open_index + 1, offset + index)
        return None
    if not stripped.endswith(";"):
        return None
    body = stripped
    case_match = CASE_ITEM.match(stripped)
    if case_match and not stripped.startswith("assign"):
        body = stripped[stripped.index(":") + 1:]
    body_offset = offset + stripped.index(body)
    match = ASSIGN_LINE.match(body.strip())
    if not match:
        return None
    lead = body.index(body.strip())
    operator_end = lead + match.end()
    target = body[lead:lead + match.start(2)]
    target = re.sub(r"^assign\s+", "", target).strip()
    return ("assign", target, body_offset + operator_end,
            body_offset + len(body.rstrip()) - 1)


def classify(kind, target, expression):
    if kind == "if":
        return "control"
    base = re.split(r"[\[.]", target)[0]
    words = [w for w in base.lower().split("_") if w and not STAGE_SUFFIX.fullmatch(w)]
    if words and (words[-1] in CONTROL_WORDS or set(words) & HANDSHAKE_WORDS):
        return "control"
    top = [c for c, d in zip(expression, depth_map(expression)) if d == 0]
    flat = "".join(top)
    if "?" not in flat and re.search(r"&&|\|\||==|!=|[^<]<[^<=]|[^>-]>[^>=]|<=|>=", flat):
        return "control"
    return "data"


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def op_negate(kind, expression):
    if kind != "if":
        return None
    return "!(" + expression.strip() + ")"


def first_free(expression, pattern):
    inside = bracket_map(expression)
    for match in re.finditer(pattern, expression):
        if not inside[match.start()]:
            return match
    return None


def op_and_or(kind, expression):
    match = first_free(expression, r"&&|\|\|")
    if not match:
        return None
    swap = "||" if match.group() == "&&" else "&&"
    return expression[:match.start()] + swap + expression[match.end():]


def op_eq_ne(kind, expression):
    match = first_free(expression, r"(?<![=!<>])(==|!=)(?!=)")
    if not match:
        return None
    swap = "!=" if match.group(1) == "==" else "=="
    return expression[:match.start()] + swap + expression[match.end():]


def op_relation(kind, expression):
    match = first_free(expression, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])")
    if not match:
        return None
    swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[match.group(1)]
    return expression[:match.start()] + swap + expression[match.end():]


def op_add_sub(kind, expression):
    match = first_free(expression, r"(?<=[\w)\]}'] )([+-])(?= [\w({])|(?<=[\w)\]])([+-])(?=[\w(])")
    if not match:
        return None
    sign = match.group()
    return expression[:match.start()] + ("-" if sign == "+" else "+") + expression[match.end():]


def op_const(kind, expression):
    pattern = r"(?<![\w'$])(\d+)'([dhb])([0-9a-fA-F_]+)(?![\w'])|(?<![\w'$.])(\d+)(?![\w'.])"
    inside = bracket_map(expression)
    for match in re.finditer(pattern, expression):
        if inside[match.start()]:
            continue
        if match.group(4) is not None:
            value = int(match.group(4))
            new = str(value + 1 if value == 0 else value - 1)
        else:
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            if width == 1:
                continue
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {"d": str(value), "h": format(value, "x"),
                      "b": format(value, "b")}[match.group(2)]
            new = f"{width}'{match.group(2)}{digits}"
        return expression[:match.start()] + new + expression[match.end():]
    return None


def op_invert_bit(kind, expression):
    match = first_free(expression, r"1'b[01]|(?<![\w'])'[01](?![\w])")
    if not match:
        return None
    text = match.group()
    new = text[:-1] + ("1" if text[-1] == "0" else "0")
    return expression[:match.start()] + new + expression[match.end():]


def op_drop_term(kind, expression):
    depths = depth_map(expression)
    matches = [m for m in re.finditer(r"&&", expression)]
    if not matches:
        return None
    match = matches[-1]
    depth = depths[match.start()]
    end = match.end()
    while end < len(expression):
        char = expression[end]
        if depths[end] < depth or (depths[end] == depth and char in "?:;,"):
            break
        if depths[end] == depth and expression.startswith(("&&", "||"), end):
            break
        end += 1
    new = expression[:match.start()].rstrip() + (" " if end < len(expression) else "")
    new = new + expression[end:].lstrip() if end < len(expression) else new.rstrip()
    if not balanced(new) or new.strip() == "":
        return None
    return new


def op_bitwise(kind, expression):
    match = first_free(expression, r"(?<=[\w)\]] )([&|])(?= [\w(~!])")
    if not match:
        return None
    swap = "|" if match.group(1) == "&" else "&"
    return expression[:match.start()] + swap + expression[match.end():]


def op_ternary(kind, expression):
    depths = depth_map(expression)
    question = None
    for index, char in enumerate(expression):
        if char == "?" and depths[index] == 0:
            question = index
            break
    if question is None:
        return None
    colon = None
    for index in range(question + 1, len(expression)):
        if expression[index] == "?" and depths[index] == 0:
            return None
        if expression[index] == ":" and depths[index] == 0:
            colon = index
            break
    if colon is None:
        return None
    first = expression[question + 1:colon].strip()
    second = expression[colon + 1:].strip()
    if not first or not second:
        return None
    return expression[:question + 1] + " " + second + " : " + first


OPERATORS = [
    ("negate-condition", op_negate),
    ("swap-and-or", op_and_or),
    ("swap-eq-ne", op_eq_ne),
    ("relax-relation", op_relation),
    ("swap-add-sub", op_add_sub),
    ("swap-bitwise", op_bitwise),
    ("step-constant", op_const),
    ("invert-bit", op_invert_bit),
    ("drop-and-term", op_drop_term),
    ("swap-ternary", op_ternary),
]


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def unit_files(unit):
    files, _ = UNITS[unit]
    if files is None:
        files = sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/sdw_sched*.sv"))
    return [name for name in files if (ROOT / name).is_file()]


# The nearest non-blank line above, which tells apart lines of equal text
def line_above(lines, number):
    for text in reversed(lines[:number - 1]):
        if text.strip():
            return text.strip()
    return ""


def candidates():
    rows = []
    for unit in UNITS:
        for name in unit_files(unit):
            lines = (ROOT / name).read_text().splitlines()
            formatting_off = False
            reset_indent = None
            for number, text in enumerate(lines, start=1):
                if "verilog_format: off" in text:
                    formatting_off = True
                if "verilog_format: on" in text:
                    formatting_off = False
                code = strip_comment(text).rstrip()
                stripped = code.strip()
                if formatting_off or not stripped:
                    continue
                indent = len(text) - len(text.lstrip())

                # Reset values are left alone
                if reset_indent is not None:
                    if stripped.startswith("end") and indent <= reset_indent:
                        reset_indent = None
                    else:
                        continue
                if RESET_CONDITION.match(stripped):
                    reset_indent = indent
                    continue
                if SKIP_START.match(stripped) and not IF_LINE.match(stripped):
                    continue
                parts = split_line(code)
                if parts is None:
                    continue
                kind, target, start, end = parts
                expression = code[start:end]
                if not balanced(expression):
                    continue
                faults = []
                for operator, function in OPERATORS:
                    new = function(kind, expression)
                    if new is not None and new != expression and balanced(new):
                        faults.append((operator, code[:start] + new + code[end:]))
                if not faults:
                    continue
                rows.append({
                    "unit": unit, "file": name, "line": number,
                    "class": classify(kind, target, expression),
                    "old": text.strip(), "above": line_above(lines, number), "faults": faults,
                    "comment": text[len(code):].strip(),
                })
    return rows


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def random_source(path, seed, size=1 << 16):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(stream))


def shuffled(rows, seed, work):
    work.mkdir(parents=True, exist_ok=True)
    source = work / f"random_{seed}.bin"
    listing = work / f"candidates_{seed}.txt"
    random_source(source, seed)
    listing.write_text("".join(f"{i}\t{r['file']}:{r['line']}\t{r['class']}\n"
                               for i, r in enumerate(rows)))
    result = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True)
    return [rows[int(line.split("\t")[0])] for line in result.stdout.splitlines()]


def pick(order, count, per_unit, control):
    chosen = []
    quota = {"control": control, "data": count - control}

    def take(row):
        chosen.append(row)
        quota[row["class"]] -= 1

    # Coverage of every unit first, one line of each class where it has both
    for unit in UNITS:
        own = [r for r in order if r["unit"] == unit]
        taken = 0
        for wanted in ("control", "data"):
            row = next((r for r in own if r["class"] == wanted and r not in chosen), None)
            if row and quota[wanted] > 0 and taken < per_unit:
                take(row)
                taken += 1
        for row in own:
            if taken >= per_unit:
                break
            if row not in chosen and quota[row["class"]] > 0:
                take(row)
                taken += 1

    # Fill the rest in shuffled order
    for row in order:
        if len(chosen) >= count:
            break
        if row not in chosen and quota[row["class"]] > 0:
            take(row)
    return chosen


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_table(path=TABLE):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle))


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--add", type=int, metavar="N", help="append N new rows to the table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants" / "draw"))
    args = parser.parse_args()

    rows = candidates()
    if args.list:
        for row in rows:
            print(f"{row['unit']:12} {row['class']:8} {row['file']}:{row['line']}  {row['old']}")
        counts = {}
        for row in rows:
            key = (row["unit"], row["class"])
            counts[key] = counts.get(key, 0) + 1
        for key in sorted(counts):
            print(f"{key[0]:12} {key[1]:8} {counts[key]}")
        return 0

    existing = []
    removed = []
    if args.add is None:
        if TABLE.exists():
            print(f"{TABLE} exists, the draw runs once (use --add N)")
            return 1
        count, seed, per_unit = DRAW_SIZE, SEED, MIN_PER_UNIT
    else:
        # Removed rows count as drawn, so neither their ids nor their lines
        # come back
        existing = read_table()
        removed = read_table(REMOVED)
        every = existing + removed
        count, seed, per_unit = args.add, SEED + len(every), 0
        drawn = {" ".join(r["old"].split()) for r in every}
        rows = [r for r in rows if " ".join(r["old"].split()) not in drawn]

    # Added rows restore the even split of the rows in the table
    control = sum(r["class"] == "control" for r in existing)
    wanted = (len(existing) + count) // 2 - control
    order = shuffled(rows, seed, pathlib.Path(args.work))
    chosen = pick(order, count, per_unit, min(max(wanted, 0), count))
    if len(chosen) < count:
        print(f"only {len(chosen)} lines could be drawn of {count}")
        return 1

    # Each row draws its fault from the operators that apply to its line
    table = list(existing)
    next_id = 1 + max((int(r["id"][1:]) for r in existing + removed), default=0)
    for row in chosen:
        operator, new = random.Random(f"{seed}:{row['file']}:{row['line']}").choice(row["faults"])
        new_line = new.strip()
        if row["comment"]:
            new_line = f"{new_line} {row['comment']}"
        table.append({
            "id": f"M{next_id:02d}", "unit": row["unit"], "file": row["file"],
            "line": row["line"], "class": row["class"], "operator": operator,
            "old": row["old"], "new": new_line, "above": row["above"],
            "tests": UNITS[row["unit"]][1],
            "in_ci": "no, not yet run", "status": "not run", "waiver": "",
        })
        next_id += 1
    write_table(table)
    print(f"{len(chosen)} rows written to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
