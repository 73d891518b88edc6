#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation table."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
OPERATORS = ["swap comparison", "swap logic", "drop term", "off by one",
             "invert condition", "stuck value"]
HEADER = """\
# Mutation table. Every row is a deliberate test bug: a one-line fault that
# dv/mutants/run.py applies to a copy of the repository, never to the product,
# and that the named test must catch. The test runs on one simulator, the one
# that tools/sim.cfg marks for mutants, and stops at its first failing seed.
#
# Rows are drawn by dv/mutants/draw.py with shuf from a fixed seed, and later
# draws only add rows. A row leaves the table only if it does not build or its
# line is gone, and a "# removed" line below keeps its id. A build error or a
# wall-clock time-out is no kill, and the testbench's cycle watchdog is one.
#
# Columns: id, unit, file, line (1-based, at the time of the draw), kind,
# operator, old text, new text, test, status. A line is control when it holds
# an if condition or sets a valid, ready, state, counter, pointer, address,
# flag, mode or enable signal, and data otherwise. The operators are swap
# comparison, swap logic, drop term, off by one, invert condition and stuck
# value. Status is "active", "waived: REASON" for a survivor that is
# equivalent to the original, at most two in the table, or "proved: PROOF"
# for a survivor that the named proof of dv/mutants/equiv/proofs.cfg shows
# equivalent to the original. Such a row is proved again on every run, on a
# copy that holds its fault, and counts only when the proof passes.
"""

# Line classification
CONTROL_NAME = re.compile(
    r"valid|ready|state|cnt|count|pend|busy|full|empty|last|sof|eof|first|start|"
    r"done|enable|(^|_)en(_|$)|req|ack|grant|level|ptr|addr|sel|phase|mode|flag|"
    r"gap|beat|row|bank|frame|switch|accept|(^|_)ok(_|$)|wait|stall|flush|broken|"
    r"expect|idx|index|pos|epoch|drain|fill|(^|_)we(_|$)|read|write|push|pop|"
    r"armed|active|running|kill|take|emit|excise|event|sat_|_sat|err|fault",
    re.IGNORECASE)
DECLARATION = re.compile(
    r"^(?:import|export|localparam|parameter|typedef|logic|wire|reg|bit|int|integer|"
    r"genvar|input|output|inout|module|endmodule|package|endpackage|function|"
    r"endfunction|task|endtask|generate|endgenerate|always|always_ff|always_comb|"
    r"always_latch|initial|final|for|foreach|while|return|default|case|unique|"
    r"priority|endcase|begin|end\b(?!\s+else)|assert|assume|cover|property|"
    r"sequence)\b|^`")
ASSIGNMENT = re.compile(r"^(assign\s+)?[A-Za-z_][\w.\[\]:+\-' ]*?\s*(<=|=)\s*(?!=)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
PROPERTY = re.compile(r"\b(assert|assume|cover|property|sequence)\b")
RESET_TEST = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)")

# Expression tokens
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>(\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]\b|\d[\d_]*)
  | (?P<ident>\$?[A-Za-z_][\w$]*(::[A-Za-z_][\w$]*)*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|~&|~\||~\^|\^~|
             [-+*/%<>!~&|^?:=;,.(){}\[\]'\#@])
""", re.VERBOSE)
OPERAND_END = {"ident", "number"}
CLOSERS = {")": "(", "]": "[", "}": "{"}
ZERO = re.compile(r"^('0|0|\d*'[bBdDhHoO]0+)$")
NAMED_CONSTANT = re.compile(r"^[A-Z][A-Z0-9_]*$")


def code_part(text):
    """Split a line into its code and its trailing comment."""
    index = text.find("//")
    if index < 0:
        return text.rstrip(), ""
    return text[:index].rstrip(), text[index:]


def tokenize(code):
    """Return a list of (kind, text, start, end) without white space."""
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def depths(tokens):
    """Return per token the stack of open brackets, or None if unbalanced."""
    stack = []
    result = []
    for kind, text, _, _ in tokens:
        if kind == "op" and text in CLOSERS:
            if not stack or stack[-1][0] != CLOSERS[text]:
                return None
            stack.pop()
        result.append(tuple(item[0] for item in stack))
        if kind == "op" and text in "([{":
            stack.append((text, len(result) - 1))
    return result if not stack else None


def operand_end(tokens, index):
    """Return the index just past the operand that starts at tokens[index]."""
    while index < len(tokens) and tokens[index][1] in ("!", "~", "-", "&", "|", "^"):
        index += 1
    if index >= len(tokens):
        return None
    kind, text, _, _ = tokens[index]
    if kind == "op" and text in "({":
        index = matching(tokens, index)
    elif kind not in OPERAND_END:
        return None
    if index is None:
        return None
    index += 1
    while index < len(tokens):
        text = tokens[index][1]
        if text == "[":
            index = matching(tokens, index)
        elif text == "." and index + 1 < len(tokens) and tokens[index + 1][0] == "ident":
            index += 1
        elif text == "(" and tokens[index - 1][0] == "ident":
            index = matching(tokens, index)
        elif text == "'" and index + 1 < len(tokens) and tokens[index + 1][1] == "(":
            index = matching(tokens, index + 1)
        else:
            break
        if index is None:
            return None
        index += 1
    return index


def matching(tokens, index):
    """Return the index of the bracket that closes tokens[index]."""
    level = 0
    for position in range(index, len(tokens)):
        text = tokens[position][1]
        if tokens[position][0] != "op":
            continue
        if text in "([{":
            level += 1
        elif text in ")]}":
            level -= 1
            if level == 0:
                return position
    return None


def is_binary(tokens, index):
    """True when tokens[index] has an operand on its left."""
    if index == 0:
        return False
    kind, text, _, _ = tokens[index - 1]
    return kind in OPERAND_END or text in (")", "]", "}")


def in_range_select(tokens, level, index):
    """True when tokens[index] sits inside a part-select bracket."""
    if "[" not in level[index]:
        return False
    start = index
    while start >= 0 and not (tokens[start][1] == "[" and len(level[start]) < len(level[index])):
        start -= 1
    end = matching(tokens, start)
    inner = tokens[start + 1:end]
    return any(token[1] in (":", "+:", "-:") for token in inner)


def cast_widths(tokens):
    """Return the indices of tokens inside the width of a cast, as in (W + 1)'(x)."""
    inside = set()
    for index, token in enumerate(tokens):
        if token[1] == "(":
            close = matching(tokens, index)
            if close is not None and close + 1 < len(tokens) and tokens[close + 1][1] == "'":
                inside.update(range(index, close + 1))
    return inside


def regions(code, tokens):
    """Return the kind of statement and the token spans that hold expressions."""
    if CONDITION.match(code.strip()):
        open_index = next(i for i, token in enumerate(tokens) if token[1] == "(")
        close_index = matching(tokens, open_index)
        if close_index is None:
            return None
        spans = {"condition": (open_index + 1, close_index)}
        rest = tokens[close_index + 1:]
        if rest and rest[-1][1] == ";" and rest[0][1] != "begin":
            assign = statement_assign(tokens, close_index + 1)
            if assign:
                spans["rhs"] = assign
        return spans
    if ASSIGNMENT.match(code.strip()) and tokens[-1][1] == ";":
        assign = statement_assign(tokens, 1 if tokens[0][1] == "assign" else 0)
        if assign:
            return {"rhs": assign}
    return None


def statement_assign(tokens, start):
    """Return the token span of the right side of an assignment from start."""
    level = 0
    for index in range(start, len(tokens)):
        text = tokens[index][1]
        if text in "([{":
            level += 1
        elif text in ")]}":
            level -= 1
        elif level == 0 and text in ("=", "<="):
            if index + 1 < len(tokens) - 1 and tokens[-1][1] == ";":
                return (index + 1, len(tokens) - 1)
            return None
    return None


def lhs_name(code, tokens, spans):
    """Return the assigned signal's text, or an empty string."""
    if "rhs" not in spans:
        return ""
    first = spans["rhs"][0] - 1
    begin = 0
    if "condition" in spans:
        begin = spans["condition"][1] + 1
    elif tokens[0][1] == "assign":
        begin = 1
    return code[tokens[begin][2]:tokens[first][2]].strip()


def bump(literal):
    """Return the literal plus one, or minus one where plus one overflows."""
    match = re.match(r"^(\d[\d_]*)?'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)$", literal)
    if match:
        width = int(match.group(1).replace("_", "")) if match.group(1) else 32
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
        text = format(value, digits)
        prefix = match.group(1) or ""
        return f"{prefix}'{match.group(2)}{match.group(3)}{text}"
    if re.match(r"^\d[\d_]*$", literal):
        return str(int(literal.replace("_", "")) + 1)
    return None


def mutations(text):
    """Return every (operator, new line) that one operator makes of the line."""
    code, comment = code_part(text)
    stripped = code.strip()
    if not stripped or DECLARATION.match(stripped) or RESET_TEST.match(stripped):
        return []
    tokens = tokenize(code)
    if not tokens:
        return []
    level = depths(tokens)
    if level is None:
        return []
    spans = regions(code, tokens)
    if not spans:
        return []
    found = []

    def replace(first, last, new):
        start = tokens[first][2]
        end = tokens[last - 1][3] if last > first else start
        return code[:start] + new + code[end:] + (" " + comment if comment else "")

    widths = cast_widths(tokens)
    for first, last in spans.values():
        for index in range(first, last):
            kind, token, _, _ = tokens[index]
            ranged = in_range_select(tokens, level, index) or index in widths
            if kind == "op" and not ranged and is_binary(tokens, index):
                swap = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}
                if token in swap:
                    found.append(("swap comparison", replace(index, index + 1, swap[token])))
                logic = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
                if token in logic:
                    found.append(("swap logic", replace(index, index + 1, logic[token])))
                if token in ("+", "-", "&&", "||", "&", "|"):
                    end_index = operand_end(tokens, index + 1)
                    if end_index is not None and end_index <= last:
                        new = code[:tokens[index - 1][3]] + code[tokens[end_index - 1][3]:]
                        found.append(("drop term", new + (" " + comment if comment else "")))
            if kind == "number" and not ranged:
                follows_cast = index + 1 < len(tokens) and tokens[index + 1][1] == "'"
                value = bump(token)
                if value and not follows_cast:
                    found.append(("off by one", replace(index, index + 1, value)))

    # Invert an if condition or the select of a ternary
    if "condition" in spans:
        first, last = spans["condition"]
        inner = code[tokens[first][2]:tokens[last - 1][3]]
        if tokens[first][1] == "!" and operand_end(tokens, first + 1) == last:
            found.append(("invert condition", replace(first, last, inner[1:].lstrip())))
        else:
            found.append(("invert condition", replace(first, last, f"!({inner})")))
    if "rhs" in spans:
        first, last = spans["rhs"]
        select = [i for i in range(first, last) if tokens[i][1] == "?" and level[i] == level[first]]
        if select:
            condition = code[tokens[first][2]:tokens[select[0] - 1][3]]
            new = f"!{condition}" if operand_end(tokens, first) == select[0] else f"!({condition})"
            found.append(("invert condition", replace(first, select[0], new)))

        # Hold the assigned value at a constant
        # A named constant may be an enumeration value, which a fill literal cannot replace
        value = code[tokens[first][2]:tokens[last - 1][3]]
        if not NAMED_CONSTANT.match(value):
            found.append(("stuck value", replace(first, last, "'1" if ZERO.match(value) else "'0")))
    return [(operator, new) for operator, new in found if new.strip() != text.strip()]


def logic_lines(path):
    """Yield (number, text) of the lines that hold a fault-able statement."""
    guard = 0
    in_property = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = code_part(text)[0].strip()

        # Skip assertions, also those outside a SYNTHESIS guard
        if PROPERTY.search(stripped):
            in_property = True
        if in_property:
            in_property = not (stripped.endswith(";") or stripped.startswith("endproperty"))
            continue
        if guard:
            if stripped.startswith(("`ifdef", "`ifndef")):
                guard += 1
            elif stripped.startswith("`endif"):
                guard -= 1
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            guard = 1
            continue
        if mutations(text):
            yield number, text


def classify(text):
    """Return control or data for a line."""
    code, _ = code_part(text)
    tokens = tokenize(code)
    spans = regions(code, tokens)
    if "condition" in spans:
        return "control"
    name = lhs_name(code, tokens, spans)
    return "control" if CONTROL_NAME.search(re.sub(r"\[.*?\]", "", name)) else "data"


def pick(options, key):
    """Choose one option from a fixed key, so that a redraw gives the same fault."""
    digest = hashlib.sha256(key.encode()).digest()
    return options[int.from_bytes(digest[:8], "big") % len(options)]


def fault(text, seed, place):
    """Return (operator, new text) for the line drawn at place.

    Stuck value applies to every assignment, so it is taken only where no other
    operator applies, to keep the operators mixed.
    """
    found = mutations(text)
    operators = [name for name in OPERATORS if any(item[0] == name for item in found)]
    if len(operators) > 1 and "stuck value" in operators:
        operators.remove("stuck value")
    operator = pick(operators, f"{seed}:{place}:operator")
    choices = [new for name, new in found if name == operator]
    return operator, pick(choices, f"{seed}:{place}:{operator}")


def shuffle(items, seed):
    """Shuffle with shuf, reading its randomness from the repeated seed."""
    if not items:
        return []
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0") -e -- "$@"', seed] + items,
        capture_output=True, check=True, text=True)
    return result.stdout.split()


def draw(unit, files, count, control_count, seed, test, rows):
    """Return count new rows drawn from the unit's files."""
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    lines = {}
    for name in files:
        for number, text in logic_lines(ROOT / name):
            if (name, str(number)) in taken or (name, text.strip()) in taken_text:
                continue
            lines[f"{name}:{number}"] = text
    picked = shuffle(list(lines), seed)
    control = [place for place in picked if classify(lines[place]) == "control"]
    data = [place for place in picked if place not in control]
    control_count = min(control_count, len(control))
    chosen = control[:control_count] + data[:count - control_count]
    chosen += [place for place in control if place not in chosen][:count - len(chosen)]
    chosen.sort(key=picked.index)
    print(f"  {len(picked)} lines ({len(control)} control), {len(chosen)} drawn")
    added = []
    for place in chosen:
        name, number = place.rsplit(":", 1)
        operator, new = fault(lines[place], seed, place)
        added.append({
            "unit": unit, "file": name, "line": number, "kind": classify(lines[place]),
            "operator": operator, "old": lines[place].strip(), "new": new.strip(),
            "test": test, "status": "active"})
    return added


def read_table(path=TABLE):
    """Return the rows and the comment lines of the table."""
    if not path.exists():
        return [], []
    rows, comments, fields = [], [], None
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            comments.append(line)
        elif fields is None:
            fields = line.split("\t")
            if fields != FIELDS:
                sys.exit(f"{path.name}: unexpected columns {fields}")
        elif line.strip():
            values = line.split("\t")
            if len(values) != len(FIELDS):
                sys.exit(f"{path.name}: row with {len(values)} columns: {line}")
            rows.append(dict(zip(FIELDS, values)))
    return rows, comments


def write_table(rows, notes, path=TABLE):
    """Write the header, the removal notes and the rows."""
    lines = [HEADER.rstrip("\n")]
    lines += notes
    lines.append("\t".join(FIELDS))
    for row in rows:
        for field in FIELDS:
            if "\t" in row[field] or "\n" in row[field]:
                sys.exit(f"row {row['id']}: {field} holds a tab or a line break")
        lines.append("\t".join(row[field] for field in FIELDS))
    path.write_text("\n".join(lines) + "\n")


def note_lines(comments):
    """Return the comment lines that record draws and removed rows."""
    return [line for line in comments if line.startswith(("# removed", "# drawn"))]


def next_id(rows, notes):
    """Return the first id that no row, present or removed, has used."""
    used = [int(row["id"]) for row in rows]
    used += [int(match.group(1)) for match in map(re.compile(r"# removed (\d+)").match, notes) if match]
    return max(used, default=0) + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="unit name, as in the table")
    parser.add_argument("--files", nargs="+", required=True, help="RTL files, relative to the repository root")
    parser.add_argument("--count", type=int, required=True, help="the unit's share of the faults")
    parser.add_argument("--test", required=True, help="test that must catch the unit's faults")
    parser.add_argument("--seed", default="coriander", help="text that seeds shuf and the operator choice")
    parser.add_argument("--table", default=str(TABLE.relative_to(ROOT)), help="table to extend, relative to the repository root")
    args = parser.parse_args()

    table = ROOT / args.table
    rows, comments = read_table(table)
    notes = note_lines(comments)
    for name in args.files:
        if not (ROOT / name).is_file():
            sys.exit(f"no file {name}")
        if "generated" in (ROOT / name).read_text().split("\n", 1)[0].lower():
            sys.exit(f"{name} is generated and holds no hand-written logic")
    if not (ROOT / "dv" / "tests" / args.test / "test.cfg").is_file():
        sys.exit(f"no test {args.test}")

    # Make up the unit's share only
    have = [row for row in rows if row["unit"] == args.unit]
    count = args.count - len(have)
    if count <= 0:
        print(f"unit {args.unit} already holds {len(have)} rows, nothing drawn")
        return 0

    # Keep the whole table half control
    control_have = sum(1 for row in rows if row["kind"] == "control")
    control_count = max(0, min(count, (len(rows) + count) // 2 - control_have))
    print(f"drawing {count} faults for {args.unit} ({control_count} control)")
    added = draw(args.unit, args.files, count, control_count, args.seed, args.test, rows)
    if len(added) < count:
        print(f"warning: only {len(added)} lines available for {args.unit}")
    start = next_id(rows, notes)
    for offset, row in enumerate(added):
        row["id"] = str(start + offset)
        print(f"  {row['id']}: {row['file']}:{row['line']} {row['kind']}, {row['operator']}")
        print(f"      - {row['old']}")
        print(f"      + {row['new']}")
    note = f"# drawn {args.unit}: {count} from {' '.join(args.files)} for test {args.test}, seed {args.seed}"
    write_table(rows + added, notes + [note], table)
    return 0


if __name__ == "__main__":
    sys.exit(main())
