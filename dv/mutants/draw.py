#!/usr/bin/env python3
"""Draw one-line RTL faults for a mutation table (deliberate test bugs)."""

import argparse
import itertools
import os
import re
import subprocess
import sys

RANDOM_SOURCE = "rtl/include/mms_c99_defs.vh"
UNITS_FILE = "dv/mutants/units.tsv"
COLUMNS = "id unit kind file line operator old new test result".split()

# Tried in this order, each at its leftmost place; binary ones need an operand before them
OPERATORS = [("==", "!=", False), ("!=", "==", False), ("&&", "||", False), ("||", "&&", False),
             ("&", "|", True), ("|", "&", True), ("+", "-", True), ("-", "+", True),
             ("1'b0", "1'b1", False), ("1'b1", "1'b0", False), ("!", "", False), ("~", "", False),
             ("<", "<=", True), ("<=", "<", True), (">", ">=", True), (">=", ">", True),
             ("?", None, False), ("^", "~^", True)]

TOKEN = re.compile(r"""(?P<space>\s+) | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+(\.\d+)?)
  | (?P<ident>[A-Za-z_`$][\w$]*)
  | (?P<op>===|!==|==|!=|<=|>=|&&|\|\||<<<|>>>|<<|>>|~\^|\^~|~&|~\||\+:|-:|[-+*/%<>!~&|^?:=@#.])
  | (?P<open>[(\[{]) | (?P<close>[)\]}]) | (?P<sep>[,;]) | (?P<unknown>.)""", re.VERBOSE)
CONTROL_VECTOR = re.compile(r"(^|_)(state|class|verdict|ptr|occ)(_|$)|ram_count")
SKIPPED = re.compile(r"(localparam|parameter|integer|genvar|`include|input|output|inout|function|"
                     r"for\s*\(|case\s*\(|endcase|endfunction|endgenerate|generate|always|mms_\w+\s|\.)")


def tokenize(text, base):
    tokens = [(match.lastgroup, match.group(), base + match.start(), base + match.end())
              for match in TOKEN.finditer(text) if match.lastgroup != "space"]
    for kind, _, start, _ in tokens:
        if kind == "unknown":
            raise ValueError("cannot read %r" % text[start - base:])
    return tokens


def expression_end(tokens, start, stop_at_colon):
    """Index of the close, separator or, when asked, the ':' that ends the expression from start."""
    depth = nested = 0
    for pos in range(start, len(tokens)):
        kind, text = tokens[pos][:2]
        if kind == "close" and depth == 0 or kind == "sep" and depth == 0:
            return pos, kind
        depth += (kind == "open") - (kind == "close")
        if stop_at_colon and depth == 0 and text in "?:" and kind == "op":
            if text == ":" and nested == 0:
                return pos, ":"
            nested += 1 if text == "?" else -1
    return None, None


def swap_ternary(line, tokens, index):
    """The line with the two results of the ?: at tokens[index] swapped, if both lie on it."""
    colon, why = expression_end(tokens, index + 1, True)
    end = expression_end(tokens, colon + 1, False)[0] if why == ":" and colon > index + 1 else None
    if end is None or end == colon + 1:
        return None
    first = line[tokens[index + 1][2]:tokens[colon - 1][3]]
    second = line[tokens[colon + 1][2]:tokens[end - 1][3]]
    return line[:tokens[index + 1][2]] + second + " : " + first + line[tokens[end - 1][3]:]


def mutate(line, spans):
    """First operator that applies on the spans of the line, as (operator, new line)."""
    tokens = [token for start, end in spans for token in tokenize(line[start:end], start)]

    # Bit selects and replication counts set widths and stay as they are
    fixed, stack = set(), []
    for index, (kind, text, _, _) in enumerate(tokens):
        if "[" in stack:
            fixed.add(index)
        if kind == "open":
            stack.append(text)
        elif kind == "close" and stack:
            stack.pop()
        if text != "{":
            continue
        depth = 0
        for pos in range(index + 1, len(tokens)):
            if depth == 0 and tokens[pos][1] == "{" and pos > index + 1:
                fixed.update(range(index + 1, pos))
                break
            if depth == 0 and (tokens[pos][0] == "sep" or tokens[pos][1] == "}"):
                break
            depth += (tokens[pos][0] == "open") - (tokens[pos][0] == "close")

    for old, new, binary in OPERATORS:
        for index, (kind, text, start, end) in enumerate(tokens):
            if index in fixed or text != old or binary and not (
                    index > 0 and (tokens[index - 1][0] in ("ident", "number") or tokens[index - 1][1] in ")]}")):
                continue
            changed = swap_ternary(line, tokens, index) if new is None else line[:start] + new + line[end:]
            if changed is not None:
                name = "swap ?:" if new is None else "drop " + old if new == "" else old + " to " + new
                return name, changed
    return None


def assignment_op(text, start):
    """Position and length of the first = or <= used as an assignment."""
    depth = 0
    for pos in range(start, len(text)):
        depth += (text[pos] in "([{") - (text[pos] in ")]}")
        if depth != 0 or text[pos] != "=" or text[pos + 1:pos + 2] == "=":
            continue
        if pos > 0 and text[pos - 1] in "=!<>":
            if text[pos - 1] == "<" and (pos < 2 or text[pos - 2] != "<"):
                return pos - 1, 2
            continue
        return pos, 1
    return None


def signal_kind(crc_unit, lhs, width_of, in_function):
    """Control for a condition, a single bit, a state, a class, a verdict, a pointer or a count."""
    # In a CRC unit the next-state functions and the CRC register are data
    if crc_unit and in_function:
        return "data"
    if re.fullmatch(r"\s*[A-Za-z_]\w*\s*\[[^:\]]+\]\s*", lhs):
        return "control"
    for name in re.findall(r"[A-Za-z_]\w*", lhs):
        if (name in width_of or not name.isupper()) and (
                width_of.get(name, 0) == 1 or not crc_unit and CONTROL_VECTOR.search(name)):
            return "control"
    return "data"


def candidates(path, crc_unit):
    """Candidate lines of one file as (line number, kind, operator, old, new)."""
    lines = open(path).read().split("\n")
    codes = [line.split("//", 1)[0] for line in lines]

    # Declared width of every signal, 1 for a scalar and 0 for a vector
    width_of = {}
    for match in re.finditer(r"\b(?:input|output|inout)?\s*(?:wire|reg)\s*(?:signed\s*)?(\[[^\]]*\])?\s*([A-Za-z_]\w*)",
                             "\n".join(codes)):
        width_of.setdefault(match.group(2), 0 if match.group(1) else 1)

    found = []
    in_header = in_function = skip_statement = False
    depth = 0
    reset_depth = statement = None
    for number, (line, code) in enumerate(zip(lines, codes), start=1):
        stripped = code.strip()
        indent = len(code) - len(code.lstrip())
        words = re.findall(r"\b(begin|end)\b", stripped)
        depth_before, depth = depth, depth + words.count("begin") - words.count("end")
        in_function = (in_function or re.match(r"function\b", stripped) is not None) and \
            not re.match(r"endfunction\b", stripped)

        # Port list, then further lines of a statement
        in_header = in_header or stripped.startswith("module ")
        if in_header:
            in_header = not stripped.startswith(");")
            continue
        if not stripped:
            continue
        if skip_statement or statement is not None:
            mutant = statement is not None and reset_depth is None and mutate(line, [(indent, len(code.rstrip()))])
            if mutant:
                found.append((number, statement, mutant[0], line, mutant[1]))
            if stripped.endswith(";"):
                statement, skip_statement = None, False
            continue

        # Reset branches keep their values out of the draw
        if reset_depth is not None:
            if depth_before > reset_depth and not (
                    depth_before == reset_depth + 1 and depth <= depth_before and re.match(r"end\b", stripped)):
                continue
            reset_depth = None
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", stripped):
            reset_depth = depth_before
            continue
        if SKIPPED.match(stripped):
            skip_statement = re.match(r"(localparam|parameter)", stripped) is not None and not stripped.endswith(";")
            continue

        # Conditions with the assignment on the same line, else assignments after a case label or a declaration
        condition = re.match(r"((end\s+)?else\s+)?if\s*\(", stripped)
        if condition:
            open_pos = indent + condition.end() - 1
            levels = itertools.accumulate((char == "(") - (char == ")") for char in code[open_pos:])
            close_pos = next((open_pos + index for index, level in enumerate(levels) if level == 0), None)
            if close_pos is None:
                continue
            kind, spans = "control", [(open_pos + 1, close_pos)]
            assign = assignment_op(code, close_pos + 1)
            if assign and code[close_pos + 1:].strip().endswith(";"):
                spans.append((sum(assign), len(code.rstrip())))
        else:
            label = re.match(r"(default|[A-Za-z_]\w*|\d*'[dDhHbB][0-9a-fA-F_]+)\s*:(?!:)\s*", stripped)
            body = indent + label.end() if label and "=" in stripped[label.end():] else indent
            head = re.match(r"(assign\s+|(wire|reg)\s*(signed\s*)?(\[[^\]]*\])?\s*)", code[body:])
            start = body + (head.end() if head else 0)
            assign = assignment_op(code, start)
            if assign is None:
                continue
            kind, spans = signal_kind(crc_unit, code[start:assign[0]], width_of, in_function), [(sum(assign), len(code.rstrip()))]
            if not stripped.endswith(";"):
                statement = kind
        mutant = mutate(line, spans)
        if mutant:
            found.append((number, kind, mutant[0], line, mutant[1]))
    return found


def git(*args):
    return subprocess.run(["git"] + list(args), capture_output=True, text=True, check=True).stdout.strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="draw only from these units, separated by spaces")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--add", type=int, default=0, help="rows of each kind to append to an existing table")
    parser.add_argument("--control", type=int, help="control rows to draw, instead of --add")
    parser.add_argument("--data", type=int, help="data rows to draw, instead of --add")
    parser.add_argument("--first-id", type=int, help="id of the first new row, above any row that left the table")
    parser.add_argument("--dry-run", action="store_true", help="print the header line and rows, leave the table")
    args = parser.parse_args()
    os.chdir(git("rev-parse", "--show-toplevel"))

    # Units: name, file, CRC unit, then keyword=target rules and a last default target
    units = []
    for number, text in enumerate(open(UNITS_FILE).read().split("\n"), 1):
        fields = text.split("\t")
        if text and not text.startswith("#") and (len(fields) != 4 or fields[2] not in ("yes", "no") or not fields[3].strip()):
            sys.exit("draw: %s:%d: expected unit, file, yes or no, tests" % (UNITS_FILE, number))
        if text and not text.startswith("#") and (not args.units or fields[0] in args.units.split()):
            units.append(fields)
    if not units:
        sys.exit("draw: no unit selected")
    if git("status", "--porcelain", "--", *sorted({unit[1] for unit in units})):
        sys.exit("draw: the units' files have uncommitted changes, draw from a committed tree")

    pool = {"control": [], "data": []}
    tests = {}
    for unit, path, crc_unit, rules in units:
        *keyed, default = rules.split()
        for number, kind, operator, old, new in candidates(path, crc_unit == "yes"):
            entry = "\t".join([unit, kind, path, str(number), operator, old, new])
            pool[kind].append(entry)
            tests[entry] = next((rule.split("=")[1] for rule in keyed if rule.split("=")[0] in old.lower()), default)

    header, rows = ["# Deliberate test bugs. Each row is a one-line fault in the RTL, applied only to a",
                    "# copy of rtl/ under build/mutants by dv/mutants/run.py, never to the product."], []
    if os.path.exists(args.table):
        if not (args.add or args.control or args.data):
            sys.exit("draw: %s exists; the table is drawn once, use --add N for more rows" % args.table)
        text = open(args.table).read().split("\n")
        header = [line for line in text if line.startswith("#")]
        rows = [line.split("\t") for line in text if line and line[0] != "#" and not line.startswith("id\t")]
    count = {"control": args.add or 15, "data": args.add or 15}
    count.update({kind: value for kind, value in (("control", args.control), ("data", args.data)) if value is not None})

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

    line = ("# Drawn by dv/mutants/draw.py from commit %s, random source %s (blob %s), %d control and %d data lines" %
            (git("rev-parse", "HEAD"), RANDOM_SOURCE, git("rev-parse", "HEAD:" + RANDOM_SOURCE), count["control"],
             count["data"])) + (" of " + " ".join(sorted({unit[0] for unit in units})) if args.units else "")
    first_id = 1 + max([int(row[0]) for row in rows] or [0])
    if args.first_id is not None and args.first_id < first_id:
        sys.exit("draw: --first-id %d is not above the table's ids" % args.first_id)
    first_id = first_id if args.first_id is None else args.first_id
    new_rows = [[str(first_id + index)] + entry.split("\t") + [tests[entry], "not run"] for index, entry in enumerate(drawn)]
    if args.dry_run:
        print("\n".join([line] + ["\t".join(row) for row in new_rows]))
        return 0
    with open(args.table, "w") as handle:
        handle.write("\n".join(header + [line, "\t".join(COLUMNS)] + ["\t".join(row) for row in rows + new_rows]) + "\n")
    print("draw: %d rows in %s" % (len(rows) + len(new_rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
