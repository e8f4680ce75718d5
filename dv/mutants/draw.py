#!/usr/bin/env python3
"""Draw one-line RTL faults for a mutation table (deliberate test bugs)."""

import argparse
import os
import re
import subprocess
import sys

RANDOM_SOURCE = "rtl/include/mms_c99_defs.vh"
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "result"]

# Tried in this order, each at its leftmost place; binary ones need an operand before them
OPERATORS = [("==", "!=", False), ("!=", "==", False), ("&&", "||", False), ("||", "&&", False),
             ("&", "|", True), ("|", "&", True), ("+", "-", True), ("-", "+", True),
             ("1'b0", "1'b1", False), ("1'b1", "1'b0", False), ("!", "", False), ("~", "", False),
             ("<", "<=", True), ("<=", "<", True), (">", ">=", True), (">=", ">", True),
             ("?", None, False), ("^", "~^", True)]

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+(\.\d+)?)
  | (?P<ident>[A-Za-z_`$][\w$]*)
  | (?P<op>===|!==|==|!=|<=|>=|&&|\|\||<<<|>>>|<<|>>|~\^|\^~|~&|~\||\+:|-:|[-+*/%<>!~&|^?:=@#.])
  | (?P<open>[(\[{])
  | (?P<close>[)\]}])
  | (?P<sep>[,;])
""", re.VERBOSE)

CONTROL_VECTOR = re.compile(r"(^|_)(state|class|verdict|ptr|occ)(_|$)|ram_count")
SKIPPED = re.compile(r"(localparam|parameter|integer|genvar|`include|input|output|inout|function|"
                     r"for\s*\(|case\s*\(|endcase|endfunction|endgenerate|generate|always|"
                     r"mms_\w+\s|\.)")


def operator_name(old, new):
    return "swap ?:" if new is None else "drop " + old if new == "" else old + " to " + new


def tokenize(text, base):
    tokens, pos = [], 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            raise ValueError("cannot read %r" % text[pos:])
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), base + match.start(), base + match.end()))
        pos = match.end()
    return tokens


def expression_end(tokens, start, stop_at_colon):
    """Index of the token that ends the expression from start: a close, a separator or a ':'."""
    depth = nested = 0
    for pos in range(start, len(tokens)):
        kind, text = tokens[pos][:2]
        if kind == "open":
            depth += 1
        elif kind == "close":
            if depth == 0:
                return pos, "close"
            depth -= 1
        elif depth == 0 and kind == "sep":
            return pos, "sep"
        elif stop_at_colon and depth == 0 and text == "?":
            nested += 1
        elif stop_at_colon and depth == 0 and text == ":":
            if nested == 0:
                return pos, ":"
            nested -= 1
    return None, None


def swap_ternary(line, tokens, index):
    """Swap the two results of the ?: at tokens[index] if both lie on this line."""
    colon, why = expression_end(tokens, index + 1, True)
    if why != ":" or colon == index + 1:
        return None
    end, _ = expression_end(tokens, colon + 1, False)
    if end is None or end == colon + 1:
        return None
    first = line[tokens[index + 1][2]:tokens[colon - 1][3]]
    second = line[tokens[colon + 1][2]:tokens[end - 1][3]]
    return line[:tokens[index + 1][2]] + second + " : " + first + line[tokens[end - 1][3]:]


def constant_places(tokens):
    """Tokens of bit selects and replication counts, which set widths and stay as they are."""
    fixed, stack = set(), []
    for index, token in enumerate(tokens):
        if "[" in stack:
            fixed.add(index)
        if token[0] == "open":
            stack.append(token[1])
        elif token[0] == "close" and stack:
            stack.pop()
    for index, token in enumerate(tokens):
        if token[1] != "{":
            continue
        depth = 0
        for pos in range(index + 1, len(tokens)):
            kind, text = tokens[pos][:2]
            if depth == 0 and text == "{" and pos > index + 1:
                fixed.update(range(index + 1, pos))
                break
            if depth == 0 and (kind == "sep" or text == "}"):
                break
            depth += (kind == "open") - (kind == "close")
    return fixed


def mutate(line, spans):
    """First operator that applies on the spans of the line, as (operator, new line)."""
    tokens = [token for start, end in spans for token in tokenize(line[start:end], start)]
    fixed = constant_places(tokens)
    for old, new, binary in OPERATORS:
        for index, token in enumerate(tokens):
            if index in fixed or token[1] != old:
                continue
            if binary and not (index > 0 and (tokens[index - 1][0] in ("ident", "number")
                                              or tokens[index - 1][1] in (")", "]", "}"))):
                continue
            if new is None:
                changed = swap_ternary(line, tokens, index)
                if changed is None:
                    continue
            else:
                changed = line[:token[2]] + new + line[token[3]:]
            return operator_name(old, new), changed
    return None


def code_part(line):
    cut = line.find("//")
    return line if cut < 0 else line[:cut]


def matching_paren(text, open_pos):
    depth = 0
    for pos in range(open_pos, len(text)):
        depth += (text[pos] == "(") - (text[pos] == ")")
        if text[pos] == ")" and depth == 0:
            return pos
    return None


def assignment_op(text, start):
    """Position and length of the first = or <= used as an assignment."""
    depth = 0
    for pos in range(start, len(text)):
        char = text[pos]
        depth += (char in "([{") - (char in ")]}")
        if depth != 0 or char != "=" or text[pos + 1:pos + 2] == "=":
            continue
        if pos > 0 and text[pos - 1] in "=!<>":
            if text[pos - 1] == "<" and (pos < 2 or text[pos - 2] != "<"):
                return pos - 1, 2
            continue
        return pos, 1
    return None


def widths(text):
    """Declared width of every signal: 1 for a scalar, 0 for a vector."""
    found = {}
    for match in re.finditer(r"\b(?:input|output|inout)?\s*(?:wire|reg)\s*(?:signed\s*)?"
                             r"(\[[^\]]*\])?\s*([A-Za-z_]\w*)", text):
        found.setdefault(match.group(2), 0 if match.group(1) else 1)
    return found


def signal_kind(crc_unit, lhs, width_of, in_function):
    """Control for a condition, a single bit, a state, a class, a verdict, a pointer or a count."""
    # In a CRC unit the next-state functions and the CRC register are data
    if crc_unit and in_function:
        return "data"
    if re.fullmatch(r"\s*[A-Za-z_]\w*\s*\[[^:\]]+\]\s*", lhs):
        return "control"
    names = [name for name in re.findall(r"[A-Za-z_]\w*", lhs)
             if name in width_of or not name.isupper()]
    for name in names:
        if width_of.get(name, 0) == 1 or (not crc_unit and CONTROL_VECTOR.search(name)):
            return "control"
    return "data"


def candidates(path, crc_unit):
    """Candidate lines of one file as (line number, kind, operator, old, new)."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    width_of = widths("\n".join(code_part(line) for line in lines))
    found = []
    in_header = in_function = skip_statement = False
    depth = 0
    reset_depth = statement = None
    for number, line in enumerate(lines, start=1):
        code = code_part(line)
        stripped = code.strip()
        indent = len(code) - len(code.lstrip())
        words = re.findall(r"\b(begin|end)\b", stripped)
        depth_before = depth
        depth += words.count("begin") - words.count("end")
        if re.match(r"function\b", stripped):
            in_function = True
        elif re.match(r"endfunction\b", stripped):
            in_function = False

        # Port list
        if stripped.startswith("module "):
            in_header = True
        if in_header:
            in_header = not stripped.startswith(");")
            continue
        if not stripped:
            continue

        # Further lines of a statement
        if skip_statement or statement is not None:
            if statement is not None and reset_depth is None:
                mutant = mutate(line, [(indent, len(code.rstrip()))])
                if mutant:
                    found.append((number, statement, mutant[0], line, mutant[1]))
            if stripped.endswith(";"):
                statement, skip_statement = None, False
            continue

        # Reset branches keep their values out of the draw
        if reset_depth is not None:
            if depth_before > reset_depth and not (
                    stripped.startswith("end") and depth <= reset_depth + 1
                    and re.match(r"end\b", stripped) and depth_before - 1 <= reset_depth):
                continue
            reset_depth = None
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", stripped):
            reset_depth = depth_before
            continue

        if SKIPPED.match(stripped):
            skip_statement = (re.match(r"(localparam|parameter)", stripped) is not None
                              and not stripped.endswith(";"))
            continue

        # Conditions, with the assignment on the same line
        condition = re.match(r"((end\s+)?else\s+)?if\s*\(", stripped)
        if condition:
            open_pos = indent + condition.end() - 1
            close_pos = matching_paren(code, open_pos)
            if close_pos is None:
                continue
            spans = [(open_pos + 1, close_pos)]
            assign = assignment_op(code, close_pos + 1)
            if assign and code[close_pos + 1:].strip().endswith(";"):
                spans.append((assign[0] + assign[1], len(code.rstrip())))
            mutant = mutate(line, spans)
            if mutant:
                found.append((number, "control", mutant[0], line, mutant[1]))
            continue

        # Assignments, after a case label or a declaration
        body = indent
        label = re.match(r"(default|[A-Za-z_]\w*|\d*'[dDhHbB][0-9a-fA-F_]+)\s*:(?!:)\s*", stripped)
        if label and "=" in stripped[label.end():]:
            body = indent + label.end()
        head = re.match(r"(assign\s+|(wire|reg)\s*(signed\s*)?(\[[^\]]*\])?\s*)", code[body:])
        start = body + (head.end() if head else 0)
        assign = assignment_op(code, start)
        if assign is None:
            continue
        kind = signal_kind(crc_unit, code[start:assign[0]], width_of, in_function)
        mutant = mutate(line, [(assign[0] + assign[1], len(code.rstrip()))])
        if mutant:
            found.append((number, kind, mutant[0], line, mutant[1]))
        if not stripped.endswith(";"):
            statement = kind
    return found


def test_for(rules, line):
    """The first keyword=target whose keyword is in the line, else the last target."""
    *keyed, default = rules.split()
    for rule in keyed:
        keyword, target = rule.split("=")
        if keyword in line.lower():
            return target
    return default


def read_units(path):
    units = []
    with open(path) as handle:
        for number, text in enumerate(handle.read().split("\n"), 1):
            if text and not text.startswith("#"):
                fields = text.split("\t")
                if len(fields) != 4 or fields[2] not in ("yes", "no") or not fields[3].strip():
                    sys.exit("draw: %s:%d: expected unit, file, yes or no, tests" % (path, number))
                units.append((fields[0], fields[1], fields[2] == "yes", fields[3]))
    return units


def git(*args):
    return subprocess.run(["git"] + list(args), capture_output=True, text=True,
                          check=True).stdout.strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units-file", default="dv/mutants/units.tsv",
                        help="units with their files, CRC flag and tests")
    parser.add_argument("--units", default="", help="draw only from these units, separated by spaces")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--add", type=int, default=0,
                        help="append this many more rows of each kind to an existing table")
    parser.add_argument("--control", type=int, help="control rows to draw, instead of --add")
    parser.add_argument("--data", type=int, help="data rows to draw, instead of --add")
    parser.add_argument("--first-id", type=int,
                        help="id of the first new row, above any row that left the table")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    parser.add_argument("--dry-run", action="store_true",
                        help="print the header line and rows and leave the table as it is")
    args = parser.parse_args()
    units_file = os.path.abspath(args.units_file)
    os.chdir(git("rev-parse", "--show-toplevel"))
    units = [unit for unit in read_units(units_file)
             if not args.units or unit[0] in args.units.split()]
    if not units:
        sys.exit("draw: no unit selected")

    pool = {"control": [], "data": []}
    tests = {}
    for unit, path, crc_unit, rules in units:
        for number, kind, operator, old, new in candidates(path, crc_unit):
            entry = "\t".join([unit, kind, path, str(number), operator, old, new])
            pool[kind].append(entry)
            tests[entry] = test_for(rules, old)
    if args.list:
        print("\n".join(pool["control"] + pool["data"]))
        print("candidates: %d control, %d data" % (len(pool["control"]), len(pool["data"])),
              file=sys.stderr)
        return 0

    if git("status", "--porcelain", "--", *sorted({unit[1] for unit in units})):
        sys.exit("draw: the units' files have uncommitted changes, draw from a committed tree")
    header, rows = [], []
    if os.path.exists(args.table):
        if not (args.add or args.control or args.data):
            sys.exit("draw: %s exists; the table is drawn once, use --add N for more rows" %
                     args.table)
        with open(args.table) as handle:
            for text in handle.read().split("\n"):
                if text.startswith("#"):
                    header.append(text)
                elif text and not text.startswith("id\t"):
                    rows.append(text.split("\t"))
    else:
        header = ["# Deliberate test bugs. Each row is a one-line fault in the RTL, applied only to a",
                  "# copy of rtl/ under build/mutants by dv/mutants/run.py, never to the product."]
    count = {kind: args.add or 15 for kind in pool}
    count.update({kind: value for kind, value in (("control", args.control), ("data", args.data))
                  if value is not None})

    # shuf, with a committed file as its random source, picks the lines of each kind
    taken = {(row[3], row[4]) for row in rows}
    drawn = []
    for kind in ("control", "data"):
        free = [entry for entry in pool[kind] if tuple(entry.split("\t")[2:4]) not in taken]
        if count[kind] > len(free):
            sys.exit("draw: %d %s rows asked for, %d candidates free" % (count[kind], kind, len(free)))
        if count[kind]:
            drawn += subprocess.run(["shuf", "-n", str(count[kind]), "--random-source=" + RANDOM_SOURCE],
                                    input="\n".join(free) + "\n", capture_output=True, text=True,
                                    check=True).stdout.split("\n")[:-1]

    line = ("# Drawn by dv/mutants/draw.py from commit %s, random source %s (blob %s), "
            "%d control and %d data lines" % (git("rev-parse", "HEAD"), RANDOM_SOURCE,
                                              git("rev-parse", "HEAD:" + RANDOM_SOURCE),
                                              count["control"], count["data"]))
    if args.units:
        line += " of " + " ".join(sorted({unit[0] for unit in units}))
    next_id = 1 + max([int(row[0]) for row in rows] or [0])
    if args.first_id is not None:
        if args.first_id < next_id:
            sys.exit("draw: --first-id %d is not above the table's ids" % args.first_id)
        next_id = args.first_id
    new_rows = [[str(next_id + index)] + entry.split("\t") + [tests[entry], "not run"]
                for index, entry in enumerate(drawn)]
    text = "\n".join(header + [line, "\t".join(COLUMNS)] + ["\t".join(row) for row in rows + new_rows])
    if args.dry_run:
        print("\n".join([line] + ["\t".join(row) for row in new_rows]))
        return 0
    with open(args.table, "w") as handle:
        handle.write(text + "\n")
    print("draw: %d rows in %s" % (len(rows) + len(new_rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
