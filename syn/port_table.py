#!/usr/bin/env python3
"""Write the partition table of the constraints from make port-budgets reports."""

import math
import re
import sys
from pathlib import Path

TABLE = re.compile(r"^set partition_ports \{\n(.*?)^\}\n", re.M | re.S)


def fail(message):
    print(f"port_table: error: {message}")
    sys.exit(1)


def later(a, b):
    if a is None:
        return b
    if b is None:
        return a
    return max(a, b)


def figure(text):
    return None if text == "-" else float(text)


def read_table(text):
    rows = {}
    for line in text.splitlines():
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 4:
            fail(f"cannot parse table row '{line}'")
        rows[(fields[0], fields[1])] = (fields[2], fields[3])
    return rows


def read_report(path, measured, order):
    if not path.is_file():
        fail(f"missing report {path}")
    text = path.read_text()
    if "\n== End" not in text:
        fail(f"{path} is cut short")
    count = 0
    for line in text.splitlines():
        if not line.startswith("budget-row "):
            continue
        fields = line.split()
        if len(fields) < 6:
            fail(f"cannot parse '{line}' in {path}")
        instance, port, direction, arrival, need = fields[1:6]
        wired = [tuple(item.split(":", 1)) for item in fields[6:]]
        if instance not in order:
            order.append(instance)
        old = measured.get((instance, port), (direction, None, None, []))
        measured[(instance, port)] = (direction, later(old[1], figure(arrival)), later(old[2], figure(need)),
                                      old[3] + [item for item in wired if item not in old[3]])
        count += 1
    if count == 0:
        fail(f"no port rows in {path}")


def rounded(value):
    return str(math.ceil(round(value, 1) / 10) * 10)


def main():
    if len(sys.argv) < 3:
        fail("usage: port_table.py <constraints> <budget report>...")
    sdc = Path(sys.argv[1])
    text = sdc.read_text()
    match = TABLE.search(text)
    if not match:
        fail(f"no partition table in {sdc}")
    table = read_table(match.group(1))

    measured = {}
    order = []
    for name in sys.argv[2:]:
        read_report(Path(name), measured, order)

    # A figure that no timed path gives keeps the table's value (the reset rows)
    rows = {}
    for key, (direction, arrival, need, wired) in measured.items():
        if wired:
            continue
        old = table.get(key, ("-", "-"))
        rows[key] = (rounded(arrival) if arrival is not None else old[0],
                     rounded(need) if need is not None else old[1])

    # Ports wired straight to a port of the engine take that port's row
    for key, (direction, arrival, need, wired) in measured.items():
        if not wired:
            continue
        for item in wired:
            if item not in rows:
                fail(f"{key[0]} {key[1]} is wired to {item[0]} {item[1]}, which has no row")
            outer = rows[item]
            if direction == "input" and outer[0] != "-":
                arrival = later(arrival, float(outer[0]))
            if direction != "input" and outer[1] != "-":
                need = later(need, float(outer[1]))
        old = table.get(key, ("-", "-"))
        rows[key] = (rounded(arrival) if arrival is not None else old[0],
                     rounded(need) if need is not None else old[1])

    # Rows of units that no report measures stay as they are
    measured_instances = set(order)
    for key, value in table.items():
        if key[0] not in measured_instances:
            rows[key] = value
            if key[0] not in order:
                order.append(key[0])

    instances = [name for name, _ in table] + order
    instances = list(dict.fromkeys(name for name in instances if any(key[0] == name for key in rows)))
    keys = sorted(rows, key=lambda key: (instances.index(key[0]), key[1]))
    widths = [max(len(key[0]) for key in keys) + 1, max(len(key[1]) for key in keys) + 1,
              max(len(rows[key][0]) for key in keys), max(len(rows[key][1]) for key in keys) + 1]
    lines = "".join(f"  {key[0]:<{widths[0]}}{key[1]:<{widths[1]}}{rows[key][0]:>{widths[2]}}"
                    f"{rows[key][1]:>{widths[3]}}\n" for key in keys)
    sdc.write_text(text[:match.start(1)] + lines + text[match.end(1):])

    changed = sum(1 for key in keys if table.get(key) != rows[key])
    dropped = sum(1 for key in table if key not in rows)
    print(f"port_table: {len(keys)} rows, {changed} new or changed, {dropped} dropped")


if __name__ == "__main__":
    main()
