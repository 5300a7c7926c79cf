#!/usr/bin/env python3
"""Report check of one routed unit."""

import argparse
import re
import sys
from pathlib import Path

PERIODS = {"clk": 1739.0, "mac_clk": 2560.0}
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CLEAR_CHECKS = ("recovery", "removal")

SLACK_LINE = re.compile(r"^(WC|BC) (setup|hold|recovery|removal) wns (-?[0-9.]+|none) tns (-?[0-9.]+) ends ([0-9]+)$"
                        r"|^(WC|BC) register wns (-?[0-9.]+|none)$")
PORT_LINE = re.compile(r"^ports ([0-9]+)$")
CLEAR_LINE = re.compile(r"^(?:clear pins ([0-9]+) untimed ([0-9]+)|untimed (\S+))$")
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[([0-9]+):([0-9]+)\]\s+)?([^;]+);", re.MULTILINE)
PORT_DELAY = re.compile(r"^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{(\w+)\}\] "
                        r"(-min|-max) -add_delay \[get_ports \{([^}]+)\}\]$")
UNTIMED_PORTS = {"clk", "mac_clk"}
ROUTING_LINE = re.compile(r"^(unrouted [0-9]+|open \S+)$")
DESIGN_LINE = re.compile(r"^(cells|macros) ([0-9]+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\.")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text(errors="replace")


def sections(text, path):
    found = {}
    name = None
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("section "):
            name = line.split()[1]
            found[name] = []
        elif line.startswith("end "):
            if name is None or line.split()[1] != name:
                raise CheckError(f"{path}:{number}: unmatched '{line}'")
            name = None
        elif name is not None:
            found[name].append((number, line))
        else:
            raise CheckError(f"{path}:{number}: line outside a section: '{line}'")
    if name is not None:
        raise CheckError(f"{path}: section {name} is not closed")
    return found


def section_lines(found, name, pattern, path):
    if name not in found:
        raise CheckError(f"{path}: no section {name}")
    lines = []
    for number, line in found[name]:
        match = pattern.match(line)
        if not match:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        lines.append(match)
    return lines


def check_unit(unit, work):
    base = Path(work)
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    results = base / "results" / "asap7" / unit / "base"
    faults = []

    # Read the corner report
    corner_path = reports / "6_corners.rpt"
    found = sections(read(corner_path), corner_path)

    slack = {}
    register = {}
    for match in section_lines(found, "slack", SLACK_LINE, corner_path):
        corner, check, wns, tns, ends, register_corner, register_wns = match.groups()
        if register_corner:
            register[register_corner] = register_wns
        else:
            slack[(corner, check)] = (wns, float(tns), int(ends))
    for corner in CORNERS:
        for check in CHECKS + CLEAR_CHECKS:
            if (corner, check) not in slack:
                raise CheckError(f"{corner_path}: no {check} slack at {corner}")
            wns, tns, ends = slack[(corner, check)]
            # A unit with clear pins and no timed path to them has lost its reset's budget
            if wns == "none":
                raise CheckError(f"{corner_path}: no timed {check} path at {corner}")
            wns = float(wns)
            slack[(corner, check)] = (wns, tns, ends)
            if wns < 0 or tns < 0 or ends > 0:
                faults.append(f"{check} at {corner}: wns {wns:.1f} ps, tns {tns:.1f} ps, {ends} failing ends")

    # Every clear pin that a signal drives must be timed
    clears = [match for match in section_lines(found, "clears", CLEAR_LINE, corner_path) if match.group(1)]
    if len(clears) != 1:
        raise CheckError(f"{corner_path}: no count of clear pins")
    clear_count, untimed_count = int(clears[0].group(1)), int(clears[0].group(2))
    if clear_count == 0:
        raise CheckError(f"{corner_path}: no clear pin driven by a signal")
    if untimed_count > 0:
        faults.append(f"{untimed_count} of {clear_count} clear pins without a timed recovery path")

    ports = section_lines(found, "ports", PORT_LINE, corner_path)
    if len(ports) != 1:
        raise CheckError(f"{corner_path}: no port count")
    port_count = int(ports[0].group(1))
    routing = section_lines(found, "routing", ROUTING_LINE, corner_path)
    unrouted = [int(match.group(0).split()[1]) for match in routing if match.group(0).startswith("unrouted")]
    if len(unrouted) != 1:
        raise CheckError(f"{corner_path}: no count of unrouted nets")
    if unrouted[0] > 0:
        faults.append(f"{unrouted[0]} unrouted nets")

    design = {match.group(1): int(match.group(2))
              for match in section_lines(found, "design", DESIGN_LINE, corner_path)}
    for key in ("cells", "macros"):
        if key not in design:
            raise CheckError(f"{corner_path}: no {key} count")

    # Check the clocks of the routed design and a minimum and maximum delay on every port
    sdc_path = results / "6_final.sdc"
    sdc_text = read(sdc_path)
    clocks = dict(re.findall(r"create_clock -name (\S+) -period ([0-9.]+)", sdc_text))
    if "clk" not in clocks:
        raise CheckError(f"{sdc_path}: no clock clk")
    for name, period in clocks.items():
        if name not in PERIODS:
            raise CheckError(f"{sdc_path}: unknown clock {name}")
        if float(period) != PERIODS[name]:
            faults.append(f"clock {name} at {period} ps, not {PERIODS[name]:.0f} ps")

    # A clock latency left in the routed constraints would stand in for the tree
    latencies = [line for line in sdc_text.splitlines() if line.startswith("set_clock_latency")]
    if latencies:
        faults.append(f"{len(latencies)} clock latencies in the routed constraints, such as '{latencies[0]}'")

    delays = {}
    for number, line in enumerate(sdc_text.splitlines(), 1):
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = PORT_DELAY.match(line)
            if not match:
                raise CheckError(f"{sdc_path}:{number}: cannot parse '{line}'")
            side, value, _, kind, port = match.groups()
            delays.setdefault((side, port), {})[kind] = float(value)

    netlist_path = results / "6_final.v"
    port_bits = []
    for side, high, low, names in PORT_DECLARATION.findall(read(netlist_path)):
        for name in names.split(","):
            name = name.strip()
            if high:
                step = 1 if int(high) >= int(low) else -1
                port_bits += [(side, f"{name}[{bit}]") for bit in range(int(low), int(high) + step, step)]
            else:
                port_bits.append((side, name))
    if len(port_bits) != port_count:
        raise CheckError(f"{netlist_path}: {len(port_bits)} port bits, the timer counts {port_count}")
    unbudgeted = []
    for side, port in port_bits:
        if port in UNTIMED_PORTS:
            continue
        given = delays.get((side, port), {})
        if "-min" not in given or "-max" not in given or given["-min"] >= given["-max"]:
            unbudgeted.append(port)
    if unbudgeted:
        faults.append(f"{len(unbudgeted)} ports without separate minimum and maximum delays, "
                      f"such as {unbudgeted[0]}")

    # Read the router's violation count and its last DRC report
    route_log = logs / "5_2_route.log"
    route_text = read(route_log)
    if "Complete detail routing" not in route_text:
        raise CheckError(f"{route_log}: detailed routing did not complete")
    counts = re.findall(r"Number of violations = ([0-9]+)\.", route_text)
    if not counts:
        raise CheckError(f"{route_log}: no violation count")
    drc = int(counts[-1])
    drc_report = read(reports / "5_route_drc.rpt")
    drc_entries = len(re.findall(r"^\s*violation type", drc_report, re.MULTILINE))
    if drc_report.strip() and drc_entries == 0:
        raise CheckError(f"{reports / '5_route_drc.rpt'}: cannot parse the DRC report")
    if drc > 0 or drc_entries > 0:
        faults.append(f"{max(drc, drc_entries)} DRC violations")

    # Take the area and utilization of the final design
    report_log = logs / "6_report.log"
    areas = re.findall(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$", read(report_log), re.MULTILINE)
    if not areas:
        raise CheckError(f"{report_log}: no design area")
    area, utilization = areas[-1]

    # Add up the run time of every step
    seconds = 0.0
    log_paths = sorted(logs.glob("[1-6]_*.log"))
    if not log_paths:
        raise CheckError(f"{logs}: no step logs")
    for log_path in log_paths:
        if log_path.name.endswith(".tmp.log"):
            raise CheckError(f"{log_path}: step did not finish")
        times = [ELAPSED.match(line) for line in log_path.read_text(errors="replace").splitlines()]
        times = [match for match in times if match]
        if not times and not log_path.name.startswith("6_1_merge"):
            raise CheckError(f"{log_path}: no elapsed time")
        for match in times:
            hours, minutes, secs = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)

    row = [unit, str(design["cells"]), str(design["macros"]), area, utilization]
    for corner in CORNERS:
        for check in CHECKS + CLEAR_CHECKS:
            wns, tns, _ = slack[(corner, check)]
            row += [f"{wns:.1f}", f"{tns:.1f}"]
    # Between registers alone, where the report has it
    wc_register = register.get("WC", "-")
    if wc_register not in ("-", "none"):
        wc_register = f"{float(wc_register):.1f}"
    row += [wc_register, str(drc), f"{seconds / 60:.1f}"]
    return row, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", required=True, help="work folder of the unit's flow")
    parser.add_argument("--commit", required=True)
    parser.add_argument("--rows", help="file to which a passing row is added")
    args = parser.parse_args()

    print(f"check: reading the reports of {args.unit} in {args.work}")
    try:
        row, faults = check_unit(args.unit, args.work)
    except CheckError as error:
        print(f"check: {args.unit} FAILED: {error}")
        return 1

    head = ["unit", "cells", "macros", "area", "util"]
    head += [f"{corner}_{check}_{kind}" for corner in CORNERS for check in CHECKS + CLEAR_CHECKS
             for kind in ("wns", "tns")]
    head += ["WC_register_wns", "drc", "minutes", "commit"]
    row.append(args.commit)
    print(" ".join(head))
    print(" ".join(row))
    for fault in faults:
        print(f"check: {args.unit} fault: {fault}")
    if faults:
        print(f"check: {args.unit} FAILED")
        return 1
    if args.rows:
        with open(args.rows, "a") as rows:
            rows.write(" ".join(row) + "\n")
    print(f"check: {args.unit} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
