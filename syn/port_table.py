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


def known(pick, a, b):
    """The figure that pick chooses of two, where None stands for no figure."""
    if a is None:
        return b
    if b is None:
        return a
    return pick(a, b)


def later(a, b):
    return known(max, a, b)


def earlier(a, b):
    return known(min, a, b)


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
        names = bits(fields[1]) if len(fields) == 6 else None
        if names is None:
            fail(f"cannot parse table row '{line}'")
        for value in fields[2:]:
            figure(value, line)
        for name in names:
            if (fields[0], name) in rows:
                fail(f"table rows overlap at {fields[0]} {name}")
            rows[(fields[0], name)] = tuple(fields[2:])
    return rows


def read_report(path, measured, order):
    """Slow-corner rows give the latest arrival and the need, fast-corner rows
    the earliest arrival and the hold need."""
    if not path.is_file():
        fail(f"missing report {path}")
    text = path.read_text()
    if "\n== End" not in text:
        fail(f"{path} is cut short")
    count = 0
    for line in text.splitlines():
        kind = line.split(" ", 1)[0]
        if kind not in ("budget-row", "budget-hold-row"):
            continue
        fields = line.split()
        if len(fields) < 6 or not BIT.match(fields[2]) or any(":" not in item for item in fields[6:]):
            fail(f"cannot parse '{line}' in {path}")
        instance, bit, direction = fields[1:4]
        arrival, need = figure(fields[4], line), figure(fields[5], line)
        wired = [tuple(item.split(":", 1)) for item in fields[6:]]
        if instance not in order:
            order.append(instance)
        old = measured.get((instance, bit), (direction, None, None, None, None, []))
        if kind == "budget-row":
            figures = (later(old[1], arrival), later(old[2], need), old[3], old[4])
        else:
            figures = (old[1], old[2], earlier(old[3], arrival), later(old[4], need))
        measured[(instance, bit)] = (direction, *figures,
                                     old[5] + [item for item in wired if item not in old[5]])
        count += 1
    if count == 0:
        fail(f"no port rows in {path}")


def rounded(value):
    return str(math.ceil(round(value, 1) / 10) * 10)


def rounded_down(value):
    return str(math.floor(round(value, 1) / 10) * 10)


def row(measured, old):
    """Figures of a table row, rounded to 10 ps on the safe side. A figure
    that no timed path gives keeps the table's value (the reset rows)."""
    arrival, need, earliest, hold = measured
    return (rounded(arrival) if arrival is not None else old[0],
            rounded(need) if need is not None else old[1],
            rounded_down(earliest) if earliest is not None else old[2],
            rounded(hold) if hold is not None else old[3])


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

    figures = {}
    for key, (direction, *values, wired) in measured.items():
        if not wired:
            figures[key] = row(values, table.get(key, ("-",) * 4))

    # Bits wired straight to a port of the engine take that bit's row
    for key, (direction, arrival, need, earliest, hold, wired) in measured.items():
        if not wired:
            continue
        for item in wired:
            if item not in figures:
                fail(f"{key[0]} {key[1]} is wired to {item[0]} {item[1]}, which has no row")
            outer = [None if value == "-" else float(value) for value in figures[item]]
            if direction == "input":
                arrival = later(arrival, outer[0])
                earliest = earlier(earliest, outer[2])
            else:
                need = later(need, outer[1])
                hold = later(hold, outer[3])
        figures[key] = row((arrival, need, earliest, hold), table.get(key, ("-",) * 4))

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

    widths = [max(len(line[0]) for line in rows) + 1, max(len(line[1]) for line in rows)] + \
        [max(5, max(len(line[2][column]) for line in rows) + 1) for column in range(4)]
    lines = "".join(f"  {instance:<{widths[0]}}{name:<{widths[1]}}"
                    + "".join(f"{value[column]:>{widths[column + 2]}}" for column in range(4))
                    + "\n" for instance, name, value in rows)
    sdc.write_text(text[:match.start(1)] + lines + text[match.end(1):])

    changed = sum(1 for key in figures if table.get(key) != figures[key])
    dropped = sum(1 for key in table if key not in figures)
    print(f"port_table: {len(rows)} rows for {len(figures)} port bits, "
          f"{changed} bits new or changed, {dropped} dropped")


if __name__ == "__main__":
    main()
