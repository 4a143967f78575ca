#!/usr/bin/env python3
# =============================================================================
# draw.py : Draws mutant lines and appends them to the table
# =============================================================================
"""Draws one-line RTL faults into dv/mutants/mutants.tsv.

Every unit of units.tsv that has RTL and no rows yet gets its share of the
mutant total, in proportion to its lines of logic, and units that are not
built yet keep their fixed reserve until they are named with --land. Half of
a share is drawn from control lines and half from data lines. Lines are
drawn with shuf, and each line's operator is picked with shuf from the
operators that apply to it. Both read a random source expanded from the
phrase in seed.txt, so the same RTL always gives the same rows.

A later draw only adds rows. A row leaves the table only when its line is
gone or it does not build (--leave), and the next draw replaces it with a row
of the same unit and class.
"""

import argparse
import hashlib
import math
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv/mutants"
TABLE = HERE / "mutants.tsv"
UNITS = HERE / "units.tsv"
SEED = HERE / "seed.txt"

TOTAL = 30
COLUMNS = ("id", "unit", "class", "operator", "file", "line", "old", "new", "test", "waiver")
HEADER = (
    "# =============================================================================\n"
    "# mutants.tsv : Deliberate test bugs, one-line RTL faults\n"
    "# =============================================================================\n"
    "# Every row is a deliberate test bug. run.py applies it to a copy of the\n"
    "# tree in the build folder, never to the product. Rows are drawn by draw.py\n"
    "# and a later draw only adds rows. The test column names the test that kills\n"
    "# the row, or the unit's test patterns until a run has named one. A waiver\n"
    "# holds its written reason, and '-' means none.\n"
    "#\n"
    "# " + "\t".join(COLUMNS) + "\n")

# =============================================================================
# Line filter
# =============================================================================

SKIP_START = re.compile(
    r"^\s*(`|import\b|module\b|endmodule\b|package\b|endpackage\b|input\b|output\b|"
    r"inout\b|logic\b|wire\b|reg\b|bit\b|byte\b|int\b|integer\b|typedef\b|localparam\b|"
    r"parameter\b|genvar\b|function\b|endfunction\b|task\b|endtask\b|struct\b|enum\b|"
    r"begin\b|end\b|endcase\b|endgenerate\b|generate\b|default\b|always|initial\b|final\b|"
    r"for\b|unique\b|priority\b|case\b|casez\b|return\b|assert\b|assume\b|cover\b|"
    r"property\b|endproperty\b|sequence\b|endsequence\b|\}|\)|\.)")
# A declaration of a package type, such as "phase_t byte_index;"
TYPED_DECL = re.compile(r"^\s*\w+_[te]\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*[;,=]")
CASE_ITEM = re.compile(r"^\s*[\w:'\s,]+:\s*(begin)?\s*$")
ASSIGN = re.compile(
    r"^(?P<lhs>\s*(assign\s+)?(\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*))"
    r"\s*(?P<op><=|=)(?!=)")
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CONSTANT = re.compile(r"^\s*(\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|[A-Z]\w*)\s*;?\s*$")
CONTROL_NAME = re.compile(
    r"^(valid|ready|en|enable|busy|done|ack|req|state|sync|lock|full|empty|stall|hit|"
    r"match|good|bad|grant|start|stop|flush|take|push|pop|load|fire|active|pending|sel|select|"
    r"win|turn|owner|err|error|timeout|expire|expired|retry|quarantine|clear|set|kick|go|rule|"
    r"kind|accept|issue|alloc|free|drop|wait|last|first|open|cut|toggle|strobe|pulse|"
    r"allow|reject|abort|restart|fail|failed|stale|step|mode|phase|next)$")
ENABLE_NAME = re.compile(
    r"^(valid|ready|en|enable|req|ack|take|push|pop|load|fire|go|start|accept|issue|grant|hit|"
    r"match|good|bad|done|busy|stall|flush|clear|set|kick|drop|expire|expired|timeout|active|"
    r"pending|pulse|strobe|allow|reject|abort|fail|stale|wait)$")
CONTINUATION = re.compile(r"^\s*(&&|\|\||&|\||\^|\+|-|\?|:|\()")
MACRO_START = re.compile(r"^\s*`MPSN_")


def last_word(lhs):
    """Returns the last word of a signal name, without its _q, _d, _o or _i suffix."""
    name = re.sub(r"\[[^\]]*\]", "", lhs).split(".")[-1].strip()
    name = re.sub(r"_(q|d|o|i|n|ni|no)$", "", name)
    return name.split("_")[-1]


def code_of(line):
    """Returns the line without its trailing comment."""
    return line.split("//", 1)[0].rstrip()


def mask_of(text):
    """Blanks bit selects, strings and cast widths, so operators there are not seen."""
    out = list(text)
    depth = 0
    in_string = False
    for index, char in enumerate(text):
        if in_string:
            out[index] = " "
            if char == '"':
                in_string = False
            continue
        if char == '"':
            in_string = True
            out[index] = " "
        elif char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth > 0:
            out[index] = " "
    # Cast widths, such as "(Width + 1)'(value)"
    text = "".join(out)
    for match in re.finditer(r"\)'\(", text):
        close = match.start()
        level = 0
        for index in range(close, -1, -1):
            level += {")": 1, "(": -1}.get(text[index], 0)
            if level == 0:
                out[index:close + 1] = " " * (close + 1 - index)
                break
    return "".join(out)


def matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


# =============================================================================
# Operators
# =============================================================================

OPERATORS = ("inverted-condition", "swapped-comparison", "off-by-one-constant",
             "stuck-enable", "dropped-term", "swapped-operator")


def expression_span(code, lhs_of_statement):
    """Returns (start, end, kind) of the mutable expression, or None."""
    match = IF_LINE.match(code)
    if match:
        open_index = match.end() - 1
        close = matching_paren(code, open_index)
        if close is None:
            return None
        return open_index + 1, close, "if"
    match = ASSIGN.match(code)
    if match:
        end = code.rfind(";")
        end = len(code) if end < 0 else end
        return match.end(), end, "assign"
    if lhs_of_statement and CONTINUATION.match(code):
        end = code.rfind(";")
        end = len(code) if end < 0 else end
        return 0, end, "continuation"
    return None


BINARY_TOKENS = ("&&", "||", "<<", ">>", "&", "|", "^", "+", "-")
COMPARE_TOKENS = ("==", "!=", "<=", ">=", "<", ">")


def tokens_in(masked, start, end):
    """Yields (index, token) of binary and comparison operators at any depth."""
    index = start
    while index < end:
        two = masked[index:index + 2]
        three = masked[index:index + 3]
        before = masked[start:index].rstrip()
        binary = bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")
        if three in ("<<<", ">>>", "===", "!==", "|->", "|=>"):
            index += 3
            continue
        if two in ("->", "=>", "~&", "~|", "~^", "^~"):
            index += 2
            continue
        if two in ("==", "!=", "<=", ">=", "&&", "||", "<<", ">>"):
            if binary:
                yield index, two
            index += 2
            continue
        char = masked[index]
        if char in "<>&|^+-" and binary:
            if char == "-" and masked[index + 1:index + 2] == ":":
                index += 2
                continue
            yield index, char
        index += 1


def depth_at(masked, start, index):
    depth = 0
    for char in masked[start:index]:
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
    return depth


def op_inverted(code, masked, span):
    start, end, kind = span
    body = code[start:end].strip()
    if not body:
        return None
    if kind == "if":
        return code[:start] + f"!({body})" + code[end:]
    if kind != "assign":
        return None
    question = [i for i in range(start, end) if masked[i] == "?" and depth_at(masked, start, i) == 0]
    if not question:
        return None
    condition = code[start:question[0]].strip()
    lead = code[start:question[0]]
    pad = lead[:len(lead) - len(lead.lstrip())]
    return code[:start] + pad + f"!({condition}) " + code[question[0]:]


SWAP_COMPARE = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}


def op_compare(code, masked, span):
    start, end, _ = span
    for index, token in tokens_in(masked, start, end):
        if token in SWAP_COMPARE:
            return code[:index] + SWAP_COMPARE[token] + code[index + len(token):]
    return None


LITERAL = re.compile(r"(?<![\w'$])(?:(\d+)'([dDhHbB])([0-9a-fA-F_]+)|(\d+)(?![\w']))")


def op_constant(code, masked, span):
    start, end, _ = span
    for match in LITERAL.finditer(masked, start, end):
        if match.group(4) is not None:
            value = int(match.group(4))
            return code[:match.start()] + str(value + 1) + code[match.end():]
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
        value = int(match.group(3).replace("_", ""), base)
        value = value + 1 if value + 1 < 2 ** width else value - 1
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
        return (code[:match.start()] + f"{width}'{match.group(2)}{digits}"
                + code[match.end():])
    return None


def op_stuck(code, masked, span, lhs):
    start, end, kind = span
    if kind == "if":
        return code[:start] + "1'b0" + code[end:]
    if kind == "assign" and ";" in code and ENABLE_NAME.match(last_word(lhs)):
        lead = code[start:end]
        pad = lead[:len(lead) - len(lead.lstrip())]
        return code[:start] + pad + "1'b0" + code[end:]
    return None


def op_drop(code, masked, span):
    start, end, _ = span
    if any(masked[i] == "?" and depth_at(masked, start, i) == 0 for i in range(start, end)):
        return None
    cuts = [(index, token) for index, token in tokens_in(masked, start, end)
            if token in ("&&", "||", "&", "|", "^", "+", "-")
            and depth_at(masked, start, index) == 0]
    if not cuts:
        return None
    index, token = cuts[-1]
    if masked[index + len(token):end].strip():
        if not masked[start:index].strip():
            return None
        return code[:index].rstrip() + code[end:]
    # The statement goes on past this line, so the last term before the
    # trailing operator is dropped instead
    if len(cuts) < 2:
        return None
    previous, _ = cuts[-2]
    return code[:previous].rstrip() + " " + code[index:]


SWAP_OPERATOR = {"&&": "||", "||": "&&", "&": "|", "|": "&", "^": "|", "+": "-", "-": "+",
                 "<<": ">>", ">>": "<<"}


def op_swap(code, masked, span):
    start, end, _ = span
    for index, token in tokens_in(masked, start, end):
        if token in SWAP_OPERATOR:
            return code[:index] + SWAP_OPERATOR[token] + code[index + len(token):]
    return None


def mutations(line, lhs):
    """Returns {operator: new line} for every operator that applies."""
    code = code_of(line)
    comment = line[len(code):]
    span = expression_span(code, lhs)
    if span is None:
        return {}
    masked = mask_of(code)
    found = {
        "inverted-condition": op_inverted(code, masked, span),
        "swapped-comparison": op_compare(code, masked, span),
        "off-by-one-constant": op_constant(code, masked, span),
        "stuck-enable": op_stuck(code, masked, span, lhs),
        "dropped-term": op_drop(code, masked, span),
        "swapped-operator": op_swap(code, masked, span),
    }
    return {name: new + comment for name, new in found.items()
            if new is not None and new.strip() != code.strip()}


# =============================================================================
# Candidate lines
# =============================================================================

def scan(path):
    """Yields (number, line, class, mutations) for every line with an operator."""
    in_macro = 0
    in_type = 0
    lhs = ""
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        code = code_of(line)
        if in_type > 0 or re.match(r"^\s*(typedef\b|enum\b|struct\b)", code):
            in_type = max(in_type + code.count("{") - code.count("}"), 0)
            continue
        if in_macro > 0 or MACRO_START.match(code):
            in_macro += code.count("(") - code.count(")")
            in_macro = max(in_macro, 0)
            continue
        if not code.strip():
            continue
        statement_start = not CONTINUATION.match(code)
        if statement_start:
            match = ASSIGN.match(code)
            lhs = match.group("lhs").replace("assign", "").strip() if match else ""
            if IF_LINE.match(code):
                lhs = "if"
        skip = (SKIP_START.match(code) and not IF_LINE.match(code)) or TYPED_DECL.match(code) \
            or CASE_ITEM.match(code) or "rst_n" in code or "unused" in code
        if statement_start and not skip:
            match = ASSIGN.match(code)
            if match and CONSTANT.match(code[match.end():]):
                skip = True
        options = {} if skip else mutations(line, lhs)
        if code.rstrip().endswith(";"):
            next_lhs = ""
        else:
            next_lhs = lhs
        if options:
            control = lhs == "if" or bool(CONTROL_NAME.search(last_word(lhs))) or "?" in code
            yield number, line, "control" if control else "data", options
        lhs = next_lhs


def logic_lines(path):
    """Counts lines that are neither blank, comment nor assertion."""
    count = 0
    in_macro = 0
    for line in path.read_text(encoding="utf-8").splitlines():
        code = code_of(line)
        if in_macro > 0 or MACRO_START.match(code):
            in_macro = max(in_macro + code.count("(") - code.count(")"), 0)
            continue
        if code.strip():
            count += 1
    return count


# =============================================================================
# Random source and shuf
# =============================================================================

def random_source(label, directory):
    phrase = SEED.read_text(encoding="utf-8").strip()
    path = pathlib.Path(directory) / (re.sub(r"\W", "_", label) + ".bin")
    with path.open("wb") as handle:
        for counter in range(2048):
            handle.write(hashlib.sha256(f"{phrase}|{label}|{counter}".encode()).digest())
    return path


def shuf(items, count, label, directory):
    if count <= 0 or not items:
        return []
    source = random_source(label, directory)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [item for item in result.stdout.splitlines() if item]


# =============================================================================
# Table
# =============================================================================

def read_units():
    units = []
    for number, line in enumerate(UNITS.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        fields = [field for field in fields if field != ""]
        if len(fields) != 4:
            sys.exit(f"{UNITS}:{number}: expected unit, reserve, tests and files")
        name, reserve, tests, files = fields
        units.append({"name": name, "reserve": int(reserve), "tests": tests.strip(),
                      "globs": files.split()})
    return units


LEFT = "# left\t"


def read_table():
    """Returns the rows and the rows that left, each as a dictionary."""
    if not TABLE.exists():
        return [], []
    rows = []
    left = []
    for line in TABLE.read_text(encoding="utf-8").splitlines():
        if line.startswith(LEFT):
            fields = line[len(LEFT):].split("\t")
            row = dict(zip(COLUMNS, fields[2:]))
            row["reason"], row["replaced"] = fields[0], fields[1]
            left.append(row)
        elif not line.startswith("#") and line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, left


def leave(requests):
    """Moves rows out of the table into its closing list of rows that left."""
    reasons = {}
    for request in requests:
        ident, _, reason = request.partition("=")
        if reason not in ("line gone", "build error"):
            sys.exit(f"{request}: a row leaves only with 'line gone' or 'build error'")
        reasons[ident] = reason
    kept = []
    gone = []
    for line in TABLE.read_text(encoding="utf-8").splitlines():
        ident = line.split("\t", 1)[0]
        if ident in reasons:
            gone.append(f"{LEFT}{reasons.pop(ident)}\t-\t{line}")
        else:
            kept.append(line)
    if reasons:
        sys.exit(f"not in the table: {' '.join(sorted(reasons))}")
    if not any(line.startswith("# Rows that left") for line in kept):
        kept += ["#", "# Rows that left the table, with the reason and the row that replaces",
                 "# them (- until a draw has replaced them)"]
    TABLE.write_text("\n".join(kept + gone) + "\n", encoding="utf-8")


def files_of(unit):
    found = set()
    for pattern in unit["globs"]:
        found.update(path for path in ROOT.glob(pattern) if path.is_file())
    return sorted(found)


def shares(units, rows, left, landed):
    """Shares of the units to draw now: reserve units keep their reserve, the
    rest of the total goes by lines of logic over units built and not drawn."""
    drawn = {row["unit"] for row in rows + left}
    fixed = sum(unit["reserve"] for unit in units if unit["reserve"] and unit["name"] not in drawn)
    ready = [unit for unit in units if unit["name"] not in drawn and files_of(unit)
             and (not unit["reserve"] or unit["name"] in landed)]
    new = {}
    proportional = [unit for unit in ready if not unit["reserve"]]
    budget = TOTAL - len(rows) - len(left) - fixed
    sizes = {unit["name"]: sum(logic_lines(path) for path in files_of(unit))
             for unit in proportional}
    total = sum(sizes.values())
    if proportional and budget > 0 and total:
        exact = {name: budget * size / total for name, size in sizes.items()}
        new = {name: math.floor(value) for name, value in exact.items()}
        left = budget - sum(new.values())
        for name in sorted(exact, key=lambda n: (new[n] - exact[n], n))[:left]:
            new[name] += 1
    for unit in ready:
        if unit["reserve"]:
            new[unit["name"]] = unit["reserve"]
    return new, sizes


def candidates_of(unit, rows, left):
    """Returns the control and data pools of a unit and the lines behind them.
    Lines already in the table, or whose text a row that left holds, are out."""
    taken = {(row["file"], row["line"]) for row in rows}
    texts = {(row["file"], row["old"]) for row in rows + left}
    pools = {"control": [], "data": []}
    lines = {}
    for path in files_of(unit):
        relative = path.relative_to(ROOT).as_posix()
        for number, line, kind, options in scan(path):
            if (relative, str(number)) in taken or (relative, line.strip()) in texts:
                continue
            key = f"{relative}:{number}"
            pools[kind].append(key)
            lines[key] = (line, options)
    return pools, lines


def make_row(ident, unit, kind, key, lines, directory):
    relative, number = key.rsplit(":", 1)
    line, options = lines[key]
    names = [op for op in OPERATORS if op in options]
    operator = shuf(names, 1, f"{ident}/operator", directory)[0]
    print(f"  {ident} {kind:7} {operator:20} {relative}:{number}")
    return [ident, unit["name"], kind, operator, relative, number, line.strip(),
            options[operator].strip(), unit["tests"], "-"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--land", nargs="+", default=[], metavar="UNIT",
                        help="reserve units whose RTL has landed, to draw their reserve")
    parser.add_argument("--leave", nargs="+", default=[], metavar="ID=REASON",
                        help="rows that leave the table ('line gone' or 'build error')")
    args = parser.parse_args()

    if args.leave and not args.dry_run:
        leave(args.leave)
    units = read_units()
    rows, left = read_table()
    new, sizes = shares(units, rows, left, args.land)
    for unit in units:
        if unit["name"] not in new and unit["name"] not in {row["unit"] for row in rows + left}:
            print(f"{unit['name']}: not landed, {unit['reserve']} rows kept in reserve")

    next_id = 1 + max((int(row["id"][1:]) for row in rows + left), default=0)
    # Odd shares alternate their extra row between control and data
    extra_control = sum(1 for row in rows + left if row["class"] == "control") <= \
        sum(1 for row in rows + left if row["class"] == "data")
    out_rows = []
    replaced = {}
    by_name = {unit["name"]: unit for unit in units}
    with tempfile.TemporaryDirectory() as directory:
        # Replacements for rows that left, in the same unit and class
        for row in left:
            if row["replaced"] != "-":
                continue
            unit = by_name[row["unit"]]
            pools, lines = candidates_of(unit, rows + [dict(zip(COLUMNS, r)) for r in out_rows],
                                         left)
            drawn = shuf(pools[row["class"]], 1, f"{unit['name']}/{row['class']}/{row['id']}",
                         directory)
            if not drawn:
                print(f"{row['id']}: no {row['class']} line of {unit['name']} left to draw")
                continue
            ident = f"M{next_id:02d}"
            print(f"{unit['name']}: {ident} replaces {row['id']} ({row['reason']})")
            out_rows.append(make_row(ident, unit, row["class"], drawn[0], lines, directory))
            replaced[row["id"]] = ident
            next_id += 1

        # Shares of units drawn for the first time
        for unit in units:
            name = unit["name"]
            if name not in new:
                continue
            count = new[name]
            pools, lines = candidates_of(unit, rows, left)
            control = count // 2
            if count % 2:
                control += int(extra_control)
                extra_control = not extra_control
            control = min(control, len(pools["control"]))
            data = min(count - control, len(pools["data"]))
            control = min(count - data, len(pools["control"]))
            drawn = [("control", key) for key in shuf(pools["control"], control,
                                                      f"{name}/control", directory)]
            drawn += [("data", key) for key in shuf(pools["data"], data,
                                                    f"{name}/data", directory)]
            print(f"{name}: {sizes.get(name, '-')} lines of logic, {count} rows "
                  f"({control} control of {len(pools['control'])}, "
                  f"{data} data of {len(pools['data'])})")
            for kind, key in drawn:
                out_rows.append(make_row(f"M{next_id:02d}", unit, kind, key, lines, directory))
                next_id += 1

    if not out_rows:
        print("nothing to draw")
        return 0
    if args.dry_run:
        for row in out_rows:
            print("\t".join(row))
        return 0

    # New rows go after the last row, ahead of the rows that left
    text = TABLE.read_text(encoding="utf-8") if TABLE.exists() else HEADER
    lines = text.splitlines()
    last = max((index for index, line in enumerate(lines)
                if line.strip() and not line.startswith("#")), default=len(lines) - 1)
    lines[last + 1:last + 1] = ["\t".join(row) for row in out_rows]
    for index, line in enumerate(lines):
        if line.startswith(LEFT):
            fields = line.split("\t")
            if fields[3] in replaced:
                fields[2] = replaced[fields[3]]
                lines[index] = "\t".join(fields)
    TABLE.write_text("\n".join(lines) + "\n", encoding="utf-8")
    print(f"{len(out_rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
