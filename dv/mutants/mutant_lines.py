"""Candidate lines, fault operators and the mutant table, shared by draw.py and run.py."""

import csv
import re
from dataclasses import dataclass
from pathlib import Path

TABLE_COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "status"]
REMOVED_COLUMNS = TABLE_COLUMNS + ["reason"]

# Fixed operator list, in the order the draw offers them
OPERATORS = [
    "eq",
    "logic",
    "bitwise",
    "arith",
    "relational",
    "condition",
    "const_bit",
    "const_fill",
    "drop_term",
    "off_by_one",
    "negation",
]

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "localparam", "parameter",
    "typedef", "genvar", "input", "output", "inout", "import", "function", "task", "module",
    "endmodule", "package", "endpackage", "struct", "enum", "automatic",
}

CONTROL_WORDS = {
    "state", "valid", "ready", "start", "done", "stop", "busy", "idle", "enable", "en",
    "advance", "count", "cnt", "pending", "halt", "halted", "last", "first", "grant", "gnt",
    "pick", "sel", "flush", "abort", "err", "error", "full", "empty", "armed", "settled",
    "beat", "ptr", "head", "tail", "bad", "irq", "resume", "kill", "hold", "stall", "push",
    "pop", "credit", "take", "accept", "fire", "end", "stopped", "started",
}

SV_KEYWORDS = {
    "assign", "if", "else", "begin", "end", "case", "unique", "priority", "default", "return",
    "inside", "or", "and", "not",
}

NAME_SUFFIXES = {"q", "d", "o", "i", "n", "ni"}


@dataclass
class Candidate:
    file: str
    line: int
    text: str
    kind: str
    nucleotide_only: bool


@dataclass
class Mutation:
    operator: str
    new_text: str


def strip_comment(text):
    position = text.find("//")
    return text if position < 0 else text[:position]


def bracket_depths(code):
    """Depth of (), [] and {} nesting before each character."""
    depths = []
    round_depth = square_depth = curly_depth = 0
    for char in code:
        if char in ")]}":
            if char == ")":
                round_depth -= 1
            elif char == "]":
                square_depth -= 1
            else:
                curly_depth -= 1
        depths.append((round_depth, square_depth, curly_depth))
        if char == "(":
            round_depth += 1
        elif char == "[":
            square_depth += 1
        elif char == "{":
            curly_depth += 1
    return depths


def balanced(code):
    depths = bracket_depths(code + " ")
    return depths[-1] == (0, 0, 0) and all(min(d) >= 0 for d in depths)


def is_condition_line(code):
    return re.match(r"(end\s+)?(else\s+)?if\s*\(|(unique\s+|priority\s+)?case\s*\(", code) is not None


def assignment_position(code):
    """Start and end of the statement's own assignment operator, or None."""
    depths = bracket_depths(code)
    index = 0
    while index < len(code):
        if depths[index] != (0, 0, 0):
            index += 1
            continue
        two = code[index:index + 2]
        if two in ("<=", "+=", "-=", "|=", "&=", "^="):
            before = code[index - 1] if index > 0 else " "
            if before not in "<>=!":
                return index, index + 2
        if code[index] == "=" and two != "==":
            before = code[index - 1] if index > 0 else " "
            if before not in "<>=!+-|&^":
                return index, index + 1
        if two == "==":
            index += 2
            continue
        index += 1
    return None


def lhs_name(code, position):
    lhs = code[:position].strip()
    lhs = re.sub(r"^(assign|default\s*:|[A-Za-z_][\w']*(\([^)]*\))?\s*:)\s*", "", lhs)
    lhs = re.sub(r"\[[^\]]*\]", "", lhs).strip()
    if "." in lhs:
        lhs = lhs.split(".")[-1]
    return lhs


def is_control_name(name):
    words = [word for word in name.lower().split("_") if word]
    while words and words[-1] in NAME_SUFFIXES:
        words.pop()
    return any(word in CONTROL_WORDS for word in words)


def mutation_region(code):
    """Span of the line that faults may touch: the condition and the right-hand side."""
    if is_condition_line(code):
        start = code.index("(")
        return start, len(code)
    match = re.match(r"\s*return\b", code)
    if match:
        return match.end(), len(code)
    position = assignment_position(code)
    if position is None:
        return None
    return position[1], len(code)


def scan_file(path, relative_name):
    """Candidate lines of one RTL file, each with its class."""
    lines = Path(path).read_text().splitlines()
    candidates = []
    in_block_comment = False
    in_header = False
    skip_depth = 0
    ifdef_depth = 0
    macro_depth = 0
    labels = track_generate_labels(lines)

    for number, raw in enumerate(lines, start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in text:
            head, _, tail = text.partition("/*")
            if "*/" in tail:
                text = head + tail.split("*/", 1)[1]
            else:
                text = head
                in_block_comment = True
        code = strip_comment(text).strip()
        if not code:
            continue
        commented = code != raw.strip()

        # Preprocessor and macro lines
        if code.startswith("`"):
            directive = code.split()[0]
            if directive in ("`ifdef", "`ifndef"):
                ifdef_depth += 1
                if skip_depth == 0 and "SYNTHESIS" in code and directive == "`ifndef":
                    skip_depth = ifdef_depth
            elif directive == "`endif":
                if skip_depth == ifdef_depth:
                    skip_depth = 0
                ifdef_depth -= 1
            elif directive == "`else" and skip_depth == ifdef_depth:
                skip_depth = 0
            elif directive not in ("`include", "`define", "`undef", "`timescale", "`default_nettype"):
                macro_depth = code.count("(") - code.count(")")
            continue
        if macro_depth > 0:
            macro_depth += code.count("(") - code.count(")")
            continue
        if skip_depth:
            continue

        # Module header up to the end of the port list
        if re.match(r"module\b", code):
            in_header = True
        if in_header:
            if code.startswith(");"):
                in_header = False
            continue

        nucleotide_only = any("nuc" in label.lower() for label in labels[number - 1])

        first_word = re.match(r"[A-Za-z_]\w*", code)
        if first_word and first_word.group(0) in DECLARATION_WORDS:
            continue
        # A line with a comment is skipped, because the table holds whole lines
        if commented or re.match(r"for\s*\(", code) or code.startswith(".") or '"' in code:
            continue
        if re.match(r"[A-Za-z_]\w*(::\w+)?\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*=", code) and not code.startswith("assign"):
            continue

        region = mutation_region(code)
        if region is None:
            continue

        # Conditions on parameters only are elaboration choices, not logic
        condition_end = closing(code, region[0]) if is_condition_line(code) else region[1]
        names = re.findall(r"(?<![\w'.$])[A-Za-z_]\w*", code[region[0]:condition_end or region[1]])
        if is_condition_line(code) and not any(re.fullmatch(r"[a-z][a-z0-9_]*", name) and name not in SV_KEYWORDS for name in names):
            continue

        if is_condition_line(code):
            kind = "control"
        else:
            position = assignment_position(code)
            name = lhs_name(code, position[0]) if position else ""
            kind = "control" if is_control_name(name) else "datapath"

        candidates.append(Candidate(relative_name, number, code, kind, nucleotide_only))

    return candidates


def track_generate_labels(lines):
    """Generate-block label in force at each line, for build-specific logic."""
    labels = []
    stack = []
    for raw in lines:
        code = strip_comment(raw)
        labels.append(list(stack))
        for match in re.finditer(r"\bbegin\b(?:\s*:\s*(\w+))?|\bend\b", code):
            if match.group(0).startswith("begin"):
                stack.append(match.group(1) or "")
            elif stack:
                stack.pop()
    return labels


def operand_end(code, start):
    """End of the operand that starts at start, or None when it is not a plain operand."""
    index = start
    while index < len(code) and code[index] == " ":
        index += 1
    match = re.match(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-F_xzXZ?]+|\d+|'[01]", code[index:])
    if match:
        return index + match.end()
    match = re.match(r"[A-Za-z_][\w$]*(::\w+)?'?", code[index:])
    if match:
        index += match.end()
        if code[index - 1] == "'":
            return closing(code, index)
        while index < len(code) and code[index] in "[.(":
            if code[index] == ".":
                name = re.match(r"\.[A-Za-z_]\w*", code[index:])
                if not name:
                    return None
                index += name.end()
            else:
                index = closing(code, index)
                if index is None:
                    return None
        return index
    if index < len(code) and code[index] in "({":
        return closing(code, index)
    return None


def closing(code, start):
    """Index after the bracket that closes the one at start."""
    if start >= len(code) or code[start] not in "([{":
        return None
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(code)):
        char = code[index]
        if char in pairs:
            stack.append(pairs[char])
        elif stack and char == stack[-1]:
            stack.pop()
            if not stack:
                return index + 1
    return None


def is_operand_end(char):
    return char.isalnum() or char in "_)]}'$"


def previous_char(code, index):
    index -= 1
    while index >= 0 and code[index] == " ":
        index -= 1
    return code[index] if index >= 0 else ""


def mutations(code):
    """Every fault of the operator list that applies to a candidate line."""
    region = mutation_region(code)
    if region is None:
        return []
    start, end = region
    depths = bracket_depths(code)
    assign = assignment_position(code)
    assign_span = range(assign[0], assign[1]) if assign else range(0)
    found = []

    def add(operator, position, length, replacement):
        new = code[:position] + replacement + code[position + length:]
        if new != code:
            found.append(Mutation(operator, new))

    def in_select(position):
        return depths[position][1] > 0

    index = start
    while index < end:
        if index in assign_span:
            index += 1
            continue
        three = code[index:index + 3]
        two = code[index:index + 2]
        char = code[index]
        before = code[index - 1] if index > 0 else ""

        if three in ("===", "!==", "<<<", ">>>"):
            index += 3
            continue
        if two == "==":
            add("eq", index, 2, "!=")
            index += 2
            continue
        if two == "!=":
            add("eq", index, 2, "==")
            index += 2
            continue
        if two == "&&":
            add("logic", index, 2, "||")
            index += 2
            continue
        if two == "||":
            add("logic", index, 2, "&&")
            index += 2
            continue
        if two in ("<<", ">>", "->", "+:", "-:", "++", "--", "::"):
            index += 2
            continue
        if two == "<=":
            if not in_select(index):
                add("relational", index, 2, "<")
            index += 2
            continue
        if two == ">=":
            if not in_select(index):
                add("relational", index, 2, ">")
            index += 2
            continue
        if char == "<" and not in_select(index):
            add("relational", index, 1, "<=")
        elif char == ">" and not in_select(index):
            add("relational", index, 1, ">=")
        elif char in "&|" and before not in "~" and is_operand_end(previous_char(code, index)):
            add("bitwise", index, 1, "|" if char == "&" else "&")
        elif char in "+-" and not in_select(index) and is_operand_end(previous_char(code, index)):
            add("arith", index, 1, "-" if char == "+" else "+")
            term_end = operand_end(code, index + 1)
            if term_end is not None and term_end <= end:
                add("drop_term", index, term_end - index, "")
        elif char == "!" and two != "!=":
            operand = operand_end(code, index + 1)
            if operand is not None:
                add("negation", index, 1, "")
        elif char == "~" and code[index + 1:index + 2] not in ("&", "|", "^"):
            operand = operand_end(code, index + 1)
            if operand is not None:
                add("negation", index, 1, "")
        index += 1

    region_text = code[start:end]

    # Constants
    for match in re.finditer(r"(?<![\w'])1'b([01])\b", region_text):
        position = start + match.start()
        add("const_bit", position, 4, "1'b0" if match.group(1) == "1" else "1'b1")
    for match in re.finditer(r"(?<![\w'])'([01])(?![\w'])", region_text):
        position = start + match.start()
        add("const_fill", position, 2, "'1" if match.group(1) == "0" else "'0")
    if re.search(r"==|!=|<|>", region_text):
        for match in re.finditer(r"(?<![\w'$.])(\d+)(?![\w'.])", region_text):
            position = start + match.start()
            if in_select(position):
                continue
            add("off_by_one", position, len(match.group(1)), str(int(match.group(1)) + 1))

    # Inverted condition of an if or of a ternary select
    if_match = re.search(r"\bif\s*\(", code)
    if is_condition_line(code) and if_match:
        open_index = if_match.end() - 1
        close_index = closing(code, open_index)
        if close_index is not None:
            condition = code[open_index + 1:close_index - 1]
            found.append(Mutation("condition", code[:open_index + 1] + "!(" + condition + ")" + code[close_index - 1:]))
    elif not is_condition_line(code):
        question = [i for i in range(start, end) if code[i] == "?" and depths[i] == (0, 0, 0)]
        if question:
            condition = code[start:question[0]]
            if condition.strip() and balanced(condition):
                lead = len(condition) - len(condition.lstrip())
                found.append(Mutation(
                    "condition",
                    code[:start] + condition[:lead] + "!(" + condition.strip() + ") " + code[question[0]:]))

    unique = []
    seen = set()
    for mutation in found:
        key = (mutation.operator, mutation.new_text)
        if key not in seen:
            seen.add(key)
            unique.append(mutation)
    return unique


def read_table(path):
    """Rows of a mutant table, skipping comment lines."""
    rows = []
    path = Path(path)
    if not path.exists():
        return rows
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    if not lines:
        return rows
    reader = csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    if reader.fieldnames is None:
        return rows
    for row in reader:
        rows.append({key: (value or "") for key, value in row.items()})
    return rows


def table_fields(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    return lines[0].split("\t") if lines else []
