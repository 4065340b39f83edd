#!/usr/bin/env python3
"""Write the partition table of the constraints from make port-budgets reports."""

import math
import re
import sys
from pathlib import Path

TABLE = re.compile(r"^set partition_ports \{\n(.*?)^\}\n", re.M | re.S)
PORT = re.compile(r"^(\w+)(?:\[(0|[1-9][0-9]*)(?::(0|[1-9][0-9]*))?\])?$")
BIT = re.compile(r"^(\w+)(?:\[([0-9]+)\])?$")


def fail(message):
    print(f"port_table: error: {message}")
    sys.exit(1)


def later(a, b):
    if a is None:
        return b
    if b is None:
        return a
    return max(a, b)


def figure(text, line):
    if text == "-":
        return None
    try:
        return float(text)
    except ValueError:
        fail(f"cannot parse '{line}'")


def bits(name):
    """Bit names of a table row: a single-bit port, a bus bit or a run of bus bits."""
    match = PORT.match(name)
    if not match:
        return None
    port, first, last = match.groups()
    if first is None:
        return [port]
    last = first if last is None else last
    if int(first) > int(last):
        return None
    return [f"{port}[{bit}]" for bit in range(int(first), int(last) + 1)]


def read_table(text):
    rows = {}
    for line in text.splitlines():
        fields = line.split()
        if not fields:
            continue
        names = bits(fields[1]) if len(fields) == 4 else None
        if names is None:
            fail(f"cannot parse table row '{line}'")
        for value in fields[2:]:
            figure(value, line)
        for name in names:
            if (fields[0], name) in rows:
                fail(f"table rows overlap at {fields[0]} {name}")
            rows[(fields[0], name)] = (fields[2], fields[3])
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
        if len(fields) < 6 or not BIT.match(fields[2]) or any(":" not in item for item in fields[6:]):
            fail(f"cannot parse '{line}' in {path}")
        instance, bit, direction = fields[1:4]
        arrival, need = figure(fields[4], line), figure(fields[5], line)
        wired = [tuple(item.split(":", 1)) for item in fields[6:]]
        if instance not in order:
            order.append(instance)
        old = measured.get((instance, bit), (direction, None, None, []))
        measured[(instance, bit)] = (direction, later(old[1], arrival), later(old[2], need),
                                     old[3] + [item for item in wired if item not in old[3]])
        count += 1
    if count == 0:
        fail(f"no port rows in {path}")


def rounded(value):
    return str(math.ceil(round(value, 1) / 10) * 10)


def runs(figures):
    """Rows of one instance: adjacent bits of a bus with the same figures share a row."""
    groups = []
    order = sorted(figures, key=lambda key: (key[0], -1 if key[1] is None else key[1]))
    for port, index in order:
        value = figures[(port, index)]
        last = groups[-1] if groups else None
        if index is not None and last and last[0] == port and last[2] == index - 1 and last[3] == value:
            last[2] = index
        else:
            groups.append([port, index, index, value])
    for port, first, last, value in groups:
        if first is None:
            yield port, value
        elif first == last:
            yield f"{port}[{first}]", value
        else:
            yield f"{port}[{first}:{last}]", value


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
    figures = {}
    for key, (direction, arrival, need, wired) in measured.items():
        if wired:
            continue
        old = table.get(key, ("-", "-"))
        figures[key] = (rounded(arrival) if arrival is not None else old[0],
                        rounded(need) if need is not None else old[1])

    # Bits wired straight to a port of the engine take that bit's row
    for key, (direction, arrival, need, wired) in measured.items():
        if not wired:
            continue
        for item in wired:
            if item not in figures:
                fail(f"{key[0]} {key[1]} is wired to {item[0]} {item[1]}, which has no row")
            outer = figures[item]
            if direction == "input" and outer[0] != "-":
                arrival = later(arrival, float(outer[0]))
            if direction != "input" and outer[1] != "-":
                need = later(need, float(outer[1]))
        old = table.get(key, ("-", "-"))
        figures[key] = (rounded(arrival) if arrival is not None else old[0],
                        rounded(need) if need is not None else old[1])

    # Rows of units that no report measures stay as they are
    measured_instances = set(order)
    for key, value in table.items():
        if key[0] not in measured_instances:
            figures[key] = value
            if key[0] not in order:
                order.append(key[0])

    instances = [name for name, _ in table] + order
    instances = list(dict.fromkeys(name for name in instances if any(key[0] == name for key in figures)))
    rows = []
    for instance in instances:
        ports = {}
        for (owner, bit), value in figures.items():
            if owner == instance:
                port, index = BIT.match(bit).groups()
                ports[(port, None if index is None else int(index))] = value
        rows += [(instance, name, value) for name, value in runs(ports)]

    widths = [max(len(row[0]) for row in rows) + 1, max(len(row[1]) for row in rows) + 1,
              max(len(row[2][0]) for row in rows), max(len(row[2][1]) for row in rows) + 1]
    lines = "".join(f"  {instance:<{widths[0]}}{name:<{widths[1]}}{value[0]:>{widths[2]}}"
                    f"{value[1]:>{widths[3]}}\n" for instance, name, value in rows)
    sdc.write_text(text[:match.start(1)] + lines + text[match.end(1):])

    changed = sum(1 for key in figures if table.get(key) != figures[key])
    dropped = sum(1 for key in table if key not in figures)
    print(f"port_table: {len(rows)} rows for {len(figures)} port bits, "
          f"{changed} bits new or changed, {dropped} dropped")


if __name__ == "__main__":
    main()
