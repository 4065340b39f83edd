#!/usr/bin/env python3
"""Mutant table of the RTL: draw rows, run them against their tests, follow moved lines, copy a row for its miter."""

import argparse
import csv
import fnmatch
import os
import queue
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "status"]
OPERATORS = ["eq", "logic", "bitwise", "arith", "relational", "condition", "const_bit",
             "const_fill", "drop_term", "off_by_one", "negation"]

# Everything a test build reads from the repository
COPIED = ["Makefile", "rtl", "dv", "lint", "syn", "formal"]
MAKE = ["make", "ROOT=.", "BUILD_DIR=build"]

# A failed check prints FAIL, an assertion %Error, the cycle watchdog %Fatal
KILL_LINE = re.compile(r"^(%Error|%Fatal|\[[0-9]+\] %Error|(\[[0-9]+\] )?FAIL )", re.M)
WALLTIME = re.compile(r"walltime ([0-9.]+) s")

# Simulators with the longest builds, whose rows start first
BUILD_ORDER = ["traceback_protein", "top_nucleotide", "traceback_nucleotide", "top_protein", "test_array"]


# Table

def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    if not lines:
        return [], []
    reader = csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    return [{key: value or "" for key, value in row.items()} for row in reader], reader.fieldnames


def check_table(rows, fields):
    if not rows:
        return "the table has no rows"
    if fields != COLUMNS:
        return f"the columns are not {' '.join(COLUMNS)}"
    if len({row["id"] for row in rows}) != len(rows):
        return "a row id repeats"
    if sum(row["status"].startswith("waived:") for row in rows) > 2:
        return "more than two rows are waived"
    for row in rows:
        if row["operator"] not in OPERATORS:
            return f"{row['id']} names operator {row['operator']}, which is not in the list"
        if row["status"] and not re.match(r"(waived: \S.*|equivalent: \S+\.sby|known: \S.*)$", row["status"]):
            return f"{row['id']} has status '{row['status']}'"
    return None


def locate(rtl, row, tracked=None):
    """Line number of a row's old text: the line that git tracks it to, else its own
    line, else the only line that reads the same. Several equal lines give no answer."""
    source = Path(rtl) / row["file"]
    if not source.exists():
        return None
    lines = [line.strip() for line in source.read_text().split("\n")]
    for number in (tracked, int(row["line"])):
        if number and number <= len(lines) and lines[number - 1] == row["old"]:
            return number
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutated_text(source, row, line):
    """A source file's text with the row's line replaced by its own indent and the new text."""
    lines = Path(source).read_text().split("\n")
    lines[line - 1] = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())] + row["new"]
    return "\n".join(lines)


# Draw

CONTROL_WORDS = set("state valid ready start done stop busy idle enable en advance count cnt pending halt "
                    "halted last first grant gnt pick sel flush abort err error full empty armed settled "
                    "beat ptr head tail bad irq resume kill hold stall push pop credit take accept fire "
                    "end stopped started".split())
DECLARATIONS = set("logic wire reg bit byte int integer localparam parameter typedef genvar input output inout "
                   "import function task module endmodule package endpackage struct enum automatic".split())


def nesting(code):
    """Depth of (), [] and {} before each character"""
    result, level = [], [0, 0, 0]
    for char in code:
        if char in ")]}":
            level[")]}".index(char)] -= 1
        result.append(tuple(level))
        if char in "([{":
            level["([{".index(char)] += 1
    return result


def closing(code, start):
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] in "([{") - (code[index] in ")]}")
        if depth == 0:
            return index + 1
    return None


def is_condition(code):
    return re.match(r"(end\s+)?(else\s+)?if\s*\(|(unique\s+|priority\s+)?case\s*\(", code) is not None


def assignment(code):
    """Span of the statement's own assignment operator"""
    level = nesting(code)
    for match in re.finditer(r"(?<![<>=!+\-|&^])(<=|[+\-|&]=|=)(?!=)", code):
        if level[match.start()] == (0, 0, 0):
            return match.span()
    return None


def region(code):
    """The condition or the right-hand side, which faults may touch"""
    if is_condition(code):
        return code.index("("), len(code)
    match = re.match(r"return\b", code)
    span = assignment(code)
    return (match.end(), len(code)) if match else (span[1], len(code)) if span else None


def line_class(code):
    span = assignment(code)
    if is_condition(code) or span is None:
        return "control" if is_condition(code) else "datapath"
    target = re.sub(r"^(assign|default\s*:|\w+\s*:)\s*|\[[^\]]*\]", "", code[:span[0]].strip()).split(".")[-1]
    words = target.strip().lower().split("_")
    while words and words[-1] in ("q", "d", "o", "i", "n", "ni"):
        words.pop()
    return "control" if CONTROL_WORDS & set(words) else "datapath"


def candidates(path):
    """(line, code, nucleotide only) of every line that may be drawn: a condition, an
    assignment or a return, outside comments, declarations, macro calls and code under
    `ifndef SYNTHESIS"""
    found, labels, block, header, skip, depth, macro = [], [], False, False, 0, 0, 0
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        inside = list(labels)
        for match in re.finditer(r"\bbegin\b(?:\s*:\s*(\w+))?|\bend\b", raw.split("//")[0]):
            if match.group(0).startswith("begin"):
                labels.append(match.group(1) or "")
            elif labels:
                labels.pop()
        text = raw
        if block:
            if "*/" not in text:
                continue
            text, block = text.split("*/", 1)[1], False
        if "/*" in text:
            head, _, tail = text.partition("/*")
            text, block = (head + tail.split("*/", 1)[1], False) if "*/" in tail else (head, True)
        code = text.split("//")[0].strip()
        if not code:
            continue

        # Preprocessor and macro lines
        if code.startswith("`"):
            directive = code.split()[0]
            if directive in ("`ifdef", "`ifndef"):
                depth += 1
                skip = depth if not skip and directive == "`ifndef" and "SYNTHESIS" in code else skip
            elif directive == "`endif":
                skip, depth = (0 if skip == depth else skip), depth - 1
            elif directive == "`else" and skip == depth:
                skip = 0
            elif directive not in ("`include", "`define", "`undef", "`timescale", "`default_nettype"):
                macro = code.count("(") - code.count(")")
            continue
        if macro > 0:
            macro += code.count("(") - code.count(")")
            continue
        if skip:
            continue
        if re.match(r"module\b", code) or header:
            header = not code.startswith(");")
            continue

        # Declarations, lines with a comment, loops, port connections, strings
        word = re.match(r"[A-Za-z_]\w*", code)
        if (word and word.group(0) in DECLARATIONS) or code != raw.strip() or re.match(r"for\s*\(", code) \
                or code.startswith(".") or '"' in code or region(code) is None \
                or (re.match(r"\w+(::\w+)?\s+\w+\s*(\[[^\]]*\]\s*)*=", code) and not code.startswith("assign")):
            continue

        # A condition on parameters alone is an elaboration choice
        if is_condition(code):
            start = code.index("(")
            names = re.findall(r"(?<![\w'.$])[A-Za-z_]\w*", code[start:closing(code, start) or len(code)])
            if not any(re.fullmatch(r"[a-z][a-z0-9_]*", name) and name not in ("inside", "or", "and")
                       for name in names):
                continue
        found.append((number, code, any("nuc" in label.lower() for label in inside)))
    return found


def operand_end(code, start):
    """End of the operand that starts at start, or None"""
    index = len(code) - len(code[start:].lstrip(" "))
    match = re.match(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-F_xzXZ?]+|\d+|'[01]", code[index:])
    if match:
        return index + match.end()
    match = re.match(r"[A-Za-z_][\w$]*(::\w+)?'?", code[index:])
    if not match:
        return closing(code, index) if index < len(code) and code[index] in "({" else None
    index += match.end()
    if code[index - 1] == "'":
        return closing(code, index)
    while index < len(code) and code[index] in "[.(":
        field = re.match(r"\.[A-Za-z_]\w*", code[index:])
        index = index + field.end() if code[index] == "." and field else \
            closing(code, index) if code[index] != "." else None
        if index is None:
            return None
    return index


def mutations(code):
    """(operator, new text) of every fault that applies to a line, in a fixed order"""
    span = region(code)
    if span is None:
        return []
    start, end = span
    level, own = nesting(code), assignment(code) or (0, 0)
    found = []

    def add(operator, position, length, replacement):
        new = code[:position] + replacement + code[position + length:]
        if new != code and (operator, new) not in found:
            found.append((operator, new))

    def operand_before(index):
        before = code[:index].rstrip(" ")
        return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'$")

    swaps = {"==": ("eq", "!="), "!=": ("eq", "=="), "&&": ("logic", "||"), "||": ("logic", "&&")}
    index = start
    while index < end:
        three, two, char, select = code[index:index + 3], code[index:index + 2], code[index], level[index][1] > 0
        step = 1
        if own[0] <= index < own[1]:
            pass
        elif three in ("===", "!==", "<<<", ">>>"):
            step = 3
        elif two in swaps:
            add(swaps[two][0], index, 2, swaps[two][1])
            step = 2
        elif two in ("<<", ">>", "->", "+:", "-:", "++", "--", "::", "|=", "&="):
            step = 2
        elif two in ("<=", ">="):
            if not select:
                add("relational", index, 2, two[0])
            step = 2
        elif char in "<>" and not select:
            add("relational", index, 1, char + "=")
        elif char in "&|" and code[index - 1] != "~" and operand_before(index):
            add("bitwise", index, 1, "|" if char == "&" else "&")
        elif char in "+-" and not select and operand_before(index):
            add("arith", index, 1, "-" if char == "+" else "+")
            term = operand_end(code, index + 1)
            if term is not None and term <= end:
                add("drop_term", index, term - index, "")
        elif char == "!" and operand_end(code, index + 1) is not None:
            add("negation", index, 1, "")
        elif char == "~" and code[index + 1:index + 2] not in ("&", "|", "^") \
                and operand_end(code, index + 1) is not None:
            add("negation", index, 1, "")
        index += step

    # Constants
    text = code[start:end]
    for match in re.finditer(r"(?<![\w'])1'b([01])\b", text):
        add("const_bit", start + match.start(), 4, "1'b0" if match.group(1) == "1" else "1'b1")
    for match in re.finditer(r"(?<![\w'])'([01])(?![\w'])", text):
        add("const_fill", start + match.start(), 2, "'1" if match.group(1) == "0" else "'0")
    if re.search(r"==|!=|<|>", text):
        for match in re.finditer(r"(?<![\w'$.])(\d+)(?![\w'.])", text):
            if level[start + match.start()][1] == 0:
                add("off_by_one", start + match.start(), len(match.group(1)), str(int(match.group(1)) + 1))

    # Inverted condition of an if, or of a ternary select
    opening = re.search(r"\bif\s*\(", code)
    if opening and is_condition(code):
        close = closing(code, opening.end() - 1)
        if close:
            add("condition", 0, len(code), f"{code[:opening.end()]}!({code[opening.end():close - 1]}){code[close - 1:]}")
    elif not is_condition(code):
        marks = [i for i in range(start, end) if code[i] == "?" and level[i] == (0, 0, 0)]
        condition = code[start:marks[0]] if marks else ""
        if condition.strip() and nesting(condition + " ")[-1] == (0, 0, 0) \
                and all(min(depth) >= 0 for depth in nesting(condition + " ")):
            lead = len(condition) - len(condition.lstrip())
            add("condition", 0, len(code), f"{code[:start]}{condition[:lead]}!({condition.strip()}) {code[marks[0]:]}")
    return found


def changed_lines(root, since, path):
    """Lines of the file as it is now that differ from the revision"""
    diff = subprocess.run(["git", "-C", str(root), "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(match.group(1))
        lines |= set(range(first, first + (1 if match.group(2) is None else int(match.group(2)))))
    return lines


def draw(args):
    root, table = Path(args.root), Path(args.table)
    if not args.seed.strip():
        sys.exit("error: a draw needs a named seed")
    rows, _ = read_table(table)
    removed, _ = read_table(args.removed)
    units, _ = read_table(args.units)
    taken = {(row["file"], row["old"]) for row in rows + removed}
    next_id = max(int(row["id"][1:]) for row in rows + removed) + 1
    exists = {}

    def target(test):
        if test not in exists:
            exists[test] = subprocess.run(["make", "-C", str(root), "-n", test], capture_output=True).returncode == 0
        return exists[test]

    # Candidate lines of each unit, among the lines given
    pool = {}
    for spec in args.files:
        name, _, given = spec.partition(":")
        unit = next((unit for unit in units if any(fnmatch.fnmatch(name, pattern)
                                                  for pattern in unit["files"].split(","))), None)
        if unit is None or not (root / "rtl" / name).exists():
            sys.exit(f"error: {name} is not in rtl/ or belongs to no unit of {args.units}")
        wanted = changed_lines(root, args.since, f"rtl/{name}") if args.since else None
        if given:
            ranges = [[int(number) for number in part.split("-")] for part in given.split(",")]
            lines = {line for first, *last in ranges for line in range(first, (last or [first])[0] + 1)}
            wanted = lines if wanted is None else wanted & lines
        pool.setdefault(unit["unit"], (unit, []))[1].extend(
            (name, line, code, nucleotide) for line, code, nucleotide in candidates(root / "rtl" / name)
            if (wanted is None or line in wanted) and (name, code) not in taken and mutations(code))

    # Half of each unit's rows on control lines, the rest on datapath lines
    random_source, new_rows = random.Random(args.seed), []
    for name in sorted(pool):
        unit, lines = pool[name]
        control = [line for line in lines if line_class(line[2]) == "control"]
        datapath = [line for line in lines if line_class(line[2]) == "datapath"]
        count = min(args.count, len(lines))
        share = min(len(control), max((count + 1) // 2, count - len(datapath)))
        hints = [hint.split(":", 1) for hint in unit["hints"].split(",") if ":" in hint]
        for kind, picked in (("control", random_source.sample(control, share)),
                             ("datapath", random_source.sample(datapath, count - share))):
            for file_name, line, code, nucleotide in picked:
                operator, new = random_source.choice(mutations(code))
                words = set(re.findall(r"[a-z0-9]+", code.lower()))
                test = next((test for word, test in hints if word in words and target(test)), unit["test"])
                test = test.replace("protein", "nucleotide") if nucleotide else test
                if not target(test):
                    sys.exit(f"error: {name} names test {test}, which is no make target")
                new_rows.append([f"m{next_id:02d}", name, kind, file_name, str(line), operator, code, new, test, ""])
                next_id += 1
    if not new_rows:
        sys.exit("error: no candidate line among the lines given")

    since = f" since {args.since}" if args.since else ""
    with table.open("a") as stream:
        stream.write(f"# draw seed: {args.seed}, {new_rows[0][0]} to {new_rows[-1][0]} on lines changed{since} "
                     f"in {' '.join(args.files)}\n")
        for row in new_rows:
            stream.write("\t".join(row) + "\n")
            print(f"{row[0]} {row[1]} {row[2]} {row[3]}:{row[4]} {row[5]}: {row[7]}")
    print(f"mutants-draw: {len(new_rows)} added, {len(rows) + len(new_rows)} rows in {table}")
    return 0


# Follow

def track(root, table, row):
    """Where the row's line went since the table was last committed, by git's diff of its file."""
    def git(*command):
        return subprocess.run(["git", "-C", str(root), *command], capture_output=True, text=True)

    base = git("log", "-1", "--format=%H", "--", str(table)).stdout.strip()
    path, number = f"rtl/{row['file']}", int(row["line"])
    before = git("show", f"{base}:{path}")
    if not base or before.returncode != 0:
        return None
    old_lines = before.stdout.split("\n")
    if number > len(old_lines) or old_lines[number - 1].strip() != row["old"]:
        return None
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@",
                            git("diff", "-U0", base, "--", path).stdout, re.M):
        start = int(hunk.group(1))
        removed, added = (1 if count is None else int(count) for count in hunk.group(2, 3))
        if removed == 0:
            shift += added if start < number else 0
        elif start <= number < start + removed:
            return None
        elif start + removed <= number:
            shift += added - removed
    return number + shift


def follow(args):
    rows, _ = read_table(args.table)
    moved, gone = {}, []
    for row in rows:
        line = locate(Path(args.root) / "rtl", row, track(args.root, args.table, row))
        if line is None:
            gone.append(row["id"])
        elif line != int(row["line"]):
            moved[row["id"]] = (row["line"], str(line))
    if moved:
        lines = Path(args.table).read_text().split("\n")
        for index, text in enumerate(lines):
            fields = text.split("\t")
            if fields[0] in moved and fields[4] == moved[fields[0]][0]:
                lines[index] = "\t".join(fields[:4] + [moved[fields[0]][1]] + fields[5:])
        Path(args.table).write_text("\n".join(lines))
    for row_id, (old, new) in moved.items():
        print(f"moved {row_id} from line {old} to {new}")
    for row_id in gone:
        print(f"error: the line of {row_id} is gone or not found once, move the row to removed.tsv "
              "with the reason if it is gone")
    print(f"mutants-follow: {len(moved)} moved, {len(gone)} gone, {len(rows)} rows")
    return 1 if gone else 0


# Copy for a miter

def equiv_copy(args):
    """The unit's file with the row applied and the row id appended to its module's name,
    so that a miter elaborates both copies side by side."""
    row = next((row for row in read_table(args.table)[0] if row["id"] == args.id), None)
    line = locate(args.rtl, row) if row else None
    if line is None:
        sys.exit(f"error: {args.id} is not in the table or its line is not in {args.rtl}")
    module = Path(row["file"]).stem
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_{args.id}",
                          mutated_text(Path(args.rtl) / row["file"], row, line), count=1, flags=re.M)
    if count != 1:
        sys.exit(f"error: {row['file']} has no module {module}")
    (Path(args.out) / f"{module}_{args.id}.sv").write_text(text)
    print(f"{args.id}: {row['file']}:{line} {row['new']}")
    return 0


# Run

def binary_key(test):
    """Tests that share a simulator"""
    match = re.match(r"top_(protein|nucleotide)_", test)
    return f"top_{match.group(1)}" if match else test.split(".", 1)[0]


def copy_tree(root, destination):
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    for name in COPIED:
        if (root / name).is_dir():
            shutil.copytree(root / name, destination / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif (root / name).exists():
            shutil.copy2(root / name, destination / name)


def apply_row(slot, pristine, row=None, line=None):
    """Restore the slot's rtl/ and apply one row at its located line."""
    for path in (slot / "rtl").rglob("*"):
        original = pristine / path.relative_to(slot)
        if path.is_file() and original.read_bytes() != path.read_bytes():
            shutil.copy2(original, path)
    if row:
        target = slot / "rtl" / row["file"]
        target.write_text(mutated_text(target, row, line))


def make_graph(folder):
    """Prerequisites of every target, from the make database"""
    text = subprocess.run(MAKE + ["-pq", "help"], cwd=folder, capture_output=True, text=True).stdout
    graph = {}
    for match in re.finditer(r"^([^#\s][^:=\n]*):(?![:=])([^=\n]*)$", text.split("\n# Files\n", 1)[-1], re.M):
        graph.setdefault(match.group(1).strip(), []).extend(match.group(2).replace("|", " ").split())
    return graph


def runs_and_simulators(graph, test):
    """How many targets under a test record a run each, and the simulators they need"""
    runs, simulators, pending = 0, set(), [test]
    while pending:
        needs = graph.get(pending.pop(), [])
        steps = [need for need in needs if "/" not in need]
        simulators |= {need for need in needs if need.startswith("build/")}
        pending += steps
        runs += not steps
    return runs, sorted(simulators)


class JobServer:
    """The job slots of the make that started the runner, or else one per core. The
    runner's own slot goes to one of its makes at a time."""

    def __init__(self, work):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        path = match.group(1) if match else str(work / "jobserver")
        if not match:
            Path(path).unlink(missing_ok=True)
            os.mkfifo(path)
        self.fd = os.open(path, os.O_RDWR)
        if not match:
            os.write(self.fd, b"+" * ((os.cpu_count() or 1) - 1))
        self.flags = f"-j --jobserver-auth=fifo:{path}"
        self.free, self.lock = True, threading.Lock()

    def make(self, folder, arguments, environment, wall_limit):
        """make's status, or None after the wall-clock limit"""
        with self.lock:
            token, self.free = (b"" if self.free else None), False
        token = os.read(self.fd, 1) if token is None else token
        try:
            with (folder / "make.log").open("a") as log:
                process = subprocess.Popen(MAKE + arguments, cwd=folder, env=dict(environment, MAKEFLAGS=self.flags),
                                           stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
                try:
                    return process.wait(timeout=wall_limit)
                except subprocess.TimeoutExpired:
                    # The whole group goes, or the simulator would outlive make
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return None
        finally:
            if token:
                os.write(self.fd, token)
            else:
                with self.lock:
                    self.free = True


def seed_logs(results, test):
    name, _, seed = test.partition(".")
    return sorted(log for log in (results / name).glob("*.log") if log.stem.endswith(seed))


def ended(log):
    return log.with_suffix(".pass").exists() or log.with_suffix(".fail").exists()


def walltime(log):
    match = WALLTIME.search(log.read_text(errors="replace"))
    return float(match.group(1)) if match else None


def outcome(folder, test, code):
    """killed, survived, or why the run gave no verdict. A wall-clock time-out and a
    build error are never kills, and a failed run counts only with a failed check."""
    logs = seed_logs(folder / "build" / "results", test)
    failed = [log for log in logs if log.with_suffix(".fail").exists()]
    if code is None or not logs:
        return "timeout" if code is None else "no build"
    if code == 0 and not failed:
        return "survived"
    return "killed" if any(KILL_LINE.search(log.read_text(errors="replace")) for log in failed) else "no verdict"


def prove_equivalent(slot, row, environment):
    """None when every task of the row's sby miter passes, else why not. The slot's
    rtl/ holds the mutant, so the miter reads the unchanged sources from the pristine copy."""
    name, target = row["status"].split(":", 1)[1].strip(), f"mutant_equiv_{row['id']}"
    if not (slot / "dv" / "mutants" / "equiv" / name).exists():
        return f"its sby file {name} is missing"
    with (slot / "equiv.log").open("w") as log:
        code = subprocess.run(MAKE + [f"MUTANT_EQUIV_RTL={slot.parent / 'pristine' / 'rtl'}", target], cwd=slot,
                              env=environment, stdout=log, stderr=subprocess.STDOUT).returncode
    verdicts = set(re.findall(rf"^(\S+) {target} ", (slot / "equiv.log").read_text(errors="replace"), re.M))
    return None if code == 0 and verdicts == {"PASS"} else "sby did not prove it equivalent"


def select_rows(args, rows):
    """A known survivor runs only under --known, and a row whose test is not in make
    test waits unless it is chosen by id."""
    for row in rows:
        if row["status"].startswith("known:") and not args.known:
            print(f"known      {row['id']} {row['unit']} {row['file']}:{row['line']} {row['status']}")
    rows = [row for row in rows if row["status"].startswith("known:") == args.known]
    if args.units.strip():
        rows = [row for row in rows if row["unit"] in re.split(r"[,\s]+", args.units)]
    if args.ids.strip():
        return [row for row in rows if row["id"] in re.split(r"[,\s]+", args.ids)]
    if args.ci_tests is not None:
        for row in rows:
            if row["test"].split(".", 1)[0] not in args.ci_tests.split():
                print(f"waiting    {row['id']} {row['test']} is not in make test yet")
        rows = [row for row in rows if row["test"].split(".", 1)[0] in args.ci_tests.split()]
    return rows


def run(args):
    root, work, table = Path(args.root).resolve(), Path(args.work).resolve(), Path(args.table)
    rows, fields = read_table(table) if table.exists() else ([], [])
    problem = check_table(rows, fields)
    if problem:
        sys.exit(f"error: {table}: {problem}")

    # The project table runs only as committed, so no row changes after its run
    if table.resolve() == root / "dv" / "mutants" / "mutants.tsv" and (root / ".git").exists() \
            and subprocess.run(["git", "-C", str(root), "status", "--porcelain", "--", str(table)],
                               capture_output=True, text=True).stdout.strip():
        sys.exit(f"error: commit {table} before running it")
    rows = select_rows(args, rows)
    if not rows:
        sys.exit("error: no rows selected")

    # Pristine copy, each row's line found by its old text, and each test's runs and simulators
    work.mkdir(parents=True, exist_ok=True)
    pristine = work / "pristine"
    copy_tree(root, pristine)
    lines = {row["id"]: locate(pristine / "rtl", row) for row in rows}
    for row in rows:
        if lines[row["id"]] is None:
            sys.exit(f"error: {row['id']}: {row['file']} no longer has the line {row['old']}. "
                     "Move the row to removed.tsv with the reason.")
        if lines[row["id"]] != int(row["line"]):
            print(f"moved      {row['id']} {row['file']}:{row['line']} is now line {lines[row['id']]}")
    graph = make_graph(pristine)
    tests = {test: runs_and_simulators(graph, test) for test in {row["test"] for row in rows}}

    # Every copy builds at the same relative paths, so the generated C++ is the same
    # text and one compiler cache serves them all. A cache given in the environment is
    # kept, so that CI's test builds at those paths fill it for the copies.
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache",
                           CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
        environment.setdefault("CCACHE_DIR", str(work / "ccache"))
        environment.setdefault("CCACHE_BASEDIR", str(work))
        environment.setdefault("CCACHE_MAXSIZE", "4G")
    jobs, slots, lock = JobServer(work), queue.Queue(), threading.Lock()
    for index in range(max(1, args.jobs)):
        copy_tree(root, work / f"slot{index}")
        slots.put(work / f"slot{index}")
    logs = work / "logs"
    shutil.rmtree(logs, ignore_errors=True)
    logs.mkdir()
    flags = [f"MUTANT_VL_FLAGS={args.vl_flags}", f"COVERAGE={args.coverage}"]

    def say(text):
        with lock:
            print(text, flush=True)

    # A simulator left from an earlier row is older than the restored sources, so it goes
    def fresh(folder):
        shutil.rmtree(folder / "build" / "results", ignore_errors=True)
        (folder / "make.log").unlink(missing_ok=True)
        for binary in (folder / "build").glob("*/V*"):
            if binary.is_file() and binary.suffix == "" and os.access(binary, os.X_OK):
                binary.unlink()
        return time.time() - 1

    def keep_logs(folder, name, since):
        (logs / name).mkdir(parents=True, exist_ok=True)
        if (folder / "make.log").exists():
            shutil.copy2(folder / "make.log", logs / name / "make.log")
        for log in (folder / "build").glob("*/build.log"):
            if log.stat().st_mtime >= since:
                shutil.copy2(log, logs / name / f"{log.parent.name}.build.log")
        for log in (folder / "build" / "results").rglob("*.log"):
            shutil.copy2(log, logs / name / log.name)

    # Baselines: each test passes on the unchanged copy first. The seeds of a make test
    # of the same tree and flags stand in for a run of the runner's own, and the rows
    # take them as they come in.
    results = Path(args.baseline) if args.baseline and not args.vl_flags else None
    newest = max(path.stat().st_mtime for path in pristine.rglob("*") if path.is_file())
    baselines = {}

    def in_make_test(test):
        """Whether make test runs the test with the runner's coverage setting, once it has
        started it and so built its simulator"""
        while results:
            listed = (results / "tests").read_text().split() if (results / "tests").exists() else None
            setting = (results / "coverage").read_text().strip() if (results / "coverage").exists() else "0"
            if listed is not None and (test.split(".", 1)[0] not in listed or setting != args.coverage):
                return False
            if seed_logs(results, test) or (results / "finished").exists():
                return True
            time.sleep(5)
        return False

    def from_make_test(test):
        """Seed logs of make test once every run has ended, "failed", or None when they
        ran on older sources"""
        while not (results / "finished").exists():
            done = [log for log in seed_logs(results, test) if ended(log)]
            if len(done) >= tests[test][0] or any(log.with_suffix(".fail").exists() for log in done):
                break
            time.sleep(5)
        found = seed_logs(results, test)
        if not found or not all(log.with_suffix(".pass").exists() for log in found):
            return "failed"
        return found if min(log.stat().st_mtime - (walltime(log) or 0) for log in found) >= newest else None

    def baseline(group):
        """Each test's passed seed logs, from make test or else from a run of the runner's
        own, in a copy that builds the group's simulator into the cache first"""
        own = []
        for test in group:
            found = from_make_test(test) if in_make_test(test) else None
            if found is None:
                own.append(test)
                continue
            say(f"baseline {test}: {'failed' if found == 'failed' else 'passed'} in make test")
            baselines[test] = None if found == "failed" else found
        if own:
            copy = work / f"baseline-{binary_key(own[0])}"
            copy_tree(root, copy)
            since = fresh(copy)
            code = jobs.make(copy, flags + ["-k", "TEST_TIMEOUT=3600", *own], environment, 2 * args.build_limit)
            keep_logs(copy, copy.name, since)
            for test in own:
                passed = outcome(copy, test, code) == "survived"
                say(f"baseline {test}: {'passed' if passed else 'failed'}")
                baselines[test] = seed_logs(copy / "build" / "results", test) if passed else None

    # A row builds its simulator once the unchanged one is in the cache, and runs its
    # test once the baseline has passed. Its seeds stop at the first failure, and each
    # may take twenty times the longest seed of the baseline (at least 120 s), because
    # a fault that slows the block runs on to the cycle watchdog (2,000,000 cycles
    # against about 134,000 in a seed of top_protein_search).
    outcomes, proofs = {}, {}

    def mutant(row, ready):
        test, where = row["test"], f"{row['file']}:{lines[row['id']]}"
        runs, simulators = tests[test]
        if not in_make_test(test):
            ready.result()
        slot = slots.get()
        try:
            apply_row(slot, pristine, row, lines[row["id"]])
            since = fresh(slot)
            code = jobs.make(slot, flags + simulators, environment, args.build_limit) if simulators else 0
            built = time.time() - since
            ready.result()
            if code != 0:
                status = "no build" if code is not None else "timeout"
            elif not baselines[test]:
                status = "no baseline"
            else:
                times = [walltime(log) for log in baselines[test]]
                limit = max(120, int(20 * max(times))) if None not in times else 900
                code = jobs.make(slot, flags + ["MUTANT_SERIAL=1", f"TEST_TIMEOUT={limit}", test], environment,
                                 args.build_limit + runs * limit)
                status = outcome(slot, test, code)
            keep_logs(slot, row["id"], since)
            if status == "survived" and row["status"].startswith("equivalent:"):
                proofs[row["id"]] = prove_equivalent(slot, row, environment)
            outcomes[row["id"]] = status
            say(f"{status:10s} {row['id']} {row['unit']} {where} {row['operator']} "
                f"({test}, {time.time() - since:.0f} s, build {built:.0f} s)")
        finally:
            apply_row(slot, pristine)
            slots.put(slot)

    # Each row waits in a thread of its own and holds no slot while its simulator is
    # built elsewhere. The rows of the longest builds go first.
    groups = {}
    for test in sorted(tests):
        groups.setdefault(binary_key(test), []).append(test)
    rank = {key: BUILD_ORDER.index(key) if key in BUILD_ORDER else len(BUILD_ORDER) for key in groups}
    started = time.time()
    with ThreadPoolExecutor(max_workers=len(rows) + len(groups)) as pool:
        ready = {key: pool.submit(baseline, groups[key]) for key in sorted(groups, key=rank.get)}
        for future in [pool.submit(mutant, row, ready[binary_key(row["test"])])
                       for row in sorted(rows, key=lambda row: rank[binary_key(row["test"])])]:
            future.result()

    # Summary
    problems = []
    for row in rows:
        status, accepted = outcomes[row["id"]], row["status"].split(":", 1)
        if status == "survived" and accepted[0] == "waived":
            print(f"{row['id']} survived, {row['status']}")
        elif status == "survived" and accepted[0] == "equivalent" and proofs[row["id"]] is None:
            print(f"{row['id']} survived, proved equivalent by {accepted[1].strip()}")
        elif status == "survived":
            problems.append(f"{row['id']} survived and {proofs.get(row['id']) or row['status']}" if row["status"]
                            else f"{row['id']} survived: {row['test']} misses {row['file']}:{lines[row['id']]} "
                                 f"{row['new']}")
        elif status == "no build":
            problems.append(f"{row['id']} does not build, move it to removed.tsv with the reason")
        elif status == "no baseline":
            problems.append(f"{row['id']} not run, because {row['test']} fails on the unchanged copy")
        elif status != "killed":
            problems.append(f"{row['id']} {status}, which is no kill (logs in {logs / row['id']})")
    for line in problems:
        print(line)
    counts = {status: list(outcomes.values()).count(status) for status in set(outcomes.values())}
    others = "".join(f", {counts[k]} {k}" for k in ("no build", "timeout", "no verdict", "no baseline") if k in counts)
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived{others} "
          f"in {time.time() - started:.0f} s on {args.jobs} slots")
    broken = sorted(test for test in tests if test in baselines and not baselines[test])
    if broken:
        print(f"error: baseline fails for {' '.join(broken)}, its rows were not run")
    return 1 if problems or broken else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--table", required=True)
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("run", help="run rows, each on its own copy of rtl/")
    command.add_argument("--work", required=True, help="build folder for copies, logs and the cache")
    command.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    command.add_argument("--units", default="", help="units, all when empty")
    command.add_argument("--ids", default="", help="row ids, all when empty")
    command.add_argument("--build-limit", type=int, default=3600, help="seconds for one build, against a hung tool")
    command.add_argument("--baseline", default="", help="results folder of a make test of this tree")
    command.add_argument("--vl-flags", default="", help="Verilator flags added to every build")
    command.add_argument("--coverage", default="0", choices=["0", "1"], help="COVERAGE setting of every build")
    command.add_argument("--known", action="store_true", help="run only the known survivors")
    command.add_argument("--ci-tests", default=None, help="tests of make test")
    command = commands.add_parser("draw", help="append rows drawn on the given lines, half in control logic")
    command.add_argument("--seed", required=True, help="name of the draw, recorded in the table")
    command.add_argument("--removed", required=True)
    command.add_argument("--units", required=True)
    command.add_argument("--since", default="", help="only lines changed since this revision")
    command.add_argument("--count", type=int, default=2, help="rows per unit")
    command.add_argument("files", nargs="+", help="files in rtl/, each with optional lines (uv_regs.sv:10-20,31)")
    commands.add_parser("follow", help="update the line of every row whose line moved")
    command = commands.add_parser("equiv-copy", help="write a row's mutated module for its miter")
    command.add_argument("--id", required=True)
    command.add_argument("--rtl", required=True, help="unchanged rtl/ folder")
    command.add_argument("--out", required=True, help="folder for the mutated copy")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "follow": follow, "equiv-copy": equiv_copy}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
