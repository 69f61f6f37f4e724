#!/usr/bin/env python3
"""Finds RTL lines that can take a one-line fault, and applies a fault to a line.

  mutate.py candidates FILE...   prints file, line, kind, operators, text (TSV)
  mutate.py apply OPERATOR TEXT  prints TEXT with the fault applied
  mutate.py relocate TABLE       moves each row's line to where its old text now stands
"""

import re
import sys

# Fixed operator list, in the order they are tried
OPERATORS = [
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "and_to_or",
    "or_to_and",
    "invert_if",
    "swap_bit",
    "plus_one_to_minus_one",
    "minus_one_to_plus_one",
    "add_to_sub",
    "bitand_to_bitor",
    "bitor_to_bitand",
    "drop_term",
    "constant_plus_one",
    "swap_arms",
]

TOKEN_SWAPS = {
    "eq_to_ne": (" == ", " != "),
    "ne_to_eq": (" != ", " == "),
    "lt_to_le": (" < ", " <= "),
    "le_to_lt": (" <= ", " < "),
    "gt_to_ge": (" > ", " >= "),
    "ge_to_gt": (" >= ", " > "),
    "and_to_or": (" && ", " || "),
    "or_to_and": (" || ", " && "),
    "add_to_sub": (" + ", " - "),
    "bitand_to_bitor": (" & ", " | "),
    "bitor_to_bitand": (" | ", " & "),
}

# Declarations, structure, instance ports and parameters, loops
SKIP_START = re.compile(
    r"^((module|endmodule|interface|endinterface|package|endpackage|import|"
    r"parameter|localparam|typedef|logic|wire|reg|bit|int|integer|genvar|"
    r"input|output|inout|modport|function|endfunction|task|endtask|for|"
    r"generate|endgenerate|begin|end|endcase|assert|assume|cover)\b|[.#$`()])"
)
SIM_ONLY = re.compile(r"\$(display|error|fatal|warning|info|finish|stop)\b|\bassert\b")
CONTROL_NAME = re.compile(
    r"\b\w*(valid|ready|state|busy|full|empty|stall|enable|count|credit|pointer|"
    r"ptr|start|done|last|pending|grant|request|ack|lock|wave|commit|epoch|"
    r"error|flag|hit|alive|select|decide|mode)\w*\b|\ben\b"
)
CONTROL_SYNTAX = re.compile(r"^(if|else|case|unique|priority)\b| \? | == | != | && | \|\| |!\w|!\(")


def assignment_span(text):
    """Start and end of the first assignment operator outside brackets, or None."""
    depth = 0
    for i, c in enumerate(text):
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0:
            for token in (" <= ", " = "):
                if text.startswith(token, i):
                    return (i, i + len(token))
    return None


def find_outside(text, token, span):
    """First index of token that does not overlap the assignment operator."""
    start = 0
    while True:
        index = text.find(token, start)
        if index < 0:
            return -1
        if span is None or index + len(token) <= span[0] or index >= span[1]:
            return index
        start = index + 1


def matching_paren(text, open_index):
    depth = 0
    for i in range(open_index, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def top_level_last_operator(expression):
    """Index of the last binary operator outside brackets, with the operator."""
    depth = 0
    found = None
    for i, c in enumerate(expression):
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0:
            for operator in (" && ", " || ", " + ", " - ", " & ", " | ", " ^ "):
                if expression.startswith(operator, i):
                    found = (i, operator)
    return found


def apply(operator, line):
    """Return the line with the fault, or None when the operator does not fit."""
    comment_index = line.find("//")
    text = line if comment_index < 0 else line[:comment_index].rstrip()
    comment = "" if comment_index < 0 else " " + line[comment_index:]
    mutated = apply_to_code(operator, text)
    return None if mutated is None else mutated + comment


def apply_to_code(operator, text):
    span = assignment_span(text)
    if operator in TOKEN_SWAPS:
        old, new = TOKEN_SWAPS[operator]
        index = find_outside(text, old, span)
        if index < 0:
            return None
        return text[:index] + new + text[index + len(old) :]
    if operator == "invert_if":
        match = re.search(r"\bif \(", text)
        if not match:
            return None
        open_index = match.end() - 1
        close_index = matching_paren(text, open_index)
        if close_index < 0:
            return None
        condition = text[open_index + 1 : close_index]
        if condition.strip() == "!rst_n":
            return None
        return text[: open_index + 1] + "!(" + condition + ")" + text[close_index:]
    if operator == "swap_bit":
        match = re.search(r"1'b[01]", text)
        if not match:
            return None
        flipped = "1'b1" if match.group(0) == "1'b0" else "1'b0"
        return text[: match.start()] + flipped + text[match.end() :]
    if operator in ("plus_one_to_minus_one", "minus_one_to_plus_one"):
        sign, other = ("+", "-") if operator == "plus_one_to_minus_one" else ("-", "+")
        pattern = r" \%s (1|\d+'[dbh]1)\b" % sign
        match = re.search(pattern, text)
        if not match:
            return None
        return text[: match.start()] + " " + other + text[match.start() + 2 :]
    if operator == "drop_term":
        if span is None or not text.rstrip().endswith(";"):
            return None
        right = text[span[1] : text.rstrip().rindex(";")]
        found = top_level_last_operator(right)
        if not found:
            return None
        index, token = found
        term = right[index + len(token) :]
        if " " in term.strip() or not term.strip():
            return None
        return text[: span[1]] + right[:index] + text[text.rstrip().rindex(";") :]
    if operator == "constant_plus_one":
        pattern = r"\b\d+'d(\d+)\b|(?<![\w'.])(\d+)(?![\w'.])"
        for match in re.finditer(pattern, text):
            before = text[: match.start()]
            if before.count("[") > before.count("]"):
                continue
            group = 1 if match.group(1) is not None else 2
            value = int(match.group(group))
            return text[: match.start(group)] + str(value + 1) + text[match.end(group) :]
        return None
    if operator == "swap_arms":
        return swap_arms(text)
    raise SystemExit("unknown operator " + operator)


def swap_arms(text):
    """Exchanges the two arms of the first conditional operator whose arms both end on the line."""
    question = text.find(" ? ")
    if question < 0:
        return None
    depth = 0
    for c in text[:question]:
        depth += c in "([{"
        depth -= c in ")]}"
    # The true arm ends at the colon that pairs with this question mark
    level = depth
    nested = 0
    colon = -1
    i = question + 3
    while i < len(text):
        c = text[i]
        if c in "([{":
            level += 1
        elif c in ")]}":
            level -= 1
        elif level == depth and text.startswith(" ? ", i):
            nested += 1
        elif level == depth and text.startswith(" : ", i):
            if nested == 0:
                colon = i
                break
            nested -= 1
        i += 1
    if colon < 0:
        return None
    # The false arm ends where the enclosing bracket, list or statement does
    level = depth
    end = colon + 3
    while end < len(text):
        c = text[end]
        if c in "([{":
            level += 1
        elif c in ")]}":
            level -= 1
            if level < depth:
                break
        elif level == depth and c in ",;":
            break
        end += 1
    if level >= depth and end == len(text):
        return None
    true_arm = text[question + 3 : colon]
    false_arm = text[colon + 3 : end].rstrip()
    tail = text[colon + 3 + len(false_arm) :]

    def wrapped(arm):
        return "(" + arm + ")" if " ? " in arm else arm

    return text[: question + 3] + wrapped(false_arm) + " : " + wrapped(true_arm) + tail


def operators_for(text):
    return [operator for operator in OPERATORS if apply(operator, text) not in (None, text)]


def kind_of(text):
    span = assignment_span(text)
    left = text[: span[0]] if span else ""
    compares = any(
        find_outside(text, TOKEN_SWAPS[operator][0], span) >= 0
        for operator in ("eq_to_ne", "ne_to_eq", "lt_to_le", "le_to_lt", "gt_to_ge", "ge_to_gt")
    )
    if compares or CONTROL_SYNTAX.search(text) or CONTROL_NAME.search(left):
        return "control"
    return "data"


def candidates(paths):
    for path in paths:
        block_comment = False
        declaration = False
        synthesis_only = []
        with open(path, encoding="utf-8") as source:
            for number, raw in enumerate(source, start=1):
                text = raw.strip()
                if block_comment:
                    if "*/" in text:
                        block_comment = False
                    continue
                if text.startswith("/*"):
                    block_comment = "*/" not in text
                    continue
                # Lines that only synthesis reads are never simulated
                directive = re.match(r"`(ifdef|ifndef|else|endif)\b\s*(\w*)", text)
                if directive:
                    word, name = directive.groups()
                    if word in ("ifdef", "ifndef"):
                        synthesis_only.append((word == "ifdef") == (name == "SYNTHESIS"))
                    elif word == "else" and synthesis_only:
                        synthesis_only[-1] = not synthesis_only[-1]
                    elif word == "endif" and synthesis_only:
                        synthesis_only.pop()
                    continue
                if any(synthesis_only):
                    continue
                code = re.sub(r"//.*", "", text).rstrip()
                if not code or "\t" in text:
                    continue
                # Enum members, struct fields and parameter lists
                if declaration:
                    declaration = ";" not in code
                    continue
                if re.match(r"(typedef|localparam|parameter)\b", code) and ";" not in code:
                    declaration = True
                    continue
                if SKIP_START.match(code) or SIM_ONLY.search(code):
                    continue
                operators = operators_for(text)
                if operators:
                    print("\t".join([path, str(number), kind_of(code), ",".join(operators), text]))


def relocate(table_path):
    """Points each row at the line that now holds its old text, nearest the recorded line
    where several do, and sets the line of a row whose text is gone to "gone"."""
    with open(table_path, encoding="utf-8") as table:
        header, *rows = [line.rstrip("\n").split("\t") for line in table]
    sources = {}
    groups = {}
    for row in rows:
        groups.setdefault((row[1], row[3]), []).append(row)
    moved = gone = 0
    for (path, old), members in groups.items():
        if path not in sources:
            try:
                with open(path, encoding="utf-8") as source:
                    sources[path] = [text.strip() for text in source]
            except FileNotFoundError:
                sources[path] = []
        matches = [number for number, text in enumerate(sources[path], start=1) if text == old]
        # Rows with the same text take distinct lines, the nearest first
        members.sort(key=lambda row: int(row[2]) if row[2].isdigit() else 0)
        for row in members:
            recorded = int(row[2]) if row[2].isdigit() else 0
            if not matches:
                if row[2] != "gone":
                    print("%s %s:%s gone" % (row[0], path, row[2]))
                    gone += 1
                row[2] = "gone"
                continue
            nearest = min(matches, key=lambda number: (abs(number - recorded), number))
            matches.remove(nearest)
            if nearest != recorded:
                print("%s %s:%s moved to %d" % (row[0], path, row[2], nearest))
                moved += 1
                row[2] = str(nearest)
    with open(table_path, "w", encoding="utf-8") as table:
        for row in [header] + rows:
            table.write("\t".join(row) + "\n")
    print("relocate: %d rows moved, %d rows gone, %d rows in all" % (moved, gone, len(rows)))


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "candidates":
        candidates(sys.argv[2:])
    elif len(sys.argv) == 4 and sys.argv[1] == "apply":
        result = apply(sys.argv[2], sys.argv[3])
        if result is None:
            raise SystemExit("operator %s does not fit: %s" % (sys.argv[2], sys.argv[3]))
        print(result)
    elif len(sys.argv) == 3 and sys.argv[1] == "relocate":
        relocate(sys.argv[2])
    else:
        raise SystemExit(__doc__)


if __name__ == "__main__":
    main()
