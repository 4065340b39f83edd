#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutant table."""

import argparse
import csv
import glob
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from mutant_lines import REMOVED_COLUMNS, TABLE_COLUMNS, mutations, read_table, scan_file, table_fields

TABLE_HEADER = """\
# Mutant table. These are deliberate test bugs: run.py applies each row to a copy
# of rtl/ in the build folder, never to the product. draw.py only appends rows.
# A row leaves only when it does not build or its line is gone, and then moves to
# removed.tsv with the reason. The status column is empty, "waived: <reason>" (two
# rows at most) or "equivalent: <eqy file in dv/mutants/eqy>".
"""


def random_source(key, directory):
    """File of bytes that depend on key only, for shuf --random-source."""
    path = Path(directory) / hashlib.sha256(key.encode()).hexdigest()[:16]
    with path.open("wb") as stream:
        for block in range(16384):
            stream.write(hashlib.sha256(f"{key}/{block}".encode()).digest())
    return path


def shuf(items, count, key, directory):
    listing = Path(directory) / "items"
    listing.write_text("".join(f"{item}\n" for item in items))
    source = random_source(key, directory)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
        check=True, capture_output=True, text=True)
    return result.stdout.splitlines()


def read_units(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    units = []
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        row["control"] = int(row["control"])
        row["datapath"] = int(row["datapath"])
        units.append(row)
    return units


def catching_test(unit, text, known_tests):
    """The unit's test, or the test of the first hint word that the line contains."""
    words = set(re.findall(r"[a-z0-9]+", text.lower()))
    for hint in unit["hints"].split(","):
        word, _, test = hint.partition(":")
        if known_tests.get(test) and word in words:
            return test
    return unit["test"]


def table_seed(path):
    if not Path(path).exists():
        return None
    for line in Path(path).read_text().splitlines():
        if line.startswith("# draw seed:"):
            return line.split(":", 1)[1].strip()
    return None


def make_target_exists(root, target):
    result = subprocess.run(["make", "-C", str(root), "-n", target], capture_output=True, text=True)
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--table", required=True)
    parser.add_argument("--removed", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--seed", required=True)
    args = parser.parse_args()

    root = Path(args.root)
    rtl = root / "rtl"
    table = Path(args.table)

    # Seed and existing rows
    seed = table_seed(table)
    if seed is not None and seed != args.seed:
        sys.exit(f"error: {table} was drawn with seed {seed}, not {args.seed}")
    if table.exists() and read_table(table) and table_fields(table) != TABLE_COLUMNS:
        sys.exit(f"error: {table} columns are not {' '.join(TABLE_COLUMNS)}")
    rows = read_table(table)
    removed = read_table(args.removed)
    if removed and table_fields(args.removed) != REMOVED_COLUMNS:
        sys.exit(f"error: {args.removed} columns are not {' '.join(REMOVED_COLUMNS)}")
    taken = {(row["file"], row["old"]) for row in rows + removed}
    used_ids = [int(row["id"].lstrip("m")) for row in rows + removed if row["id"].lstrip("m").isdigit()]
    next_id = max(used_ids, default=0) + 1

    new_rows = []
    checked_tests = {}
    with tempfile.TemporaryDirectory() as scratch:
        for unit in read_units(args.units):
            name = unit["unit"]
            files = sorted({Path(path).name for pattern in unit["files"].split(",")
                            for path in glob.glob(str(rtl / pattern))})
            wanted = {
                "control": unit["control"] - sum(1 for r in rows if r["unit"] == name and r["class"] == "control"),
                "datapath": unit["datapath"] - sum(1 for r in rows if r["unit"] == name and r["class"] == "datapath"),
            }
            if max(wanted.values()) <= 0:
                continue
            if not files:
                print(f"{name}: no sources in rtl/ yet, {sum(wanted.values())} rows wait for them")
                continue

            # A unit joins once its own test exists
            for test in [unit["test"]] + [hint.partition(":")[2] for hint in unit["hints"].split(",")]:
                if test and test not in checked_tests:
                    checked_tests[test] = make_target_exists(root, test)
            if not checked_tests[unit["test"]]:
                print(f"{name}: no make target {unit['test']} yet, {sum(wanted.values())} rows wait for it")
                continue

            # Candidate lines of the unit
            candidates = []
            for file_name in files:
                for candidate in scan_file(rtl / file_name, file_name):
                    if (candidate.file, candidate.text) in taken:
                        continue
                    if mutations(candidate.text):
                        candidates.append(candidate)
            by_place = {f"{c.file}:{c.line}": c for c in candidates}
            drawn_before = sum(1 for r in rows + removed if r["unit"] == name)

            for kind in ("control", "datapath"):
                if wanted[kind] <= 0:
                    continue
                places = [f"{c.file}:{c.line}" for c in candidates if c.kind == kind]
                if len(places) < wanted[kind]:
                    sys.exit(f"error: {name} has {len(places)} {kind} lines, {wanted[kind]} wanted")
                key = f"{args.seed}/{name}/{kind}/{drawn_before}"
                for place in shuf(places, wanted[kind], key, scratch):
                    candidate = by_place[place]
                    row_id = f"m{next_id:02d}"
                    next_id += 1
                    choices = mutations(candidate.text)
                    pick = int(shuf([str(i) for i in range(len(choices))], 1, f"{args.seed}/{row_id}", scratch)[0])
                    test = catching_test(unit, candidate.text, checked_tests)
                    if candidate.nucleotide_only:
                        test = test.replace("protein", "nucleotide")
                    if test not in checked_tests:
                        checked_tests[test] = make_target_exists(root, test)
                    if not checked_tests[test]:
                        sys.exit(f"error: {name} names test {test}, which is no make target")
                    new_rows.append({
                        "id": row_id,
                        "unit": name,
                        "class": kind,
                        "file": candidate.file,
                        "line": str(candidate.line),
                        "operator": choices[pick].operator,
                        "old": candidate.text,
                        "new": choices[pick].new_text,
                        "test": test,
                        "status": "",
                    })

    if not new_rows:
        print(f"mutants-draw: none added, {len(rows)} rows in {table}")
        return

    # Append only
    write_header = not table.exists() or not read_table(table)
    with table.open("a" if not write_header else "w") as stream:
        if write_header:
            stream.write(TABLE_HEADER)
            stream.write(f"# draw seed: {args.seed}\n")
            stream.write("\t".join(TABLE_COLUMNS) + "\n")
        for row in new_rows:
            stream.write("\t".join(row[column] for column in TABLE_COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} {row['operator']}: {row['new']}")
    print(f"mutants-draw: {len(new_rows)} added, {len(rows) + len(new_rows)} rows in {table}")


if __name__ == "__main__":
    main()
