#!/usr/bin/env python3
"""Line, branch and covergroup report from a merged Verilator coverage file."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path


def parse_points(path):
    points = defaultdict(int)
    fields_of = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            key = tuple(fields.get(k, "") for k in ("t", "f", "l", "n", "o", "page", "bin", "h"))
            points[key] += int(match.group(2))
            fields_of[key] = fields
    return points, fields_of


def line_set(fields):
    lines = set()
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    if not lines:
        lines.add(int(fields["l"]))
    return lines


def read_exclusions(path):
    lines = []
    bins = {}
    errors = []
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        if not row.strip() or row.startswith("#"):
            continue
        parts = row.split("\t")
        if parts[0] == "line" and len(parts) == 4 and parts[3].strip():
            lines.append((parts[1], parts[2].strip(), parts[3], number))
        elif parts[0] == "bin" and len(parts) == 3 and parts[2].strip():
            bins[parts[1]] = parts[2]
        else:
            errors.append(f"{path}:{number}: expected 'line<TAB>file<TAB>text<TAB>reason' "
                          f"or 'bin<TAB>name<TAB>reason'")
    return lines, bins, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covergroups", required=True, help="source that declares the covergroups")
    parser.add_argument("--units", nargs="+", required=True, help="RTL files of the builds")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file to list every line and branch arm not hit")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    errors = []
    points, fields_of = parse_points(args.data)
    if not points:
        print(f"error: no coverage points in {args.data}")
        return 1
    excluded_lines, waived_bins, format_errors = read_exclusions(args.exclusions)
    errors += format_errors

    def unit_of(file_name):
        path = Path(file_name)
        if not path.is_absolute():
            path = root / path
        try:
            return str(path.resolve().relative_to(root))
        except ValueError:
            return None

    # Source lines named by the exclusion file
    excluded = defaultdict(dict)
    for unit, text, reason, number in excluded_lines:
        source = root / unit
        if not source.is_file():
            errors.append(f"exclusion line {number}: no file {unit}")
            continue
        found = [k for k, line in enumerate(source.read_text().splitlines(), 1) if line.strip() == text]
        if not found:
            errors.append(f"exclusion line {number}: no line '{text}' in {unit}")
        for line in found:
            excluded[unit][line] = reason

    # Lines and branch arms per unit
    line_hits = defaultdict(dict)
    arms = defaultdict(dict)
    for key, count in points.items():
        kind, file_name = key[0], key[1]
        if kind not in ("line", "branch"):
            continue
        unit = unit_of(file_name)
        if unit is None or not unit.startswith("rtl/"):
            continue
        lines = line_set(fields_of[key])
        if kind == "line":
            for line in lines:
                line_hits[unit][line] = line_hits[unit].get(line, 0) + count
        else:
            arm = key[1:5]
            arms[unit][arm] = (arms[unit].get(arm, (0, lines))[0] + count, lines)

    matched = defaultdict(set)
    missed = []
    print("RTL line and branch coverage")
    print(f"{'unit':40} {'lines':>18} {'branches':>17} {'excluded':>9}")
    if not line_hits:
        errors.append("no line coverage data for any RTL file")
    for unit in sorted(set(args.units) | set(line_hits)):
        if unit not in line_hits:
            # Packages and modules of wiring alone have no statements to count
            source = root / unit
            if source.is_file() and re.search(r"\balways(_ff|_comb|_latch)?\b", source.read_text()):
                errors.append(f"{unit}: no line coverage data")
            print(f"{unit:40} {'no points':>15}")
            continue
        skip = excluded.get(unit, {})
        lines = {line: count for line, count in line_hits[unit].items() if line not in skip}
        unit_arms = {arm: value for arm, value in arms[unit].items() if not (value[1] & set(skip))}
        matched[unit] |= set(skip) & (set(line_hits[unit]) | {l for v in arms[unit].values() for l in v[1]})
        hit_lines = sum(1 for count in lines.values() if count)
        hit_arms = sum(1 for count, _ in unit_arms.values() if count)
        line_pct = 100.0 * hit_lines / len(lines) if lines else 100.0
        arm_pct = 100.0 * hit_arms / len(unit_arms) if unit_arms else 100.0
        flag = "" if line_pct >= args.target and arm_pct >= args.target else "  below target"
        print(f"{unit:40} {hit_lines:5}/{len(lines):<5} {line_pct:5.1f}% {hit_arms:4}/{len(unit_arms):<4} "
              f"{arm_pct:5.1f}% {len(line_hits[unit]) - len(lines):9}{flag}")
        if flag:
            errors.append(f"{unit}: lines {line_pct:.1f}%, branches {arm_pct:.1f}%, target {args.target:.0f}%")

        # Points not hit, with their source text
        source = (root / unit).read_text().splitlines() if (root / unit).is_file() else []
        for line in sorted(line for line, count in lines.items() if not count):
            text = source[line - 1].strip() if line <= len(source) else ""
            missed.append(f"{unit}:{line}: line: {text}")
        for arm in sorted((int(arm[1]), arm[3]) for arm, (count, _) in unit_arms.items() if not count):
            text = source[arm[0] - 1].strip() if arm[0] <= len(source) else ""
            missed.append(f"{unit}:{arm[0]}: branch {arm[1]}: {text}")
    for unit, lines in excluded.items():
        for line in sorted(set(lines) - matched[unit]):
            errors.append(f"{unit}:{line}: excluded line has no coverage point")

    # Covergroups declared in the testbench, each bin hit or waived
    declared = re.findall(r"^\s*covergroup\s+(\w+)", Path(args.covergroups).read_text(), re.M)
    bins = {}
    for key, count in points.items():
        if key[0] == "covergroup":
            bins[key[7]] = bins.get(key[7], 0) + count
    print()
    print("Covergroup bins")
    print(f"{'bin':50} {'hits':>10}")
    for group in declared:
        if not any(name.startswith(group + ".") for name in bins):
            errors.append(f"covergroup {group}: no data")
    for name in sorted(bins):
        status = ""
        if bins[name] == 0:
            status = "  waived: " + waived_bins[name] if name in waived_bins else "  not hit"
            if name not in waived_bins:
                errors.append(f"bin {name} not hit")
        print(f"{name:50} {bins[name]:10}{status}")
    for name in sorted(set(waived_bins) - set(bins)):
        errors.append(f"waived bin {name} is not in the data")

    # Cover properties of the RTL. Instances that Verilator builds from one
    # module share a point, so a name can hold a [*] scope.
    covers = {}
    for key, count in points.items():
        if key[0] == "user" and (unit_of(key[1]) or "").startswith("rtl/"):
            name = key[7]
            covers[name] = covers.get(name, 0) + count
    print()
    print("Cover properties")
    print(f"{'property':90} {'hits':>10}")
    for name in sorted(covers):
        status = "" if covers[name] else "  not hit"
        if not covers[name]:
            errors.append(f"cover property {name} not hit")
        print(f"{name:90} {covers[name]:10}{status}")

    if args.missed:
        Path(args.missed).write_text("".join(item + "\n" for item in missed))

    print()
    for error in errors:
        print(f"error: {error}")
    print(f"coverage: {'failed' if errors else 'passed'}, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
