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
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ROOT / "dv/mutants/units.tsv"
SEED = ROOT / "dv/mutants/seed.txt"

COLUMNS = ("id", "unit", "class", "operator", "file", "line", "old", "new", "test", "waiver")
LEFT = "# left\t"
OPERATORS = ("inverted-condition", "swapped-comparison", "off-by-one-constant",
             "stuck-enable", "dropped-term", "swapped-operator")

# =============================================================================
# Line filter
# =============================================================================

SKIP_WORDS = """import module endmodule package endpackage input output inout logic wire reg
    bit byte int integer typedef localparam parameter genvar function endfunction task endtask
    struct enum begin end endcase endgenerate generate default initial final for unique priority
    case casez return assert assume cover property endproperty sequence endsequence""".split()
SKIP_START = re.compile(r"^\s*(`|always|[}).]|(" + "|".join(SKIP_WORDS) + r")\b)")
TYPED_DECL = re.compile(r"^\s*\w+_[te]\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*[;,=]")
CASE_ITEM = re.compile(r"^\s*[\w:'\s,]+:\s*(begin)?\s*$")
ASSIGN = re.compile(
    r"^(?P<lhs>\s*(assign\s+)?(\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*))"
    r"\s*(?P<op><=|=)(?!=)")
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CONSTANT = re.compile(r"^\s*(\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|[A-Z]\w*)\s*;?\s*$")
CONTINUATION = re.compile(r"^\s*(&&|\|\||&|\||\^|\+|-|\?|:|\()")
LITERAL = re.compile(r"(?<![\w'$])(?:(\d+)'([dDhHbB])([0-9a-fA-F_]+)|(\d+)(?![\w']))")

# Operators that are skipped whole come ahead of the ones that count
TOKEN = re.compile(r"<<<|>>>|===|!==|\|->|\|=>|->|=>|~&|~\||~\^|\^~|-:"
                   r"|(==|!=|<=|>=|&&|\|\||<<|>>|[<>&|^+-])|.")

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
TERMS = ("&&", "||", "&", "|", "^", "+", "-")


def last_word(lhs):
    name = re.sub(r"\[[^\]]*\]", "", lhs).split(".")[-1].strip()
    return re.sub(r"_(q|d|o|i|n|ni|no)$", "", name).split("_")[-1]


def mask_of(text):
    """Blanks bit selects, strings and cast widths."""
    out = list(text)
    depth = 0
    quoted = False
    for index, char in enumerate(text):
        if quoted or char == '"':
            quoted = quoted != (char == '"')
            out[index] = " "
        elif char in "[]":
            depth += 1 if char == "[" else -1
        elif depth > 0:
            out[index] = " "

    # Cast widths, such as "(Width + 1)'(value)"
    text = "".join(out)
    for match in re.finditer(r"\)'\(", text):
        level = 0
        for index in range(match.start(), -1, -1):
            level += {")": 1, "(": -1}.get(text[index], 0)
            if level == 0:
                out[index:match.start() + 1] = " " * (match.start() + 1 - index)
                break
    return "".join(out)


def depth_at(masked, start, index):
    return sum({"(": 1, "{": 1, ")": -1, "}": -1}.get(char, 0) for char in masked[start:index])


# =============================================================================
# Operators
# =============================================================================

def mutations(line, lhs):
    """Returns {operator: new line} for every operator that applies."""
    code = line.split("//", 1)[0].rstrip()
    condition = IF_LINE.match(code)
    assign = ASSIGN.match(code)

    # The expression that the operators change
    if condition:
        kind = "if"
        start = condition.end()
        depth = 0
        for end in range(start - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[end], 0)
            if depth == 0:
                break
        else:
            return {}
    elif assign or (lhs and CONTINUATION.match(code)):
        kind = "assign" if assign else "continuation"
        start = assign.end() if assign else 0
        end = code.rfind(";") if ";" in code else len(code)
    else:
        return {}

    masked = mask_of(code)
    body = code[start:end]
    pad = body[:len(body) - len(body.lstrip())]
    tokens = []
    for token in TOKEN.finditer(masked, start, end):
        before = masked[start:token.start()].rstrip()
        if token.group(1) and before and (before[-1].isalnum() or before[-1] in "_)]}'"):
            tokens.append((token.start(), token.group(1)))
    question = [i for i in range(start, end)
                if masked[i] == "?" and depth_at(masked, start, i) == 0]
    found = {}

    if kind == "if" and body.strip():
        found["inverted-condition"] = code[:start] + f"!({body.strip()})" + code[end:]
    elif kind == "assign" and body.strip() and question:
        found["inverted-condition"] = code[:start] + pad + \
            f"!({code[start:question[0]].strip()}) " + code[question[0]:]

    # A sized constant that would overflow its width goes down by one instead
    literal = LITERAL.search(masked, start, end)
    if literal and literal.group(4) is not None:
        constant = str(int(literal.group(4)) + 1)
    elif literal:
        width = int(literal.group(1))
        radix = literal.group(2).lower()
        value = int(literal.group(3).replace("_", ""), {"d": 10, "h": 16, "b": 2}[radix])
        value = value + 1 if value + 1 < 2 ** width else value - 1
        digits = format(value, {"d": "d", "h": "x", "b": "b"}[radix])
        constant = f"{width}'{literal.group(2)}{digits}"
    if literal:
        found["off-by-one-constant"] = code[:literal.start()] + constant + code[literal.end():]

    if kind == "if":
        found["stuck-enable"] = code[:start] + "1'b0" + code[end:]
    elif kind == "assign" and ";" in code and last_word(lhs) in ENABLE_WORDS:
        found["stuck-enable"] = code[:start] + pad + "1'b0" + code[end:]

    # The last top-level term goes, or the one before a trailing operator
    cuts = [(i, t) for i, t in tokens if t in TERMS and depth_at(masked, start, i) == 0]
    if cuts and not question:
        index, token = cuts[-1]
        if masked[index + len(token):end].strip():
            if masked[start:index].strip():
                found["dropped-term"] = code[:index].rstrip() + code[end:]
        elif len(cuts) > 1:
            found["dropped-term"] = code[:cuts[-2][0]].rstrip() + " " + code[index:]

    # The first comparison, or the first operator, swaps
    for name, table in (("swapped-comparison", SWAP_COMPARE), ("swapped-operator", SWAP_OPERATOR)):
        swaps = [(i, t) for i, t in tokens if t in table]
        if swaps:
            index, token = swaps[0]
            found[name] = code[:index] + table[token] + code[index + len(token):]

    comment = line[len(code):]
    return {name: found[name] + comment for name in OPERATORS
            if name in found and found[name].strip() != code.strip()}


def scan(path):
    """Yields (number, line, class, mutations) of every line with an operator."""
    in_type = in_macro = 0
    lhs = ""
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        code = line.split("//", 1)[0].rstrip()
        if in_type > 0 or re.match(r"^\s*(typedef\b|enum\b|struct\b)", code):
            in_type = max(in_type + code.count("{") - code.count("}"), 0)
            continue
        if in_macro > 0 or re.match(r"^\s*`MPSN_", code):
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
        if code.endswith(";"):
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
    units = {}
    for number, line in enumerate(UNITS.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field for field in line.split("\t") if field]
        if len(fields) != 4:
            sys.exit(f"{UNITS}:{number}: expected unit, reserve, tests and files")
        files = {path for pattern in fields[3].split() for path in ROOT.glob(pattern)
                 if path.is_file()}
        units[fields[0]] = {"name": fields[0], "reserve": int(fields[1]),
                            "tests": fields[2].strip(), "files": sorted(files)}
    return units


def read_table():
    rows = []
    left = []
    for line in TABLE.read_text(encoding="utf-8").splitlines():
        fields = line.split("\t")
        if line.startswith(LEFT):
            left.append(dict(zip(COLUMNS, fields[3:]), reason=fields[1], replaced=fields[2]))
        elif line.strip() and not line.startswith("#"):
            if len(fields) != len(COLUMNS):
                sys.exit(f"{TABLE}: row not understood: {line[:60]}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows, left


def leave(requests):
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
    TABLE.write_text("\n".join(kept + gone) + "\n", encoding="utf-8")


def pools_of(unit, rows, left):
    """Candidate lines of a unit by class, less the lines of the table and the
    lines whose text a row that left holds."""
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
    return dict(zip(COLUMNS, (ident, unit["name"], kind, operator, relative, number,
                              line.strip(), options[operator].strip(), unit["tests"], "-")))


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
    units = read_units()
    rows, left = read_table()
    drawn = {row["unit"] for row in rows + left}
    landing = [unit for name, unit in units.items() if name not in drawn
               and unit["reserve"] and unit["files"] and name in args.land]
    for name, unit in units.items():
        if name not in drawn and unit not in landing:
            print(f"{name}: not landed, {unit['reserve']} rows kept in reserve")
    next_id = 1 + max((int(row["id"][1:]) for row in rows + left), default=0)
    added = []
    replaced = {}

    # Replacements of rows that left, in the same unit and class
    for row in left:
        if row["replaced"] != "-":
            continue
        unit = units[row["unit"]]
        pool = pools_of(unit, rows + added, left)[row["class"]]
        keys = shuf(list(pool), 1, f"{unit['name']}/{row['class']}/{row['id']}")
        if not keys:
            print(f"{row['id']}: no {row['class']} line of {unit['name']} left to draw")
            continue
        ident = f"M{next_id:02d}"
        print(f"{unit['name']}: {ident} replaces {row['id']} ({row['reason']})")
        added.append(make_row(ident, unit, row["class"], pool[keys[0]]))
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
            added.append(make_row(f"M{next_id:02d}", unit, kind, pools[kind][key]))
            next_id += 1

    if not added:
        print("nothing to draw")
        return 0
    if args.dry_run:
        for row in added:
            print("\t".join(row.values()))
        return 0

    # New rows go after the last row, ahead of the rows that left
    lines = TABLE.read_text(encoding="utf-8").splitlines()
    last = max((index for index, line in enumerate(lines)
                if line.strip() and not line.startswith("#")), default=len(lines) - 1)
    lines[last + 1:last + 1] = ["\t".join(row.values()) for row in added]
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith(LEFT) and fields[3] in replaced:
            lines[index] = "\t".join(fields[:2] + [replaced[fields[3]]] + fields[3:])
    TABLE.write_text("\n".join(lines) + "\n", encoding="utf-8")
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
