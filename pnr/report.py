#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_text(path, problems, what):
    if not path.is_file():
        problems.append(f"{what} missing: {path}")
        return None
    return path.read_text(errors="replace")


def read_number(path, problems, what):
    text = read_text(path, problems, what)
    if text is None:
        return None
    try:
        return int(text.split()[0])
    except (IndexError, ValueError):
        problems.append(f"{what} unreadable: {path}")
        return None


def parse_checks(text, problems, routed=True):
    routing = {}
    slacks = {}
    section = None
    for line in text.splitlines():
        match = re.match(r"unrouted nets: (\d+)$", line)
        if match:
            routing["unrouted"] = int(match.group(1))
            continue
        match = re.match(r"design routed: (\S+)$", line)
        if match:
            routing["routed"] = match.group(1) in ("1", "true")
            continue
        match = re.match(r"corner (\S+) (setup|hold)$", line)
        if match:
            section = (match.group(1), match.group(2))
            slacks[section] = None
            continue
        match = re.match(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", line)
        if match and section:
            value = float(match.group(1))
            if slacks[section] is None or value < slacks[section]:
                slacks[section] = value
    for key in ("unrouted", "routed") if routed else ():
        if key not in routing:
            problems.append(f"routing line '{key}' not found in the check report")
    for corner in CORNERS:
        for check in CHECKS:
            if slacks.get((corner, check)) is None:
                problems.append(f"no {check} path reported at {corner}")
    return routing, slacks


def parse_drc(log_text, report_text, problems):
    counts = re.findall(r"Number of violations = (\d+)", log_text or "")
    if not counts:
        problems.append("the router log gives no violation count")
        return None
    count = int(counts[-1])
    if report_text is not None:
        listed = len(re.findall(r"^\s*violation type:", report_text, re.MULTILINE))
        if listed != count:
            problems.append(f"the router log counts {count} violations and its report lists {listed}")
            count = max(count, listed)
    return count


def unit_row(args):
    folder = pathlib.Path(args.folder)
    flow = pathlib.Path(args.flow)
    reports = flow / "reports" / "asap7" / args.unit / "base"
    logs = flow / "logs" / "asap7" / args.unit / "base"
    problems = []
    row = {"unit": args.unit}

    stat = read_text(folder / "synth" / "cells.txt", problems, "cell count")
    match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat or "", re.MULTILINE)
    row["cells"] = int(match.group(1)) if match else None
    if stat is not None and not match:
        problems.append("cell count unparsed")
    netlist = read_text(pathlib.Path(args.netlist), problems, "netlist")
    row["macros"] = len(re.findall(r"^\s*fakeram\w+\s", netlist or "", re.MULTILINE))

    row["layout_seconds"] = read_number(folder / "layout_seconds", problems, "layout time")
    layout_exit = read_number(folder / "layout_exit_code", problems, "layout exit code")
    if layout_exit not in (None, 0):
        problems.append(f"the layout flow ended with exit code {layout_exit}")

    checks = read_text(reports / "6_pnr_checks.rpt", problems, "check report")
    routing, slacks = parse_checks(checks or "", problems) if checks is not None else ({}, {})
    row["unrouted"] = routing.get("unrouted")
    if routing.get("unrouted", 0) != 0 or routing.get("routed") is False:
        problems.append(f"{routing.get('unrouted')} nets unrouted")
    for corner in CORNERS:
        for check in CHECKS:
            value = slacks.get((corner, check))
            row[f"{check}_{corner}"] = value
            if value is not None and value < 0:
                problems.append(f"negative {check} slack at {corner}: {value} ps")

    route_log = read_text(logs / "5_2_route.log", problems, "router log")
    drc_report = reports / "5_route_drc.rpt"
    drc_text = drc_report.read_text(errors="replace") if drc_report.is_file() else None
    row["drc"] = parse_drc(route_log, drc_text, problems) if route_log is not None else None
    if row["drc"]:
        problems.append(f"{row['drc']} router DRC violations")

    equivalence = read_number(folder / "equivalence_exit_code", problems, "equivalence exit code")
    row["equivalence"] = {0: "equal", 1: "not equal", 2: "no answer"}.get(equivalence, f"not run ({equivalence})")
    if equivalence != 0:
        problems.append(f"equivalence: {row['equivalence']}")

    row["problems"] = problems
    row["pass"] = not problems
    (folder / "row.json").write_text(json.dumps(row, indent=1) + "\n")
    print(format_row(row))
    for problem in problems:
        print(f"  {problem}")
    return 0 if row["pass"] else 1


def assembled_row(args):
    folder = pathlib.Path(args.folder)
    problems = []
    row = {"unit": "assembled", "cells": None, "macros": None, "layout_seconds": None, "drc": None}
    for step in ("synth", "timing"):
        code = read_number(folder / f"{step}_exit_code", problems, f"{step} exit code")
        if code not in (None, 0):
            problems.append(f"the {step} step ended with exit code {code}")
    report = read_text(folder / "timing.rpt", problems, "timing report")
    match = re.search(r"^units: (\d+)$", report or "", re.MULTILINE)
    if report is not None and (not match or int(match.group(1)) != args.units):
        problems.append(f"the timing report does not hold all {args.units} units")
    _, slacks = parse_checks(report or "", problems, routed=False) if report is not None else ({}, {})
    for corner in CORNERS:
        for check in CHECKS:
            value = slacks.get((corner, check))
            row[f"{check}_{corner}"] = value
            if value is not None and value < 0:
                problems.append(f"negative {check} slack at {corner}: {value} ps")
    row["equivalence"] = "-"
    row["problems"] = problems
    row["pass"] = not problems
    (folder / "row.json").write_text(json.dumps(row, indent=1) + "\n")
    print(format_row(row))
    for problem in problems:
        print(f"  {problem}")
    return 0 if row["pass"] else 1


def show(value, digits=0):
    if value is None:
        return "-"
    return f"{value:.{digits}f}" if isinstance(value, float) else str(value)


def format_row(row):
    fields = [row["unit"], show(row.get("cells")), show(row.get("macros")), show(row.get("layout_seconds"))]
    fields += [show(row.get(f"{check}_{corner}"), 1) for corner in CORNERS for check in CHECKS]
    fields += [show(row.get("drc")), row.get("equivalence", "-"), "pass" if row.get("pass") else "FAIL"]
    return " | ".join(fields)


def summary(args):
    print("unit | cells | macros | layout s | setup WC | hold WC | setup BC | hold BC | DRC | equivalence | verdict")
    status = 0
    for path in map(pathlib.Path, args.rows):
        if not path.is_file():
            print(f"{path.parent.name} | not run")
            status = 1
            continue
        row = json.loads(path.read_text())
        print(format_row(row))
        status |= 0 if row["pass"] else 1
    return status


def port_widths(testbench, defines):
    macros = dict(re.findall(r"^`define\s+(\w+)\s+(\d+)\s*$", defines, re.MULTILINE))
    widths = {}
    for declared, name in re.findall(r"^\s*(?:wire|reg)\s*(\[[^\]]*\])?\s*(\w+);", testbench, re.MULTILINE):
        if not declared:
            widths[name] = 1
            continue
        upper = re.match(r"\[\s*`?(\w+)?\s*(-\s*1)?\s*:\s*0\s*\]", declared)
        if upper and upper.group(1) in macros and upper.group(2):
            widths[name] = int(macros[upper.group(1)])
        elif upper and upper.group(1) and upper.group(1).isdigit() and not upper.group(2):
            widths[name] = int(upper.group(1)) + 1
    return widths


def reset_known(args):
    ports = pathlib.Path(args.ports).read_text()
    block = re.search(r"`define BLN_POWER_OUTPUTS \{(.*?)\}", ports, re.DOTALL).group(1)
    outputs = re.findall(r"(\w+),?\s*\\?", block)
    widths = port_widths(pathlib.Path(args.testbench).read_text(), pathlib.Path(args.defines).read_text())
    control = []
    position = 0
    for name in outputs:
        if name not in widths:
            print(f"reset check: no width found for {name}")
            return 1
        if re.search(r"(valid|ready|last)$", name) or name == "irq":
            control.append((name, position))
        position += widths[name]

    stimulus = pathlib.Path(args.trace + ".stimulus").read_text().split()
    expected = pathlib.Path(args.trace + ".expect").read_text().split()
    if not stimulus or len(stimulus) != len(expected) or any(len(line) != position for line in expected):
        print("reset check: the trace does not match the output ports")
        return 1

    # the reset is the first of the inputs, behind the line flag and the power window bit
    in_reset = [line[2] == "1" for line in stimulus]
    if True not in in_reset or False not in in_reset[in_reset.index(True):]:
        print("reset check: the trace has no reset that ends")
        return 1
    end = in_reset.index(False, in_reset.index(True))

    unknown = sorted({name for line in expected[end:] for name, bit in control if line[bit] not in "01"})
    replay = pathlib.Path(args.replay_log).read_text(errors="replace") if pathlib.Path(args.replay_log).is_file() else ""
    matched = re.search(r", 0 cycles with outputs unlike the behavioural run", replay)
    print(f"reset check: {len(control)} control outputs, {len(expected) - end} cycles after reset, "
          f"unknown in the behavioural run: {', '.join(unknown) or 'none'}, "
          f"netlist {'equal to it in every known bit' if matched else 'not shown equal'}")
    return 0 if matched and not unknown else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    unit = commands.add_parser("unit")
    unit.add_argument("--unit", required=True)
    unit.add_argument("--folder", required=True)
    unit.add_argument("--flow", required=True)
    unit.add_argument("--netlist", required=True)
    whole = commands.add_parser("assembled")
    whole.add_argument("--folder", required=True)
    whole.add_argument("--units", type=int, required=True)
    rows = commands.add_parser("summary")
    rows.add_argument("rows", nargs="*")
    reset = commands.add_parser("reset-known")
    reset.add_argument("--trace", required=True)
    reset.add_argument("--replay-log", required=True)
    reset.add_argument("--ports", required=True)
    reset.add_argument("--testbench", required=True)
    reset.add_argument("--defines", required=True)
    args = parser.parse_args()
    return {"unit": unit_row, "assembled": assembled_row, "summary": summary, "reset-known": reset_known}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
