#!/usr/bin/env python3
# =============================================================================
# draw.py : Draws mutant lines and appends them to the table
# =============================================================================

import argparse
import hashlib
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

COLUMNS = ("id", "unit", "class", "operator", "file", "line", "old", "new", "test", "waiver")
LEFT = "# left\t"
OPERATORS = ("inverted-condition", "swapped-comparison", "off-by-one-constant",
             "stuck-enable", "dropped-term", "swapped-operator")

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
TYPED_DECL = re.compile(r"^\s*\w+_[te]\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*[;,=]")
CASE_ITEM = re.compile(r"^\s*[\w:'\s,]+:\s*(begin)?\s*$")
ASSIGN = re.compile(
    r"^(?P<lhs>\s*(assign\s+)?(\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*))"
    r"\s*(?P<op><=|=)(?!=)")
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CONSTANT = re.compile(r"^\s*(\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|[A-Z]\w*)\s*;?\s*$")
CONTINUATION = re.compile(r"^\s*(&&|\|\||&|\||\^|\+|-|\?|:|\()")
MACRO_START = re.compile(r"^\s*`MPSN_")
LITERAL = re.compile(r"(?<![\w'$])(?:(\d+)'([dDhHbB])([0-9a-fA-F_]+)|(\d+)(?![\w']))")

# Last words of the signals that are enables, and of the wider set of control
# signals
ENABLE_WORDS = set("""valid ready en enable req ack take push pop load fire go start accept issue
    grant hit match good bad done busy stall flush clear set kick drop expire expired timeout
    active pending pulse strobe allow reject abort fail stale wait""".split())
CONTROL_WORDS = ENABLE_WORDS | set("""state sync lock full empty stop sel select win turn owner
    err error retry quarantine rule kind alloc free last first open cut toggle restart failed
    step mode phase next""".split())

SWAP_COMPARE = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
SWAP_OPERATOR = {"&&": "||", "||": "&&", "&": "|", "|": "&", "^": "|", "+": "-", "-": "+",
                 "<<": ">>", ">>": "<<"}


def last_word(lhs):
    name = re.sub(r"\[[^\]]*\]", "", lhs).split(".")[-1].strip()
    return re.sub(r"_(q|d|o|i|n|ni|no)$", "", name).split("_")[-1]


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def mask_of(text):
    """Blanks bit selects, strings and cast widths."""
    out = list(text)
    depth = 0
    in_string = False
    for index, char in enumerate(text):
        if in_string or char == '"':
            in_string = in_string != (char == '"')
            out[index] = " "
        elif char in "[]":
            depth += 1 if char == "[" else -1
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


def depth_at(masked, start, index):
    return sum({"(": 1, "{": 1, ")": -1, "}": -1}.get(char, 0) for char in masked[start:index])


# =============================================================================
# Operators
# =============================================================================

def expression_span(code, lhs):
    """Returns (start, end, kind) of the expression that the operators change."""
    match = IF_LINE.match(code)
    if match:
        depth = 0
        for close in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[close], 0)
            if depth == 0:
                return match.end(), close, "if"
        return None
    match = ASSIGN.match(code)
    if not match and not (lhs and CONTINUATION.match(code)):
        return None
    end = code.rfind(";")
    return (match.end() if match else 0), (len(code) if end < 0 else end), \
        ("assign" if match else "continuation")


def tokens_in(masked, start, end):
    """Yields (index, token) of the binary and comparison operators."""
    index = start
    while index < end:
        two = masked[index:index + 2]
        before = masked[start:index].rstrip()
        binary = bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")
        if masked[index:index + 3] in ("<<<", ">>>", "===", "!==", "|->", "|=>"):
            index += 3
        elif two in ("->", "=>", "~&", "~|", "~^", "^~"):
            index += 2
        elif two in ("==", "!=", "<=", ">=", "&&", "||", "<<", ">>"):
            if binary:
                yield index, two
            index += 2
        elif two == "-:" and binary:
            index += 2
        else:
            if masked[index] in "<>&|^+-" and binary:
                yield index, masked[index]
            index += 1


def replace_at(code, index, token, table):
    return code[:index] + table[token] + code[index + len(token):]


def mutations(line, lhs):
    """Returns {operator: new line} for every operator that applies."""
    code = code_of(line)
    span = expression_span(code, lhs)
    if span is None:
        return {}
    start, end, kind = span
    masked = mask_of(code)
    body = code[start:end]
    pad = body[:len(body) - len(body.lstrip())]
    tokens = list(tokens_in(masked, start, end))
    top_question = [i for i in range(start, end)
                    if masked[i] == "?" and depth_at(masked, start, i) == 0]
    found = dict.fromkeys(OPERATORS)

    if kind == "if" and body.strip():
        found["inverted-condition"] = code[:start] + f"!({body.strip()})" + code[end:]
    elif kind == "assign" and body.strip() and top_question:
        condition = code[start:top_question[0]].strip()
        found["inverted-condition"] = code[:start] + pad + f"!({condition}) " + \
            code[top_question[0]:]

    compare = [(i, t) for i, t in tokens if t in SWAP_COMPARE]
    if compare:
        found["swapped-comparison"] = replace_at(code, *compare[0], SWAP_COMPARE)

    literal = LITERAL.search(masked, start, end)
    if literal and literal.group(4) is not None:
        found["off-by-one-constant"] = code[:literal.start()] + \
            str(int(literal.group(4)) + 1) + code[literal.end():]
    elif literal:
        width, base = int(literal.group(1)), {"d": 10, "h": 16, "b": 2}[literal.group(2).lower()]
        value = int(literal.group(3).replace("_", ""), base)
        value = value + 1 if value + 1 < 2 ** width else value - 1
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
        found["off-by-one-constant"] = code[:literal.start()] + \
            f"{width}'{literal.group(2)}{digits}" + code[literal.end():]

    if kind == "if":
        found["stuck-enable"] = code[:start] + "1'b0" + code[end:]
    elif kind == "assign" and ";" in code and last_word(lhs) in ENABLE_WORDS:
        found["stuck-enable"] = code[:start] + pad + "1'b0" + code[end:]

    # The last top-level term goes, or the one before a trailing operator
    cuts = [(i, t) for i, t in tokens if t in ("&&", "||", "&", "|", "^", "+", "-")
            and depth_at(masked, start, i) == 0]
    if cuts and not top_question:
        index, token = cuts[-1]
        if masked[index + len(token):end].strip():
            if masked[start:index].strip():
                found["dropped-term"] = code[:index].rstrip() + code[end:]
        elif len(cuts) > 1:
            found["dropped-term"] = code[:cuts[-2][0]].rstrip() + " " + code[index:]

    swap = [(i, t) for i, t in tokens if t in SWAP_OPERATOR]
    if swap:
        found["swapped-operator"] = replace_at(code, *swap[0], SWAP_OPERATOR)

    comment = line[len(code):]
    return {name: new + comment for name, new in found.items()
            if new is not None and new.strip() != code.strip()}


def scan(path):
    """Yields (number, line, class, mutations) of every line with an operator."""
    in_type = in_macro = 0
    lhs = ""
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        code = code_of(line)
        if in_type > 0 or re.match(r"^\s*(typedef\b|enum\b|struct\b)", code):
            in_type = max(in_type + code.count("{") - code.count("}"), 0)
            continue
        if in_macro > 0 or MACRO_START.match(code):
            in_macro = max(in_macro + code.count("(") - code.count(")"), 0)
            continue
        if not code.strip():
            continue
        statement_start = not CONTINUATION.match(code)
        match = ASSIGN.match(code)
        if statement_start:
            lhs = "if" if IF_LINE.match(code) else \
                match.group("lhs").replace("assign", "").strip() if match else ""
        skip = (SKIP_START.match(code) and not IF_LINE.match(code)) or TYPED_DECL.match(code) \
            or CASE_ITEM.match(code) or "rst_n" in code or "unused" in code \
            or (statement_start and match and CONSTANT.match(code[match.end():]))
        options = {} if skip else mutations(line, lhs)
        if options:
            control = lhs == "if" or last_word(lhs) in CONTROL_WORDS or "?" in code
            yield number, line, "control" if control else "data", options
        if code.rstrip().endswith(";"):
            lhs = ""


def shuf(items, count, label):
    """Draws count items with shuf, from a random source expanded from the seed."""
    if count <= 0 or not items:
        return []
    phrase = SEED.read_text(encoding="utf-8").strip()
    with tempfile.NamedTemporaryFile() as source:
        for counter in range(2048):
            source.write(hashlib.sha256(f"{phrase}|{label}|{counter}".encode()).digest())
        source.flush()
        return subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                              input="\n".join(items) + "\n", capture_output=True, text=True,
                              check=True).stdout.split()


# =============================================================================
# Tables
# =============================================================================

def read_units():
    units = []
    for number, line in enumerate(UNITS.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field for field in line.split("\t") if field]
        if len(fields) != 4:
            sys.exit(f"{UNITS}:{number}: expected unit, reserve, tests and files")
        files = set()
        for pattern in fields[3].split():
            files.update(path for path in ROOT.glob(pattern) if path.is_file())
        units.append({"name": fields[0], "reserve": int(fields[1]), "tests": fields[2].strip(),
                      "files": sorted(files)})
    return units


def read_table():
    """Returns the rows and the rows that left, each as a dictionary."""
    rows = []
    left = []
    for line in TABLE.read_text(encoding="utf-8").splitlines():
        if line.startswith(LEFT):
            fields = line[len(LEFT):].split("\t")
            left.append(dict(zip(COLUMNS, fields[2:]), reason=fields[0], replaced=fields[1]))
        elif line.strip() and not line.startswith("#"):
            if len(line.split("\t")) != len(COLUMNS):
                sys.exit(f"{TABLE}: row not understood: {line[:60]}")
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, left


def leave(requests):
    """Moves rows to the closing list of rows that left the table."""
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


def pools_of(unit, rows, left):
    """Candidate lines of a unit by class, without the lines of the table and
    the lines whose text a row that left holds."""
    taken = {(row["file"], row["line"]) for row in rows}
    texts = {(row["file"], row["old"]) for row in rows + left}
    pools = {"control": {}, "data": {}}
    for path in unit["files"]:
        relative = path.relative_to(ROOT).as_posix()
        for number, line, kind, options in scan(path):
            if (relative, str(number)) not in taken and (relative, line.strip()) not in texts:
                pools[kind][f"{relative}:{number}"] = (relative, str(number), line, options)
    return pools


def make_row(ident, unit, kind, line_of):
    relative, number, line, options = line_of
    operator = shuf([op for op in OPERATORS if op in options], 1, f"{ident}/operator")[0]
    print(f"  {ident} {kind:7} {operator:20} {relative}:{number}")
    return [ident, unit["name"], kind, operator, relative, number, line.strip(),
            options[operator].strip(), unit["tests"], "-"]


def main():
    parser = argparse.ArgumentParser(description="Draws mutant rows into mutants.tsv.")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--land", nargs="+", default=[], metavar="UNIT",
                        help="reserve units whose RTL has landed")
    parser.add_argument("--leave", nargs="+", default=[], metavar="ID=REASON",
                        help="rows that leave the table ('line gone' or 'build error')")
    args = parser.parse_args()

    for path in (TABLE, UNITS, SEED):
        if not path.is_file():
            sys.exit(f"{path} is missing")
    if args.leave and not args.dry_run:
        leave(args.leave)
    units = {unit["name"]: unit for unit in read_units()}
    rows, left = read_table()
    drawn_units = {row["unit"] for row in rows + left}
    landing = []
    for name, unit in units.items():
        if name in drawn_units:
            continue
        if unit["reserve"] and unit["files"] and name in args.land:
            landing.append(unit)
        else:
            print(f"{name}: not landed, {unit['reserve']} rows kept in reserve")
    next_id = 1 + max((int(row["id"][1:]) for row in rows + left), default=0)
    out_rows = []
    replaced = {}

    # Replacements of rows that left, in the same unit and class
    for row in left:
        if row["replaced"] != "-":
            continue
        unit = units[row["unit"]]
        pool = pools_of(unit, rows + [dict(zip(COLUMNS, r)) for r in out_rows], left)[row["class"]]
        keys = shuf(list(pool), 1, f"{unit['name']}/{row['class']}/{row['id']}")
        if not keys:
            print(f"{row['id']}: no {row['class']} line of {unit['name']} left to draw")
            continue
        ident = f"M{next_id:02d}"
        print(f"{unit['name']}: {ident} replaces {row['id']} ({row['reason']})")
        out_rows.append(make_row(ident, unit, row["class"], pool[keys[0]]))
        replaced[row["id"]] = ident
        next_id += 1

    # The reserve of a unit drawn for the first time, half control and half
    # data, with the extra row of an odd reserve alternating
    classes = [row["class"] for row in rows + left]
    extra_control = classes.count("control") <= classes.count("data")
    for unit in landing:
        name = unit["name"]
        count = unit["reserve"]
        pools = pools_of(unit, rows, left)
        control = min(count // 2 + (count % 2 and extra_control), len(pools["control"]))
        extra_control = extra_control != bool(count % 2)
        data = min(count - control, len(pools["data"]))
        control = min(count - data, len(pools["control"]))
        keys = [("control", key) for key in shuf(list(pools["control"]), control, f"{name}/control")]
        keys += [("data", key) for key in shuf(list(pools["data"]), data, f"{name}/data")]
        print(f"{name}: {count} rows ({control} control of {len(pools['control'])}, "
              f"{data} data of {len(pools['data'])})")
        for kind, key in keys:
            out_rows.append(make_row(f"M{next_id:02d}", unit, kind, pools[kind][key]))
            next_id += 1

    if not out_rows:
        print("nothing to draw")
        return 0
    if args.dry_run:
        for row in out_rows:
            print("\t".join(row))
        return 0

    # New rows go after the last row, ahead of the rows that left
    lines = TABLE.read_text(encoding="utf-8").splitlines()
    last = max((index for index, line in enumerate(lines)
                if line.strip() and not line.startswith("#")), default=len(lines) - 1)
    lines[last + 1:last + 1] = ["\t".join(row) for row in out_rows]
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith(LEFT) and fields[3] in replaced:
            lines[index] = "\t".join(fields[:2] + [replaced[fields[3]]] + fields[3:])
    TABLE.write_text("\n".join(lines) + "\n", encoding="utf-8")
    print(f"{len(out_rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
