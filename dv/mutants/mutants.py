#!/usr/bin/env python3
"""Mutant table of the RTL: draw rows, follow moved lines, run rows against their tests."""

import argparse
import csv
import glob
import hashlib
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "status"]
REMOVED_COLUMNS = COLUMNS + ["reason"]
OPERATORS = ["eq", "logic", "bitwise", "arith", "relational", "condition", "const_bit",
             "const_fill", "drop_term", "off_by_one", "negation"]

DECLARATIONS = set("logic wire reg bit byte int integer localparam parameter typedef genvar input output "
                   "inout import function task module endmodule package endpackage struct enum "
                   "automatic".split())
CONTROL_WORDS = set("state valid ready start done stop busy idle enable en advance count cnt pending halt "
                    "halted last first grant gnt pick sel flush abort err error full empty armed settled "
                    "beat ptr head tail bad irq resume kill hold stall push pop credit take accept fire "
                    "end stopped started".split())
KEYWORDS = set("assign if else begin end case unique priority default return inside or and not".split())
SUFFIXES = {"q", "d", "o", "i", "n", "ni"}
TABLE_HEADER = """\
# Mutant table. These are deliberate test bugs: mutants.py applies each row to a
# copy of rtl/ in the build folder, never to the product, and only appends rows.
# A row leaves only when it does not build or its logic is gone, and then moves to
# removed.tsv with the reason. The status column is empty, "waived: <reason>" (two
# rows at most), "equivalent: <eqy file in dv/mutants/eqy or sby miter in
# dv/mutants/equiv>" or "known: <reason>".
"""

# Everything a test build reads from the repository
COPIED = ["Makefile", "rtl", "dv", "lint", "syn", "formal"]

# A failed check prints FAIL, an assertion %Error, the cycle watchdog %Fatal
KILL_LINE = re.compile(r"^(%Error|%Fatal|\[[0-9]+\] %Error|(\[[0-9]+\] )?FAIL )", re.MULTILINE)
WALLTIME = re.compile(r"walltime ([0-9.]+) s")


# Candidate lines

def depths(code):
    """Nesting of (), [] and {} before each character."""
    result, level = [], [0, 0, 0]
    for char in code:
        if char in ")]}":
            level[")]}".index(char)] -= 1
        result.append(tuple(level))
        if char in "([{":
            level["([{".index(char)] += 1
    return result


def closing(code, start):
    if start >= len(code) or code[start] not in "([{":
        return None
    stack = []
    for index in range(start, len(code)):
        if code[index] in "([{":
            stack.append(")]}"["([{".index(code[index])])
        elif stack and code[index] == stack[-1]:
            stack.pop()
            if not stack:
                return index + 1
    return None


def is_condition(code):
    return re.match(r"(end\s+)?(else\s+)?if\s*\(|(unique\s+|priority\s+)?case\s*\(", code) is not None


def assignment(code):
    """Span of the statement's own assignment operator."""
    level = depths(code)
    index = 0
    while index < len(code):
        two = code[index:index + 2]
        before = code[index - 1] if index > 0 else " "
        if level[index] == (0, 0, 0):
            if two in ("<=", "+=", "-=", "|=", "&=", "^=") and before not in "<>=!":
                return index, index + 2
            if code[index] == "=" and two != "==" and before not in "<>=!+-|&^":
                return index, index + 1
            if two == "==":
                index += 1
        index += 1
    return None


def region(code):
    """Part of a line that faults may touch: the condition or the right-hand side."""
    if is_condition(code):
        return code.index("("), len(code)
    match = re.match(r"\s*return\b", code)
    if match:
        return match.end(), len(code)
    span = assignment(code)
    return (span[1], len(code)) if span else None


def line_class(code):
    if is_condition(code):
        return "control"
    span = assignment(code)
    if span is None:
        return "datapath"
    lhs = re.sub(r"^(assign|default\s*:|[A-Za-z_][\w']*(\([^)]*\))?\s*:)\s*", "", code[:span[0]].strip())
    lhs = re.sub(r"\[[^\]]*\]", "", lhs).strip().split(".")[-1]
    words = [word for word in lhs.lower().split("_") if word]
    while words and words[-1] in SUFFIXES:
        words.pop()
    return "control" if any(word in CONTROL_WORDS for word in words) else "datapath"


def candidates(path, name):
    """(file, line, text, class, nucleotide only) of every line that the draw may pick."""
    found, stack, block, header, skip, ifdef, macro = [], [], False, False, 0, 0, 0
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        labels = list(stack)
        for match in re.finditer(r"\bbegin\b(?:\s*:\s*(\w+))?|\bend\b", raw.split("//")[0]):
            if match.group(0).startswith("begin"):
                stack.append(match.group(1) or "")
            elif stack:
                stack.pop()

        # Comments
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

        # Preprocessor lines, macro calls and synthesis-off code
        if code.startswith("`"):
            directive = code.split()[0]
            if directive in ("`ifdef", "`ifndef"):
                ifdef += 1
                if not skip and "SYNTHESIS" in code and directive == "`ifndef":
                    skip = ifdef
            elif directive == "`endif":
                skip = 0 if skip == ifdef else skip
                ifdef -= 1
            elif directive == "`else" and skip == ifdef:
                skip = 0
            elif directive not in ("`include", "`define", "`undef", "`timescale", "`default_nettype"):
                macro = code.count("(") - code.count(")")
            continue
        if macro > 0:
            macro += code.count("(") - code.count(")")
            continue
        if skip:
            continue

        # Module header
        if re.match(r"module\b", code):
            header = True
        if header:
            header = not code.startswith(");")
            continue

        # Declarations, lines with a comment, loops, port connections and strings
        word = re.match(r"[A-Za-z_]\w*", code)
        if word and word.group(0) in DECLARATIONS:
            continue
        if code != raw.strip() or re.match(r"for\s*\(", code) or code.startswith(".") or '"' in code:
            continue
        if re.match(r"[A-Za-z_]\w*(::\w+)?\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*=", code) and not code.startswith("assign"):
            continue
        span = region(code)
        if span is None:
            continue

        # A condition on parameters only is an elaboration choice
        if is_condition(code):
            names = re.findall(r"(?<![\w'.$])[A-Za-z_]\w*", code[span[0]:closing(code, span[0]) or span[1]])
            if not any(re.fullmatch(r"[a-z][a-z0-9_]*", n) and n not in KEYWORDS for n in names):
                continue
        found.append((name, number, code, line_class(code), any("nuc" in label.lower() for label in labels)))
    return found


# Fault operators

def operand_end(code, start):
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
                field = re.match(r"\.[A-Za-z_]\w*", code[index:])
                if not field:
                    return None
                index += field.end()
            else:
                index = closing(code, index)
                if index is None:
                    return None
        return index
    return closing(code, index) if index < len(code) and code[index] in "({" else None


def previous(code, index):
    stripped = code[:index].rstrip(" ")
    return stripped[-1] if stripped else ""


def mutations(code):
    """(operator, new text) of every fault that applies to a candidate line, in the draw's order."""
    span = region(code)
    if span is None:
        return []
    start, end = span
    level = depths(code)
    own = assignment(code)
    own = range(own[0], own[1]) if own else range(0)
    found = []

    def add(operator, position, length, replacement):
        new = code[:position] + replacement + code[position + length:]
        if new != code and (operator, new) not in found:
            found.append((operator, new))

    def operand_before(index):
        char = previous(code, index)
        return char.isalnum() or char in "_)]}'$"

    swaps = {"==": ("eq", "!="), "!=": ("eq", "=="), "&&": ("logic", "||"), "||": ("logic", "&&")}
    index = start
    while index < end:
        three, two, char = code[index:index + 3], code[index:index + 2], code[index]
        in_select = level[index][1] > 0
        if index in own:
            step = 1
        elif three in ("===", "!==", "<<<", ">>>"):
            step = 3
        elif two in swaps:
            add(swaps[two][0], index, 2, swaps[two][1])
            step = 2
        elif two in ("<<", ">>", "->", "+:", "-:", "++", "--", "::"):
            step = 2
        elif two in ("<=", ">="):
            if not in_select:
                add("relational", index, 2, two[0])
            step = 2
        else:
            step = 1
            if char in "<>" and not in_select:
                add("relational", index, 1, char + "=")
            elif char in "&|" and code[index - 1:index] != "~" and operand_before(index):
                add("bitwise", index, 1, "|" if char == "&" else "&")
            elif char in "+-" and not in_select and operand_before(index):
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

    # Inverted condition of an if or of a ternary select
    if_match = re.search(r"\bif\s*\(", code)
    if is_condition(code) and if_match:
        open_index = if_match.end() - 1
        close_index = closing(code, open_index)
        if close_index is not None:
            add("condition", 0, len(code), code[:open_index + 1] + "!(" + code[open_index + 1:close_index - 1]
                + ")" + code[close_index - 1:])
    elif not is_condition(code):
        marks = [i for i in range(start, end) if code[i] == "?" and level[i] == (0, 0, 0)]
        condition = code[start:marks[0]] if marks else ""
        if condition.strip() and depths(condition + " ")[-1] == (0, 0, 0) \
                and all(min(d) >= 0 for d in depths(condition + " ")):
            lead = len(condition) - len(condition.lstrip())
            add("condition", 0, len(code), code[:start] + condition[:lead] + "!(" + condition.strip() + ") "
                + code[marks[0]:])
    return found


# Tables

def read_table(path):
    path = Path(path)
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")] \
        if path.exists() else []
    if not lines:
        return [], []
    reader = csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    return [{key: value or "" for key, value in row.items()} for row in reader], reader.fieldnames


def locate(rtl, row, tracked=None):
    """Line number of a row's old text: the line that git tracks it to, else its own
    line, else the only line that reads the same. Several equal lines give no answer."""
    source = Path(rtl) / row["file"]
    if not source.exists():
        return None
    lines = [line.strip() for line in source.read_text().split("\n")]
    number = int(row["line"])
    if tracked and tracked <= len(lines) and lines[tracked - 1] == row["old"]:
        return tracked
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return matches[0] if len(matches) == 1 else None


def track(root, table, row):
    """Where the row's line went since the table was last committed, by git's diff of its file."""
    def git(*command):
        return subprocess.run(["git", "-C", str(root), *command], capture_output=True, text=True)

    base = git("log", "-1", "--format=%H", "--", str(table)).stdout.strip()
    path = f"rtl/{row['file']}"
    number = int(row["line"])
    before = git("show", f"{base}:{path}")
    if not base or before.returncode != 0:
        return None
    old_lines = before.stdout.split("\n")
    if number > len(old_lines) or old_lines[number - 1].strip() != row["old"]:
        return None
    shift = 0
    diff = git("diff", "-U0", base, "--", path).stdout
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(hunk.group(1))
        removed = 1 if hunk.group(2) is None else int(hunk.group(2))
        added = 1 if hunk.group(3) is None else int(hunk.group(3))
        if removed == 0:
            shift += added if start < number else 0
        elif start <= number < start + removed:
            return None
        elif start + removed <= number:
            shift += added - removed
    return number + shift


def make_target_exists(root, target):
    return subprocess.run(["make", "-C", str(root), "-n", target], capture_output=True).returncode == 0


# Draw

def shuf(items, count, key, scratch):
    """shuf with a random source that depends on the key only."""
    source = Path(scratch) / hashlib.sha256(key.encode()).hexdigest()[:16]
    with source.open("wb") as stream:
        for block in range(16384):
            stream.write(hashlib.sha256(f"{key}/{block}".encode()).digest())
    listing = Path(scratch) / "items"
    listing.write_text("".join(f"{item}\n" for item in items))
    return subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                          check=True, capture_output=True, text=True).stdout.splitlines()


def draw(args):
    root, table = Path(args.root), Path(args.table)
    text = table.read_text() if table.exists() else ""
    seeds = re.findall(r"^# draw seed: (.*)$", text, re.MULTILINE)
    if seeds and seeds[0].strip() != args.seed:
        sys.exit(f"error: {table} was drawn with seed {seeds[0].strip()}, not {args.seed}")
    rows, fields = read_table(table)
    removed, removed_fields = read_table(args.removed)
    if rows and fields != COLUMNS or removed and removed_fields != REMOVED_COLUMNS:
        sys.exit("error: the mutant tables do not have the expected columns")
    taken = {(row["file"], row["old"]) for row in rows + removed}
    next_id = max([int(row["id"][1:]) for row in rows + removed if row["id"][1:].isdigit()], default=0) + 1
    units, _ = read_table(args.units)
    tests = {}

    def exists(test):
        if test not in tests:
            tests[test] = make_target_exists(root, test)
        return tests[test]

    new_rows = []
    with tempfile.TemporaryDirectory() as scratch:
        for unit in units:
            name = unit["unit"]
            wanted = {kind: int(unit[kind]) - sum(1 for r in rows if r["unit"] == name and r["class"] == kind)
                      for kind in ("control", "datapath")}
            if max(wanted.values()) <= 0:
                continue
            files = sorted({Path(p).name for pattern in unit["files"].split(",")
                            for p in glob.glob(str(root / "rtl" / pattern))})
            if not files:
                print(f"{name}: no sources in rtl/ yet, {sum(wanted.values())} rows wait for them")
                continue
            hints = [hint.partition(":")[::2] for hint in unit["hints"].split(",") if ":" in hint]
            for test in [unit["test"]] + [test for _, test in hints]:
                exists(test)
            if not exists(unit["test"]):
                print(f"{name}: no make target {unit['test']} yet, {sum(wanted.values())} rows wait for it")
                continue

            pool = [c for f in files for c in candidates(root / "rtl" / f, f)
                    if (c[0], c[2]) not in taken and mutations(c[2])]
            places = {f"{c[0]}:{c[1]}": c for c in pool}
            drawn_before = sum(1 for r in rows + removed if r["unit"] == name)
            for kind in ("control", "datapath"):
                if wanted[kind] <= 0:
                    continue
                choices = [place for place, c in places.items() if c[3] == kind]
                if len(choices) < wanted[kind]:
                    sys.exit(f"error: {name} has {len(choices)} {kind} lines, {wanted[kind]} wanted")
                for place in shuf(choices, wanted[kind], f"{args.seed}/{name}/{kind}/{drawn_before}", scratch):
                    file_name, line, code, _, nucleotide = places[place]
                    row_id = f"m{next_id:02d}"
                    next_id += 1
                    faults = mutations(code)
                    pick = int(shuf([str(i) for i in range(len(faults))], 1, f"{args.seed}/{row_id}", scratch)[0])
                    words = set(re.findall(r"[a-z0-9]+", code.lower()))
                    test = next((t for w, t in hints if exists(t) and w in words), unit["test"])
                    if nucleotide:
                        test = test.replace("protein", "nucleotide")
                    if not exists(test):
                        sys.exit(f"error: {name} names test {test}, which is no make target")
                    new_rows.append(dict(zip(COLUMNS, [row_id, name, kind, file_name, str(line), faults[pick][0],
                                                       code, faults[pick][1], test, ""])))

    if not new_rows:
        print(f"mutants-draw: none added, {len(rows)} rows in {table}")
        return 0
    with table.open("a" if rows else "w") as stream:
        if not rows:
            stream.write(TABLE_HEADER + f"# draw seed: {args.seed}\n" + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            stream.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"{row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} "
                  f"{row['operator']}: {row['new']}")
    print(f"mutants-draw: {len(new_rows)} added, {len(rows) + len(new_rows)} rows in {table}")
    return 0


# Follow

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
                fields[4] = moved[fields[0]][1]
                lines[index] = "\t".join(fields)
        Path(args.table).write_text("\n".join(lines))
    for row_id, (old, new) in moved.items():
        print(f"moved {row_id} from line {old} to {new}")
    for row_id in gone:
        print(f"error: the line of {row_id} is gone or not found once, move the row to removed.tsv "
              "with the reason if it is gone")
    print(f"mutants-follow: {len(moved)} moved, {len(gone)} gone, {len(rows)} rows")
    return 1 if gone else 0


# Run

def binary_key(test):
    """Tests that share a simulator binary, which a slot builds once."""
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


def mutated_text(source, row, line):
    """A source file's text with the row's line replaced by its own indent and the new text."""
    lines = Path(source).read_text().split("\n")
    indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
    lines[line - 1] = indent + row["new"]
    return "\n".join(lines)


def apply_row(slot, pristine, row=None, line=None):
    """Restore the slot's rtl/ and apply one row at its located line."""
    for path in (slot / "rtl").rglob("*"):
        original = pristine / path.relative_to(slot)
        if path.is_file() and original.read_bytes() != path.read_bytes():
            shutil.copy2(original, path)
    if row:
        target = slot / "rtl" / row["file"]
        target.write_text(mutated_text(target, row, line))


class JobServer:
    """Job slots that the make of every slot takes its jobs from: those of the make
    that started the runner, or else one per core."""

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

    # The runner's own slot, from the make that started it, goes to one make at a time
    def take(self):
        with self.lock:
            if self.free:
                self.free = False
                return b""
        return os.read(self.fd, 1)

    def give(self, token):
        if token:
            os.write(self.fd, token)
        else:
            with self.lock:
                self.free = True


def run_make(slot, targets, environment, jobs, sim_limit, wall_limit, flags, mutant):
    """Build and run tests in a slot. Gives make's status, or None after the wall-clock limit.
    A mutant's make runs one target at a time and stops at the first failing seed, while its
    simulator's C++ still takes job slots from the job server."""
    shutil.rmtree(slot / "build" / "results", ignore_errors=True)
    for binary in (slot / "build").glob("*/V*"):
        if binary.is_file() and binary.suffix == "" and os.access(binary, os.X_OK):
            binary.unlink()
    command = ["make", "ROOT=.", "BUILD_DIR=build", f"TEST_TIMEOUT={sim_limit}", f"MUTANT_VL_FLAGS={flags}",
               *(["MUTANT_SERIAL=1"] if mutant else ["-k"]), *targets]
    token = jobs.take()
    try:
        with (slot / "make.log").open("w") as log:
            process = subprocess.Popen(command, cwd=slot, env=dict(environment, MAKEFLAGS=jobs.flags), stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                return process.wait(timeout=wall_limit)
            except subprocess.TimeoutExpired:
                # The whole group goes, or the simulator would outlive make
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None
    finally:
        jobs.give(token)


def outcome(slot, test, code):
    """killed, survived, or why the run gave no verdict. A wall-clock time-out and a
    build error are never kills, and a failed run counts only with a failed check."""
    if code is None:
        return "timeout"
    folder = slot / "build" / "results" / test.split(".", 1)[0]
    if not folder.exists() or not list(folder.glob("*.log")):
        return "no build"
    failed = sorted(folder.glob("*.fail"))
    if code == 0 and not failed:
        return "survived"
    for marker in failed:
        if KILL_LINE.search(marker.with_suffix(".log").read_text(errors="replace")):
            return "killed"
    return "no verdict"


def prove_equivalent(slot, row, environment):
    name = row["status"].split(":", 1)[1].strip()
    if name.endswith(".sby"):
        # A miter of the unit and its mutant. The slot's rtl/ holds the mutant,
        # so the unchanged sources come from the pristine copy, and only a PASS
        # of every task counts.
        if not (slot / "dv" / "mutants" / "equiv" / name).exists():
            return f"its sby file {name} is missing"
        target = f"mutant_equiv_{row['id']}"
        command = ["make", "ROOT=.", "BUILD_DIR=build", f"MUTANT_EQUIV_RTL={slot.parent / 'pristine' / 'rtl'}", target]
        with (slot / "equiv.log").open("w") as log:
            code = subprocess.run(command, cwd=slot, env=environment, stdout=log, stderr=subprocess.STDOUT).returncode
        verdicts = re.findall(rf"^(\S+) {target} ", (slot / "equiv.log").read_text(errors="replace"), re.MULTILINE)
        return None if code == 0 and verdicts and set(verdicts) == {"PASS"} else "sby did not prove it equivalent"
    script = slot / "dv" / "mutants" / "eqy" / name
    if not script.exists():
        return f"its eqy file {script.name} is missing"
    with (slot / "eqy.log").open("w") as log:
        code = subprocess.run(["eqy", "-f", "-d", str(slot / f"eqy_{row['id']}"), str(script)], cwd=slot,
                              env=environment, stdout=log, stderr=subprocess.STDOUT).returncode
    return None if code == 0 else "eqy did not prove it equivalent"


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
        if row["status"] and not re.match(r"(waived: \S.*|equivalent: \S+|known: \S.*)$", row["status"]):
            return f"{row['id']} has status '{row['status']}'"
    return None


def run(args):
    root, work, table = Path(args.root).resolve(), Path(args.work).resolve(), Path(args.table)
    rows, fields = read_table(table)
    problem = check_table(rows, fields)
    if problem:
        sys.exit(f"error: {table}: {problem}")

    # The project table runs only as committed, so no row changes after its run
    if table.resolve() == root / "dv" / "mutants" / "mutants.tsv" and (root / ".git").exists():
        status = subprocess.run(["git", "-C", str(root), "status", "--porcelain", "--", str(table)],
                                capture_output=True, text=True).stdout.strip()
        if status:
            sys.exit(f"error: commit {table} before running it")

    # Rows to run. A known survivor runs only under --known, and a row whose test
    # is not in make test waits unless it is chosen by id.
    if args.known:
        rows = [row for row in rows if row["status"].startswith("known:")]
    else:
        for row in rows:
            if row["status"].startswith("known:"):
                print(f"known      {row['id']} {row['unit']} {row['file']}:{row['line']} {row['status']}")
        rows = [row for row in rows if not row["status"].startswith("known:")]
    if args.units.strip():
        rows = [row for row in rows if row["unit"] in re.split(r"[,\s]+", args.units)]
    if args.ids.strip():
        rows = [row for row in rows if row["id"] in re.split(r"[,\s]+", args.ids)]
    elif args.ci_tests is not None:
        ci_tests = set(args.ci_tests.split())
        for row in rows:
            if row["test"].split(".", 1)[0] not in ci_tests:
                print(f"waiting    {row['id']} {row['test']} is not in make test yet")
        rows = [row for row in rows if row["test"].split(".", 1)[0] in ci_tests]
    if not rows:
        sys.exit("error: no rows selected")

    # Pristine copy, and each row's line found by its old text
    work.mkdir(parents=True, exist_ok=True)
    pristine = work / "pristine"
    copy_tree(root, pristine)
    lines = {}
    for row in rows:
        lines[row["id"]] = locate(pristine / "rtl", row)
        if lines[row["id"]] is None:
            sys.exit(f"error: {row['id']}: {row['file']} no longer has the line {row['old']}. "
                     "Move the row to removed.tsv with the reason.")
        if lines[row["id"]] != int(row["line"]):
            print(f"moved      {row['id']} {row['file']}:{row['line']} is now line {lines[row['id']]}")

    # Slots share one compiler cache. Every slot builds at the same relative
    # paths, so the generated C++ is the same text in every slot. A cache given
    # in the environment is kept, so CI's test builds at those paths fill it for
    # the slots' unchanged copies.
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache",
                           CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
        environment.setdefault("CCACHE_DIR", str(work / "ccache"))
        environment.setdefault("CCACHE_BASEDIR", str(work))
        environment.setdefault("CCACHE_MAXSIZE", "4G")
    jobs = JobServer(work)
    slots = queue.Queue()
    for index in range(max(1, args.jobs)):
        copy_tree(root, work / f"slot{index}")
        slots.put(work / f"slot{index}")
    logs = work / "logs"
    shutil.rmtree(logs, ignore_errors=True)
    logs.mkdir()
    lock = threading.Lock()

    def keep_logs(slot, name, since):
        folder = logs / name
        folder.mkdir(parents=True, exist_ok=True)
        shutil.copy2(slot / "make.log", folder / "make.log")
        for log in (slot / "build").glob("*/build.log"):
            if log.stat().st_mtime >= since:
                shutil.copy2(log, folder / f"{log.parent.name}.build.log")
        for log in (slot / "build" / "results").rglob("*.log"):
            shutil.copy2(log, folder / log.name)

    # Baselines: each test passes on the unchanged copy first, and the simulation
    # limit of its mutants is twenty times its longest seed. A fault that slows the
    # block runs on to the cycle watchdog, which is 2,000,000 cycles against about
    # 134,000 in a seed of top_protein_search. The results of a make test of the
    # same tree and flags stand in for a run of the runner's own.
    groups = {}
    for test in sorted({row["test"] for row in rows}):
        groups.setdefault(binary_key(test), []).append(test)
    limits, seeds, broken = {}, {}, []
    newest = max(path.stat().st_mtime for path in pristine.rglob("*") if path.is_file())

    def seed_logs(folder, test):
        name, _, seed = test.partition(".")
        return sorted(log for log in (folder / name).glob("*.log") if log.stem.endswith(seed))

    def walltime(log):
        match = WALLTIME.search(log.read_text(errors="replace"))
        return float(match.group(1)) if match else None

    def set_limit(test, logs):
        times = [walltime(log) for log in logs]
        limits[test] = max(120, int(20 * max(times))) if times and None not in times else 900
        seeds[test] = max(1, len(logs))

    def from_make_test(test):
        """passed or failed once make test has run the test, None when it does not run
        it or ran it on older sources or other flags"""
        folder, name = Path(args.baseline), test.split(".", 1)[0]
        if args.vl_flags:
            return None
        while True:
            listed = (folder / "tests").read_text().split() if (folder / "tests").exists() else None
            if listed is not None and name not in listed:
                return None
            ended = [log for log in seed_logs(folder, test) if "." in test and log.with_suffix(".pass").exists()]
            if ended or (folder / f"{name}.done").exists() or (folder / "finished").exists() \
                    or any((folder / name).glob("*.fail")):
                break
            time.sleep(5)
        logs = seed_logs(folder, test)
        passed = logs and all(log.with_suffix(".pass").exists() for log in logs)
        if passed and min(log.stat().st_mtime - (walltime(log) or 0) for log in logs) < newest:
            return None
        if passed:
            set_limit(test, logs)
        return "passed" if passed else "failed"

    def baseline(group):
        own = []
        for test in group:
            status = from_make_test(test) if args.baseline else None
            if status is None:
                own.append(test)
                continue
            with lock:
                print(f"baseline {test}: {status} in make test")
            if status != "passed":
                broken.append(test)
        if not own:
            return
        slot = slots.get()
        try:
            apply_row(slot, pristine)
            since = time.time() - 1
            code = run_make(slot, own, environment, jobs, 3600, 2 * args.build_limit, args.vl_flags, False)
            keep_logs(slot, f"baseline-{binary_key(own[0])}", since)
            for test in own:
                status = outcome(slot, test, code)
                with lock:
                    print(f"baseline {test}: {'passed' if status == 'survived' else status}")
                if status != "survived":
                    broken.append(test)
                else:
                    set_limit(test, seed_logs(slot / "build" / "results", test))
        finally:
            slots.put(slot)

    outcomes, proofs = {}, {}

    # A mutant may take its build limit and then its simulation limit for every seed
    def mutant(row, ready):
        ready.result()
        if row["test"] not in limits:
            outcomes[row["id"]] = ("no baseline", 0)
            return
        slot = slots.get()
        try:
            apply_row(slot, pristine, row, lines[row["id"]])
            since = time.time() - 1
            code = run_make(slot, [row["test"]], environment, jobs, limits[row["test"]],
                            args.build_limit + seeds[row["test"]] * limits[row["test"]], args.vl_flags, True)
            seconds = time.time() - since
            built = max([binary.stat().st_mtime - since for binary in (slot / "build").glob("*/V*")
                         if binary.suffix == "" and os.access(binary, os.X_OK)], default=0)
            keep_logs(slot, row["id"], since)
            status = outcome(slot, row["test"], code)
            if status == "survived" and row["status"].startswith("equivalent:"):
                proofs[row["id"]] = prove_equivalent(slot, row, environment)
            outcomes[row["id"]] = (status, seconds)
            with lock:
                print(f"{status:10s} {row['id']} {row['unit']} {row['file']}:{lines[row['id']]} "
                      f"{row['operator']} ({row['test']}, {seconds:.0f} s, build {built:.0f} s)")
        finally:
            apply_row(slot, pristine)
            slots.put(slot)

    # Every row waits for its baseline in a thread of its own and holds no slot
    # while it waits. The mutants of the slowest builds start first.
    order = ["top_nucleotide", "test_array", "traceback_protein", "top_protein", "traceback_nucleotide"]
    rank = {key: order.index(key) if key in order else len(order) for key in groups}
    started = time.time()
    with ThreadPoolExecutor(max_workers=len(rows) + len(groups)) as pool:
        ready = {key: pool.submit(baseline, groups[key]) for key in sorted(groups, key=rank.get)}
        futures = [pool.submit(mutant, row, ready[binary_key(row["test"])])
                   for row in sorted(rows, key=lambda row: rank[binary_key(row["test"])])]
        for future in futures:
            future.result()

    # Summary
    problems = []
    for row in rows:
        status, where = outcomes[row["id"]][0], f"{row['file']}:{lines[row['id']]}"
        if status == "killed":
            continue
        if status == "survived" and row["status"].startswith("waived:"):
            print(f"{row['id']} survived, {row['status']}")
        elif status == "survived" and row["status"].startswith("equivalent:") and proofs[row["id"]] is None:
            print(f"{row['id']} survived, proved equivalent by {row['status'].split(':', 1)[1].strip()}")
        elif status == "survived" and row["status"]:
            problems.append(f"{row['id']} survived and {proofs.get(row['id']) or row['status']}")
        elif status == "survived":
            problems.append(f"{row['id']} survived: {row['test']} misses {where} {row['new']}")
        elif status == "no build":
            problems.append(f"{row['id']} does not build, move it to removed.tsv with the reason")
        elif status == "no baseline":
            problems.append(f"{row['id']} not run, because {row['test']} fails on the unchanged copy")
        else:
            problems.append(f"{row['id']} {status}, which is no kill (logs in {logs / row['id']})")
    for line in problems:
        print(line)
    counts = {}
    for status, _ in outcomes.values():
        counts[status] = counts.get(status, 0) + 1
    others = "".join(f", {counts[k]} {k}" for k in ("no build", "timeout", "no verdict", "no baseline") if k in counts)
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived{others} "
          f"in {time.time() - started:.0f} s on {args.jobs} slots")
    if broken:
        print(f"error: baseline fails for {' '.join(broken)}, its rows were not run")
    return 1 if problems or broken else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--table", required=True)
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw", help="append rows up to each unit's share")
    command.add_argument("--removed", required=True)
    command.add_argument("--units", required=True)
    command.add_argument("--seed", required=True)
    commands.add_parser("follow", help="update the line of every row whose line moved")
    command = commands.add_parser("run", help="run rows, each on its own copy of rtl/")
    command.add_argument("--work", required=True, help="build folder for copies, logs and the cache")
    command.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    command.add_argument("--units", default="", help="units, all when empty")
    command.add_argument("--ids", default="", help="row ids, all when empty")
    command.add_argument("--build-limit", type=int, default=3600,
                         help="seconds for one build, a guard against a hung tool")
    command.add_argument("--baseline", default="", help="results folder of a make test of this tree")
    command.add_argument("--vl-flags", default="", help="Verilator flags added to every build")
    command.add_argument("--known", action="store_true", help="run only the known survivors")
    command.add_argument("--ci-tests", default=None, help="tests of make test")
    args = parser.parse_args()
    return {"draw": draw, "follow": follow, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
