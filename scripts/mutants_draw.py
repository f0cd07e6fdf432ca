#!/usr/bin/env python3
"""Draws the mutant lines of one block and adds them to its mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fault operators, in the order they are tried on a line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    ("<", "<="),
    (">", ">="),
    (">>>", ">>"),
    ("+", "-"),
    ("-", "+"),
    ("&", "|"),
    ("|", "&"),
    ("^", "|"),
    ("!", ""),
    ("~", ""),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("<<", ">>"),
    (">>", "<<"),
    ("[N]", "[N+1]"),
]

TOKEN = re.compile(
    r"""(?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d+)
      |(?P<word>[A-Za-z_$][\w$]*)
      |(?P<skip>::|\+:|-:|'\(|\+\+|--|=>|->|\#)
      |(?P<op>>>>|<<<|===|!==|==|!=|&&|\|\||<=|>=|<<|>>|~\^|\^~|~&|~\||[<>+\-&|^!~])
      |(?P<other>.)""",
    re.VERBOSE,
)

SKIP_START = re.compile(
    r"^(localparam|parameter|typedef|import|function|endfunction|task|endtask|module|endmodule|"
    r"always_ff|always_comb|always_latch|always|initial|final|end\b|else\s+begin|begin|endcase|"
    r"endgenerate|generate|assert|assume|cover|property|endproperty|sequence|bind|\$|"
    r"`|default\s*:\s*;|for\s*\(\s*(genvar|int)\b)"
)
DECLARATION = re.compile(
    r"^(automatic\s+|static\s+)?(\w+_t|logic|wire|reg|bit|int|integer|byte|shortint|longint|genvar)\b"
    r"(\s+(signed|unsigned))?\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*"
    r"(,\s*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*)*(;|,|\)\s*;)$"
)
GENERATE_IF = re.compile(r"^(end\s+else\s+)?(if|else)\b.*begin\s*:\s*\w+$")
RESET_IF = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)\s*begin$")
CONDITION = re.compile(r"^(end\s+else\s+if|else\s+if|if|(unique\s+|priority\s+)?case[zx]?|while)\s*\(")
LVALUE_NBA = re.compile(r"^\s*[\w.\[\]{}:,\s+\-*']*?(?=<=)")
CONTROL_WORDS = {
    "valid", "mark", "en", "enable", "rst", "reset", "state", "count", "counter", "cnt", "ptr",
    "pointer", "addr", "carry", "lock", "unlock", "pending", "busy", "first", "last", "commit",
    "clear", "beats", "period", "rank", "run", "tally", "slips", "errors", "pilots", "wrap",
    "select", "sel", "done", "full", "empty", "req", "ack", "ready", "dense", "irq", "pready",
    "pslverr", "primed", "push", "pop", "load", "seen", "sat", "joint", "release", "hold",
    "write", "access", "error", "legal", "aligned", "mapped", "update", "request", "take",
    "leaving", "event", "saturated", "status", "mask", "clamped", "high", "low", "preload",
}


def is_control(text):
    """True if a signal named in the text has a control word among its parts."""
    for name in re.findall(r"[A-Za-z_]\w*", text):
        if name.isupper():
            continue
        parts = name.lower().split("_")
        if any(part in CONTROL_WORDS or part.rstrip("0123456789") in CONTROL_WORDS for part in parts):
            return True
    return False


def strip_comments(text):
    """Returns each line with comments and strings blanked out."""

    def blank(match):
        return re.sub(r"[^\n]", " ", match.group())

    text = re.sub(r'/\*.*?(\*/|$(?![\s\S]))|//[^\n]*|"[^"\n]*("|$)', blank, text, flags=re.S | re.M)
    return [line.rstrip() for line in text.split("\n")]


def operators_on(code):
    """Lists (start, end, text, inside_index) for every mutable token of a code line."""
    found = []
    nba = None
    match = LVALUE_NBA.match(code)
    if match and not CONDITION.match(code.strip()) and "=" not in match.group(0).replace("<=", ""):
        nba = match.end()
    tokens = list(TOKEN.finditer(code))

    # Brackets holding a [msb:lsb] range are left alone, so that a fault never
    # changes a width or reverses a range.
    in_range = [False] * len(tokens)
    stack = []
    for position, token in enumerate(tokens):
        if token.group() == "[":
            stack.append([position, False])
        elif token.group() == "]" and stack:
            start, has_range = stack.pop()
            if has_range:
                for inner in range(start, position + 1):
                    in_range[inner] = True
        elif token.group() == ":" and stack:
            stack[-1][1] = True

    depth = 0
    for position, token in enumerate(tokens):
        kind = token.lastgroup
        text = token.group()
        if kind == "other":
            if text == "[":
                depth += 1
            elif text == "]":
                depth -= 1
            continue
        if in_range[position]:
            continue
        if kind == "number" and text in ("1'b1", "1'b0"):
            found.append((token.start(), token.end(), text, depth > 0))
        if kind == "op":
            if text == "<=" and token.start() == nba:
                continue
            found.append((token.start(), token.end(), text, depth > 0))
    for index in re.finditer(r"\[(\d+)\]", code):
        found.append((index.start(), index.end(), "[N]", False))
    found.sort()
    return found


def mutate(code, line):
    """Picks the fault for one line: the first listed operator found outside an
    index, else inside one, at its first occurrence. Returns the new line or None."""
    found = operators_on(code)
    if not found:
        return None
    for inside in (False, True):
        for old, new in OPERATORS:
            for start, end, text, in_index in found:
                if text != old or in_index != inside:
                    continue
                if old == "[N]":
                    number = re.match(r"\[(\d+)\]", code[start:end]).group(1)
                    replacement = f"[{number}+1]"
                else:
                    replacement = new
                return line[:start] + replacement + line[end:]
    return None


def candidates(units):
    """Yields one table row, without id and test, for every mutable statement line."""
    for unit, files in units.items():
        for name in files:
            path = Path(name)
            if not path.exists():
                continue
            raw = path.read_text().splitlines()
            code_lines = strip_comments(path.read_text())
            in_header = False
            in_struct = False
            in_params = False
            in_function_header = False
            in_declaration = False
            in_reset = False
            paren = 0
            statement_lvalue = None
            option = None
            for number, (line, code) in enumerate(zip(raw, code_lines), start=1):
                stripped = code.strip()
                if not stripped:
                    continue

                # Build-option branch, found by its Verible indentation
                indent = len(code) - len(code.lstrip())
                branch = re.match(r"^if\s*\(\s*(HAS_\w+)\s*\)\s*begin\s*:", stripped)
                if branch and option is None:
                    option = [branch.group(1), 1, indent]
                elif option and indent == option[2] and re.match(r"^end\s+else\s+begin\b", stripped):
                    option[1] = 0
                elif option and indent == option[2] and stripped == "end":
                    option = None

                if in_reset and stripped.startswith("end"):
                    in_reset = False

                # Module header and port list
                if re.match(r"^module\b", stripped):
                    in_header = True
                    paren = 0
                    seen_paren = False
                if in_header:
                    paren += stripped.count("(") - stripped.count(")")
                    seen_paren = seen_paren or "(" in stripped
                    if seen_paren and paren <= 0 and stripped.endswith(";"):
                        in_header = False
                    continue

                # Declarations and boilerplate
                if re.match(r"^typedef\s+(struct|union|enum)\b", stripped) and "}" not in stripped:
                    in_struct = True
                    continue
                if in_struct:
                    if stripped.startswith("}"):
                        in_struct = False
                    continue
                if re.match(r"^function\b", stripped):
                    in_function_header = not stripped.endswith(";")
                    continue
                if in_function_header:
                    in_function_header = not stripped.endswith(";")
                    continue
                if re.match(r"^\w+\s*#\s*\($", stripped):
                    in_params = True
                    continue
                if in_params:
                    if stripped.startswith(")"):
                        in_params = False
                    continue
                if re.match(r"^\)?\s*\w+\s*\($", stripped) or stripped == ");":
                    continue
                if in_declaration:
                    in_declaration = not stripped.endswith(";")
                    continue
                if re.match(r"^(localparam|parameter|assert|assume|cover|property)\b", stripped):
                    in_declaration = not stripped.endswith(";")
                    continue
                if SKIP_START.match(stripped) or DECLARATION.match(stripped):
                    continue
                if RESET_IF.match(stripped):
                    in_reset = True
                    continue
                if GENERATE_IF.match(stripped):
                    continue

                # Statement context for continuation lines
                starts = statement_lvalue is None
                if starts:
                    assign = re.match(r"^(assign\s+)?([^=<]*?)\s*(<=|=)(?!=)", stripped)
                    lvalue = assign.group(2) if assign else ""
                else:
                    lvalue = statement_lvalue
                ends = stripped.endswith(";") or stripped.endswith("begin") or stripped.endswith(":")
                statement_lvalue = None if ends else lvalue

                # Lint sinks feed nothing, so a fault there is equivalent by construction
                if re.match(r"^(assign\s+)?unused", stripped):
                    continue

                new = mutate(code, line)
                if new is None:
                    continue
                # Reset values are control state, because data flops carry no reset
                control = in_reset or bool(CONDITION.match(stripped)) or is_control(lvalue or "")
                if not starts or not lvalue:
                    control = control or is_control(stripped)
                yield {
                    "unit": unit,
                    "file": name,
                    "line": number,
                    "class": "control" if control else "datapath",
                    "build": f"{option[0]}={option[1]}" if option else "",
                    "old": line.strip(),
                    "new": new.strip(),
                }


def read_draw(path):
    """The block's draw file: seed, row counts, units with their files, tests."""
    setup = {"units": {}, "option": {}, "word": [], "file": {}, "unit_test": {}}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        key = fields[0]
        if key == "seed":
            setup["seed"] = fields[1]
        elif key == "rows":
            setup["control"], setup["datapath"], setup["minimum"] = map(int, fields[1:4])
        elif key == "unit":
            setup["units"][fields[1]] = fields[2:]
        elif key == "option":
            setup["option"][(fields[1], fields[2])] = " ".join(fields[3:])
        elif key == "word":
            setup["word"].append((fields[1], fields[2], " ".join(fields[3:])))
        elif key in ("file", "unit_test"):
            setup[key][fields[1]] = " ".join(fields[2:])
        else:
            raise ValueError(f"{path}: unknown line {line}")
    return setup


def test_for(setup, row):
    if row["build"].endswith("=0"):
        return setup["option"][(row["unit"], row["build"])]
    for name, word, test in setup["word"]:
        if row["file"] == name and word in row["old"]:
            return test
    return setup["file"].get(row["file"]) or setup["unit_test"][row["unit"]]


HEADER = """\
# Mutant table of Louth-CPR
# Every row is a deliberate test bug: a one-line fault that scripts/mutants.sh
# plants in a copy of the repository to check that the row's test can fail.
# None of these faults is ever part of the product.
# Rows are drawn by scripts/mutants_draw.py and only ever added. A row is
# removed only if its mutant does not build or its line is gone.
"""
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", default="cpr", help="block whose dv/BLOCK/mutants/draw.txt is used")
    parser.add_argument("--table", help="table to add to, dv/BLOCK/mutants/mutants.tsv by default")
    parser.add_argument("--seed", help="seed of the shuffle, the draw file's by default")
    parser.add_argument("--unit", help="add rows of this unit only")
    parser.add_argument("--control", type=int, help="control rows to add")
    parser.add_argument("--datapath", type=int, help="datapath rows to add")
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    args = parser.parse_args()

    setup = read_draw(f"dv/{args.block}/mutants/draw.txt")
    table = Path(args.table or f"dv/{args.block}/mutants/mutants.tsv")
    pool = list(candidates(setup["units"]))
    if args.list:
        for row in pool:
            print(f"{row['unit']}\t{row['file']}:{row['line']}\t{row['class']}\t{row['old']}\t{row['new']}")
        return 0

    # Keys are sorted first so that the draw depends only on the candidates
    by_key = {f"{row['file']}:{row['line']}:{row['old']}": row for row in pool}
    shuffle = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {args.seed or setup['seed']})"],
                             input="".join(key + "\n" for key in sorted(by_key)),
                             capture_output=True, text=True, check=True)
    order = [by_key[key] for key in shuffle.stdout.splitlines() if key]

    existing = []
    if table.exists():
        existing = [dict(zip(COLUMNS, line.split("\t"))) for line in table.read_text().splitlines()
                    if line and not line.startswith("#") and not line.startswith("id\t")]
    if existing and (args.control is None or args.datapath is None):
        print(f"mutants_draw: {table} exists, give --control and --datapath to add rows", file=sys.stderr)
        return 1
    want = {"control": setup["control"] if args.control is None else args.control,
            "datapath": setup["datapath"] if args.datapath is None else args.datapath}
    taken = {(row["file"], row["old"]) for row in existing}
    order = [row for row in order if (row["file"], row["old"]) not in taken]
    if args.unit:
        order = [row for row in order if row["unit"] == args.unit]

    # A first draw gives every unit its minimum, then fills both classes in
    # shuffled order. A later draw adds the requested rows to the table.
    picked = []
    if not existing and not args.unit:
        for unit in setup["units"]:
            for row in [row for row in order if row["unit"] == unit]:
                if sum(1 for p in picked if p["unit"] == unit) >= setup["minimum"]:
                    break
                if want[row["class"]] > 0:
                    picked.append(row)
                    want[row["class"]] -= 1
    for row in order:
        if row in picked or want[row["class"]] <= 0:
            continue
        picked.append(row)
        want[row["class"]] -= 1
    if any(want.values()):
        print(f"mutants_draw: too few candidates, missing {want}", file=sys.stderr)
        return 1

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    picked.sort(key=lambda r: (list(setup["units"]).index(r["unit"]), r["file"], r["line"]))
    for row in picked:
        row["id"] = f"m{next_id:02d}"
        row["test"] = test_for(setup, row)
        next_id += 1
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w") as out:
        out.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in existing + picked:
            out.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"mutants_draw: {len(picked)} rows added to {table}, {len(existing) + len(picked)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
