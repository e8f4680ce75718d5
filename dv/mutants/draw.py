#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation table (deliberate test bugs)."""

import argparse
import os
import re
import subprocess
import sys

UNITS = [
    ("mms_rxin", "rtl/mms_rxin.v"),
    ("mms_smd", "rtl/mms_smd.v"),
    ("mms_crc", "rtl/mms_crc.v"),
    ("mms_asm", "rtl/mms_asm.v"),
    ("mms_asm", "rtl/mms_asm_pack.v"),
    ("mms_exp", "rtl/mms_exp.v"),
    ("mms_obuf", "rtl/mms_obuf.v"),
    ("mms_regs", "rtl/mms_regs.v"),
]

TABLE = "dv/mutants/mutants.tsv"
RANDOM_SOURCE = "rtl/include/mms_c99_defs.vh"
DRAW_PER_CLASS = 15
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "result"]

# Operators in the order they are tried. Each line takes the first one that
# applies, at its leftmost place in the part of the line that may change.
OPERATORS = [
    "== to !=",
    "!= to ==",
    "&& to ||",
    "|| to &&",
    "& to |",
    "| to &",
    "+ to -",
    "- to +",
    "1'b0 to 1'b1",
    "1'b1 to 1'b0",
    "drop !",
    "drop ~",
    "< to <=",
    "<= to <",
    "> to >=",
    ">= to >",
    "swap ?:",
    "^ to ~^",
]

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+(\.\d+)?)
  | (?P<ident>[A-Za-z_`$][\w$]*)
  | (?P<op>===|!==|==|!=|<=|>=|&&|\|\||<<<|>>>|<<|>>|~\^|\^~|~&|~\||\+:|-:|[-+*/%<>!~&|^?:=@#.])
  | (?P<open>[(\[{])
  | (?P<close>[)\]}])
  | (?P<sep>[,;])
""", re.VERBOSE)


def tokenize(text, base):
    tokens = []
    pos = 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            raise ValueError("cannot read %r" % text[pos:])
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), base + match.start(), base + match.end()))
        pos = match.end()
    return tokens


def is_operand_end(token):
    return token is not None and (token[0] in ("ident", "number") or token[1] in (")", "]", "}"))


def replace(line, token, new_text):
    return line[:token[2]] + new_text + line[token[3]:]


def swap_ternary(line, tokens, index):
    """Swap the two results of the ?: at tokens[index] if both lie on this line."""
    depth = 0
    nested = 0
    colon = None
    for pos in range(index + 1, len(tokens)):
        kind, text = tokens[pos][0], tokens[pos][1]
        if kind == "open":
            depth += 1
        elif kind == "close":
            if depth == 0:
                return None
            depth -= 1
        elif depth == 0 and text == "?":
            nested += 1
        elif depth == 0 and text == ":":
            if nested == 0:
                colon = pos
                break
            nested -= 1
        elif depth == 0 and kind == "sep":
            return None
    if colon is None or colon == index + 1:
        return None
    depth = 0
    end = None
    for pos in range(colon + 1, len(tokens)):
        kind, text = tokens[pos][0], tokens[pos][1]
        if kind == "open":
            depth += 1
        elif kind == "close":
            if depth == 0:
                end = pos
                break
            depth -= 1
        elif depth == 0 and kind == "sep":
            end = pos
            break
    if end is None or end == colon + 1:
        return None
    first = line[tokens[index + 1][2]:tokens[colon - 1][3]]
    second = line[tokens[colon + 1][2]:tokens[end - 1][3]]
    return (line[:tokens[index + 1][2]] + second + " : " + first + line[tokens[end - 1][3]:])


def constant_places(tokens):
    """Tokens of bit selects and replication counts, which set widths and stay as they are."""
    fixed = set()
    stack = []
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
            kind, text = tokens[pos][0], tokens[pos][1]
            if depth == 0 and text == "{" and pos > index + 1:
                fixed.update(range(index + 1, pos))
                break
            if depth == 0 and (kind == "sep" or text == "}"):
                break
            if kind == "open":
                depth += 1
            elif kind == "close":
                depth -= 1
    return fixed


def mutate(line, spans):
    """First applicable operator on the spans of the line, as (operator, new line)."""
    tokens = []
    for start, end in spans:
        tokens.extend(tokenize(line[start:end], start))
    fixed = constant_places(tokens)
    for operator in OPERATORS:
        for index, token in enumerate(tokens):
            kind, text = token[0], token[1]
            if index in fixed:
                continue
            before = tokens[index - 1] if index > 0 else None
            binary = is_operand_end(before)
            if operator == "== to !=" and text == "==":
                return operator, replace(line, token, "!=")
            if operator == "!= to ==" and text == "!=":
                return operator, replace(line, token, "==")
            if operator == "&& to ||" and text == "&&":
                return operator, replace(line, token, "||")
            if operator == "|| to &&" and text == "||":
                return operator, replace(line, token, "&&")
            if operator == "& to |" and text == "&" and binary:
                return operator, replace(line, token, "|")
            if operator == "| to &" and text == "|" and binary:
                return operator, replace(line, token, "&")
            if operator == "+ to -" and text == "+" and binary:
                return operator, replace(line, token, "-")
            if operator == "- to +" and text == "-" and binary:
                return operator, replace(line, token, "+")
            if operator == "1'b0 to 1'b1" and text == "1'b0":
                return operator, replace(line, token, "1'b1")
            if operator == "1'b1 to 1'b0" and text == "1'b1":
                return operator, replace(line, token, "1'b0")
            if operator == "drop !" and text == "!":
                return operator, line[:token[2]] + line[token[3]:]
            if operator == "drop ~" and text == "~":
                return operator, line[:token[2]] + line[token[3]:]
            if operator == "< to <=" and text == "<" and binary:
                return operator, replace(line, token, "<=")
            if operator == "<= to <" and text == "<=" and binary:
                return operator, replace(line, token, "<")
            if operator == "> to >=" and text == ">" and binary:
                return operator, replace(line, token, ">=")
            if operator == ">= to >" and text == ">=" and binary:
                return operator, replace(line, token, ">")
            if operator == "swap ?:" and text == "?":
                new_line = swap_ternary(line, tokens, index)
                if new_line is not None:
                    return operator, new_line
            if operator == "^ to ~^" and text == "^" and binary:
                return operator, replace(line, token, "~^")
    return None


def code_part(line):
    cut = line.find("//")
    return line if cut < 0 else line[:cut]


def matching_paren(text, open_pos):
    depth = 0
    for pos in range(open_pos, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos
    return None


def assignment_op(text, start):
    """Position and length of the first = or <= used as an assignment."""
    depth = 0
    pos = start
    while pos < len(text):
        char = text[pos]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and text[pos + 1:pos + 2] != "=":
            if pos > 0 and text[pos - 1] in "=!<>":
                if text[pos - 1] == "<" and (pos < 2 or text[pos - 2] != "<"):
                    return pos - 1, 2
                pos += 1
                continue
            return pos, 1
        pos += 1
    return None


def widths(text):
    """Declared width of every signal: 1 for a scalar, 0 for a vector."""
    found = {}
    declaration = re.compile(
        r"\b(?:input|output|inout)?\s*(?:wire|reg)\s*(?:signed\s*)?(\[[^\]]*\])?\s*([A-Za-z_]\w*)")
    for match in declaration.finditer(text):
        found.setdefault(match.group(2), 0 if match.group(1) else 1)
    return found


CONTROL_VECTOR = re.compile(r"(^|_)(state|class|verdict|ptr|occ)(_|$)|ram_count")


def signal_kind(unit, lhs, width_of, in_function):
    # The CRC functions build the next-state matrices, which are data
    if unit == "mms_crc" and in_function:
        return "data"
    # One bit of a vector, as in fcs_hit[2] or status[ST_GOOD]
    if re.fullmatch(r"\s*[A-Za-z_]\w*\s*\[[^:\]]+\]\s*", lhs):
        return "control"
    names = re.findall(r"[A-Za-z_]\w*", lhs)
    names = [name for name in names if name in width_of or not name.isupper()]
    if not names:
        return "data"
    for name in names:
        if width_of.get(name, 0) == 1:
            return "control"
        # In the CRC unit a state is the CRC register, which is data
        if unit != "mms_crc" and CONTROL_VECTOR.search(name):
            return "control"
    return "data"


def candidates(unit, path):
    """Candidate lines of one file as (line number, kind, operator, old, new)."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    width_of = widths("\n".join(code_part(line) for line in lines))
    found = []
    in_header = False
    in_function = False
    depth = 0
    reset_depth = None
    statement = None
    skip_statement = False
    for number, line in enumerate(lines, start=1):
        code = code_part(line)
        stripped = code.strip()
        words = re.findall(r"\b(begin|end)\b", stripped)
        depth_before = depth
        depth += words.count("begin") - words.count("end")

        if re.match(r"function\b", stripped):
            in_function = True
        elif re.match(r"endfunction\b", stripped):
            in_function = False

        if stripped.startswith("module "):
            in_header = True
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue
        if not stripped:
            continue

        if skip_statement or statement is not None:
            if statement is not None and reset_depth is None:
                spans = [(len(code) - len(code.lstrip()), len(code.rstrip()))]
                mutant = mutate(line, spans)
                if mutant:
                    found.append((number, statement, mutant[0], line, mutant[1]))
            if stripped.endswith(";"):
                statement = None
                skip_statement = False
            continue

        # Reset branches keep their values out of the draw
        if reset_depth is not None:
            if depth_before > reset_depth and not (stripped.startswith("end") and depth <= reset_depth + 1
                                                   and re.match(r"end\b", stripped)
                                                   and depth_before - 1 <= reset_depth):
                continue
            reset_depth = None
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", stripped):
            reset_depth = depth_before
            continue

        if re.match(r"(localparam|parameter|integer|genvar|`include|input|output|inout|function|"
                    r"for\s*\(|case\s*\(|endcase|endfunction|endgenerate|generate|always|"
                    r"mms_\w+\s|\.)", stripped):
            if re.match(r"(localparam|parameter)", stripped) and not stripped.endswith(";"):
                skip_statement = True
            continue

        indent = len(code) - len(code.lstrip())
        condition = re.match(r"((end\s+)?else\s+)?if\s*\(", stripped)
        if condition:
            open_pos = indent + condition.end() - 1
            close_pos = matching_paren(code, open_pos)
            if close_pos is None:
                continue
            spans = [(open_pos + 1, close_pos)]
            rest = code[close_pos + 1:]
            assign = assignment_op(code, close_pos + 1)
            if assign and rest.strip().endswith(";"):
                spans.append((assign[0] + assign[1], len(code.rstrip())))
            mutant = mutate(line, spans)
            if mutant:
                found.append((number, "control", mutant[0], line, mutant[1]))
            continue

        body = indent
        label = re.match(r"(default|[A-Za-z_]\w*|\d*'[dDhHbB][0-9a-fA-F_]+)\s*:(?!:)\s*", stripped)
        if label and "=" in stripped[label.end():]:
            body = indent + label.end()
        head = re.match(r"(assign\s+|(wire|reg)\s*(signed\s*)?(\[[^\]]*\])?\s*)", code[body:])
        start = body + (head.end() if head else 0)
        assign = assignment_op(code, start)
        if assign is None:
            continue
        lhs = code[start:assign[0]]
        kind = signal_kind(unit, lhs, width_of, in_function)
        spans = [(assign[0] + assign[1], len(code.rstrip()))]
        mutant = mutate(line, spans)
        if mutant:
            found.append((number, kind, mutant[0], line, mutant[1]))
        if not stripped.endswith(";"):
            statement = kind
    return found


def test_for(unit, path, line):
    """The most specific test target for a line of a unit."""
    text = line.lower()
    if unit == "mms_crc":
        return "test-crc"
    if unit == "mms_asm":
        return "test-asm"
    if unit == "mms_rxin":
        if "fault" in text:
            return "test-top-registers"
        if "sof_time" in text:
            return "test-top-smoke"
        return "test-top-line-errors"
    if unit == "mms_smd":
        if "verify" in text or "respond" in text or "vr_" in text:
            return "test-top-verify"
        if "one_hot" in text or "frame" in text or "frag" in text:
            return "test-top-preemption"
        return "test-top-frame-errors"
    if unit == "mms_exp":
        if "ts_" in text or "time" in text or "offset" in text:
            return "test-top-smoke"
        return "test-top-frame-errors"
    if unit == "mms_obuf":
        return "test-top-buffer-full"
    if unit == "mms_regs":
        if "cnt" in text or "count" in text or "inc" in text:
            return "test-top-counter-events"
        return "test-top-registers"
    raise ValueError(unit)


def shuffle(lines, count):
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + RANDOM_SOURCE],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def git(*args):
    return subprocess.run(["git"] + list(args), capture_output=True, text=True,
                          check=True).stdout.strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    parser.add_argument("--add", type=int, default=0,
                        help="append this many more rows of each kind to an existing table")
    parser.add_argument("--units", default="", help="draw only from these units, separated by spaces")
    parser.add_argument("--control", type=int, help="control rows to draw, instead of --add")
    parser.add_argument("--data", type=int, help="data rows to draw, instead of --add")
    args = parser.parse_args()
    os.chdir(git("rev-parse", "--show-toplevel"))
    units = [(unit, path) for unit, path in UNITS if not args.units or unit in args.units.split()]
    if not units:
        sys.exit("draw: no unit selected")

    pool = {"control": [], "data": []}
    for unit, path in units:
        for number, kind, operator, old, new in candidates(unit, path):
            pool[kind].append("\t".join([unit, kind, path, str(number), operator, old, new]))
    if args.list:
        for kind in ("control", "data"):
            for entry in pool[kind]:
                print(entry)
        print("candidates: %d control, %d data" % (len(pool["control"]), len(pool["data"])),
              file=sys.stderr)
        return 0

    files = sorted({path for _, path in units})
    if git("status", "--porcelain", "--", *files) != "":
        sys.exit("draw: the units' files have uncommitted changes, draw from a committed tree")

    rows = []
    header = []
    if os.path.exists(TABLE):
        if not (args.add or args.control or args.data):
            sys.exit("draw: %s exists; the table is drawn once, use --add N for more rows" % TABLE)
        with open(TABLE) as handle:
            for text in handle.read().split("\n"):
                if text.startswith("#"):
                    header.append(text)
                elif text and not text.startswith("id\t"):
                    rows.append(text.split("\t"))
    count = {"control": args.control, "data": args.data}
    for kind in count:
        if count[kind] is None:
            count[kind] = args.add or DRAW_PER_CLASS
    taken = {(row[3], row[4]) for row in rows}

    commit = git("rev-parse", "HEAD")
    source = git("rev-parse", "HEAD:" + RANDOM_SOURCE)
    drawn = []
    for kind in ("control", "data"):
        free = [entry for entry in pool[kind] if tuple(entry.split("\t")[2:4]) not in taken]
        if count[kind] > len(free):
            sys.exit("draw: %d %s rows asked for, %d candidates free" % (count[kind], kind, len(free)))
        if count[kind]:
            drawn.extend(shuffle(free, count[kind]))

    if not header:
        header = [
            "# Deliberate test bugs. Each row is a one-line fault in the RTL, applied only to a",
            "# copy of rtl/ under build/mutants by dv/mutants/run.py, never to the product.",
        ]
    header.append("# Drawn by dv/mutants/draw.py from commit %s, random source %s (blob %s), "
                  "%d control and %d data lines" % (commit, RANDOM_SOURCE, source,
                                                    count["control"], count["data"]) +
                  (" of %s" % " ".join(sorted({unit for unit, _ in units})) if args.units else ""))
    next_id = 1 + max([int(row[0]) for row in rows] or [0])
    for entry in drawn:
        unit, kind, path, number, operator, old, new = entry.split("\t")
        rows.append([str(next_id), unit, kind, path, number, operator, old, new,
                     test_for(unit, path, old), "not run"])
        next_id += 1

    with open(TABLE, "w") as handle:
        for text in header:
            handle.write(text + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print("draw: %d rows in %s" % (len(rows), TABLE))
    return 0


if __name__ == "__main__":
    sys.exit(main())
