#!/usr/bin/env python3
"""Print the layout figures of one flow run from its reports and logs."""

import re
import sys
from pathlib import Path

ELEMENT_AREA_MAX = {"protein": 180.0, "nucleotide": 60.0}
ARRAY_SHARE_MIN = 65.0


def fail(message):
    print(f"layout_report: error: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def section(text, title, path):
    match = re.search(rf"^== {re.escape(title)}\n(.*?)(?=^== )", text, re.M | re.S)
    if not match:
        fail(f"{path} has no section '{title}'")
    return match.group(1)


def value(text, pattern, path, what):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"cannot parse {what} in {path}")
    return match.group(1)


def units(reports, stage, array):
    path = reports / f"{stage}_units.rpt"
    text = read(path)
    if "\n== End" not in text:
        fail(f"{path} is cut short")
    figures = {}
    for line in section(text, "Unit area", path).splitlines()[1:]:
        fields = line.rsplit(None, 4)
        if not line.strip() or line.startswith("physical cells"):
            continue
        if len(fields) != 5:
            fail(f"cannot parse unit line '{line}' in {path}")
        name, cells, std, macro, share = fields
        try:
            figures[name.strip()] = (int(cells), float(std), float(macro), float(share))
        except ValueError:
            fail(f"cannot parse unit line '{line}' in {path}")
    if "total" not in figures:
        fail(f"{path} has no unit total")
    slack = section(text, "Slack", path)
    result = {
        "units": figures,
        "slack": {
            (corner, check): (float(worst), float(tns))
            for corner, check, worst in re.findall(r"^corner (\S+) (setup|hold) worst slack (\S+) ps$", slack, re.M)
            for tns in [value(slack, rf"^corner {corner} {check} total negative slack (\S+) ps$", path, "TNS")]
        },
        "clock gates": gate_counts(section(text, "Clock gates", path), "", path),
    }
    if stage == "6_final":
        routing = section(text, "Routing", path)
        result["routing"] = {
            name: int(value(routing, rf"^{name} nets (\d+)$", path, f"{name} nets"))
            for name in ("signal", "routed", "unrouted")
        }
    if array:
        elements = section(text, "Array elements", path)
        share = section(text, "Array share", path)
        result.update({
            "pes": int(value(elements, r"^elements (\d+)$", path, "element count")),
            "element": float(value(elements, r"^element area ([0-9.]+) um\^2 average", path, "element area")),
            "per_element": float(value(elements, r"^array area per element ([0-9.]+)", path,
                                       "array area per element")),
            "array": value(share, r"^array unit (\S+)$", path, "array unit"),
            "share": float(value(share, r"^array share ([0-9.]+) %", path, "array share")),
            "gates": gate_counts(section(text, "Array clock gates", path), "array ", path),
        })
    return result


def gate_counts(text, prefix, path):
    gates = {
        name: int(count)
        for name, count in re.findall(rf"^{prefix}(clock gates|gated clock sinks|gated clock tree cells|"
                                      r"clock gates driving their sinks directly) (\d+)$", text, re.M)
    }
    if len(gates) != 4:
        fail(f"cannot parse the {prefix}clock gate lines in {path}")
    return gates


def run_time(logs, name):
    path = logs / name
    text = read(path)
    if int(value(text, r"Exit status: (\d+)", path, "exit status")) != 0:
        fail(f"the flow failed, see {path}")
    peak = int(value(text, r"Maximum resident set size \(kbytes\): (\d+)", path, "peak memory"))
    wall = value(text, r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", path, "run time")
    return peak / 1024 / 1024, wall


def flow_worst_slack(reports, name):
    path = reports / name
    return float(value(read(path), r"^worst slack max (\S+)$", path, "worst setup slack"))


def routed(name, reports, logs, figures):
    """Figures of a routed run, and the problems among them."""
    worst = flow_worst_slack(reports, "6_finish.rpt")
    print(f"{name}: flow final report, worst setup slack {worst:.1f} ps over both corners")
    drc_log = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", drc_log)
    if not counts:
        fail(f"cannot parse the violation count in {logs / '5_2_route.log'}")
    drc = int(counts[-1])
    listed = read(reports / "5_route_drc.rpt").count("violation type:")
    print(f"{name}: router DRC violations {drc} ({listed} in 5_route_drc.rpt)")
    routing = figures["routing"]
    print(f"{name}: signal nets {routing['signal']}, routed {routing['routed']}, unrouted {routing['unrouted']}")
    gates = figures["clock gates"]
    print(f"{name}: clock gates {gates['clock gates']}, gated sinks {gates['gated clock sinks']}, "
          f"tree cells below the gates {gates['gated clock tree cells']}")
    peak, wall = run_time(logs, "pnr_time.txt")
    print(f"{name}: layout peak memory {peak:.1f} GB, run time {wall}")

    problems = []
    if drc or listed:
        problems.append(f"{max(drc, listed)} DRC violations")
    if routing["unrouted"]:
        problems.append(f"{routing['unrouted']} unrouted nets")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slack = figures["slack"].get((corner, check))
            if slack is None:
                fail(f"no {corner} {check} slack in {reports}/6_final_units.rpt")
            if slack[0] < 0:
                problems.append(f"{corner} {check} slack {slack[0]:.1f} ps")
    return problems


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("place", "route", "partition"):
        fail("usage: layout_report.py place|route|partition <reports dir> <logs dir>")
    mode, reports, logs = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    stage = "3_6_place_repair_timing" if mode == "place" else "6_final"
    figures = units(reports, stage, mode != "partition")
    name = reports.resolve().name
    total = figures["units"]["total"]

    if mode == "partition":
        print(f"{name}: {total[0]} cells, standard cells {total[1]:.1f} um^2, macros {total[2]:.1f} um^2")
        for unit, (cells, std, macro, share) in figures["units"].items():
            if unit != "total":
                print(f"{name}: unit {unit} {cells} cells, {std:.1f} um^2 of standard cells, {macro:.1f} um^2 of macros")
    else:
        array = figures["units"].get(figures["array"])
        if array is None:
            fail(f"no unit {figures['array']} in {reports}/{stage}_units.rpt")
        print(f"{name}: {figures['pes']} elements, {total[0]} cells, standard cells {total[1]:.1f} um^2, "
              f"macros {total[2]:.1f} um^2")
        print(f"{name}: element area {figures['element']:.2f} um^2 (own cells), "
              f"array area per element {figures['per_element']:.2f} um^2")
        print(f"{name}: array {array[1]:.1f} um^2, share {figures['share']:.2f}% of standard-cell area")
    if not figures["slack"]:
        fail(f"no slack lines in {reports}/{stage}_units.rpt")
    for (corner, check), (worst, tns) in sorted(figures["slack"].items()):
        print(f"{name}: {corner} {check} worst slack {worst:.1f} ps, total negative slack {tns:.1f} ps")

    if mode == "place":
        worst = flow_worst_slack(reports, "3_detailed_place.rpt")
        print(f"{name}: flow report after detailed placement, worst setup slack {worst:.1f} ps")
        peak, wall = run_time(logs, "place_time.txt")
        print(f"{name}: placement peak memory {peak:.1f} GB, run time {wall}")
        peak, wall = run_time(logs, "repair_time.txt")
        print(f"{name}: timing repair after placement, peak memory {peak:.1f} GB, run time {wall}")
        misses = []
        build = name.split("_")[0]
        if build not in ELEMENT_AREA_MAX:
            fail(f"no element area target for build '{build}'")
        if figures["element"] > ELEMENT_AREA_MAX[build]:
            misses.append(f"element area {figures['element']:.2f} um^2 over {ELEMENT_AREA_MAX[build]:.0f}")
        if figures["share"] < ARRAY_SHARE_MIN:
            misses.append(f"array share {figures['share']:.2f}% under {ARRAY_SHARE_MIN:.0f}%")
        setup = figures["slack"].get(("WC", "setup"))
        if setup is None:
            fail(f"no WC setup slack in {reports}/{stage}_units.rpt")
        if setup[0] < 0:
            misses.append(f"WC setup slack {setup[0]:.1f} ps")
        if misses:
            fail(", ".join(misses))
        return

    problems = routed(name, reports, logs, figures)
    if mode == "route":
        gates = figures["gates"]
        print(f"{name}: array clock gates {gates['clock gates']}, gated sinks {gates['gated clock sinks']}, "
              f"tree cells below the gates {gates['gated clock tree cells']}")
        if gates["gated clock tree cells"] == 0:
            problems.append("no clock tree cells below the array clock gates")
    if problems:
        fail(", ".join(problems))


if __name__ == "__main__":
    main()
