#!/usr/bin/env python3
"""Layout figures"""

import argparse
import re
import sys
from pathlib import Path

REPORTS = Path("flow/reports/asap7")
LOGS = Path("flow/logs/asap7")
RESULTS = Path("flow/results/asap7")
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PORT_CHECKS = ("input hold", "output hold")

# The block's clock
CLOCK_PERIOD_PS = 2500.0

COUNT_LINE = re.compile(r"^(cells|macros|routed nets|unrouted nets) (\d+)$")
AREA_LINE = re.compile(r"^(cell area|macro area|die area) um2 (\d+\.\d+)$")
CORNER_LINE = re.compile(r"^corner (\S+) (setup|hold|input hold|output hold)$")
SLACK_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)\s*$")
DRC_LINE = re.compile(r"^\s*violation type:", re.IGNORECASE)
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.?\s*$")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;\s*$")
CLOCK_LINE = re.compile(r"^create_clock -name (\S+) -period (\d+(?:\.\d+)?) \[get_ports \{(\w+)\}\]$")
DELAY_LINE = re.compile(
    r"^set_(input|output)_delay (-?\d+(?:\.\d+)?) -clock \[get_clocks \{\w+\}\] -(min|max) .*\[get_ports \{([^}]+)\}\]$")


class ReportError(Exception):
    pass


def find_design(folder, top):
    """Name the design whose reports the build folder holds"""
    if top is not None:
        return top
    reports = folder / REPORTS
    designs = sorted(path.parent.name for path in reports.glob(f"*/{VARIANT}") if path.is_dir())
    if not designs:
        raise ReportError(f"{reports} holds no design folder")
    if len(designs) > 1:
        raise ReportError(f"{reports} holds several design folders ({', '.join(designs)}), so give --top")
    return designs[0]


def read_figures(path):
    """Read the counts and the worst slack of each corner and check, ports included"""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    slacks = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if section is None:
            match = COUNT_LINE.match(line)
            if match:
                figures[match.group(1)] = int(match.group(2))
                continue
            match = AREA_LINE.match(line)
            if match:
                figures[match.group(1)] = float(match.group(2))
                continue
        match = CORNER_LINE.match(line)
        if match:
            section = (match.group(1), match.group(2))
            if section in slacks:
                raise ReportError(f"{path}:{number}: {section[0]} {section[1]} given twice")
            slacks[section] = []
            continue
        if section is None:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")

        # Keep the slack lines of the timing paths
        if "slack" in line:
            match = SLACK_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed slack line '{line}'")
            slacks[section].append(float(match.group(1)))
        elif "No paths found" in line:
            raise ReportError(f"{path}:{number}: no timed path at {section[0]} {section[1]}")

    for name in ("cells", "macros", "routed nets", "unrouted nets", "cell area", "macro area", "die area"):
        if name not in figures:
            raise ReportError(f"{path}: no line for {name}")
    for corner in CORNERS:
        for check in CHECKS + PORT_CHECKS:
            values = slacks.get((corner, check))
            if not values:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
            figures[f"{check} {corner}"] = min(values)
    return figures


def read_drc(reports, logs):
    """Count the router's violations and check the count against its log"""
    report = reports / "5_route_drc.rpt"
    if not report.is_file():
        raise ReportError(f"{report} is missing")
    count = sum(1 for line in report.read_text().splitlines() if DRC_LINE.match(line))

    log = logs / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"{log} is missing")
    logged = [int(match.group(1)) for match in map(ROUTE_VIOLATIONS.search, log.read_text().splitlines()) if match]
    if not logged:
        raise ReportError(f"{log} gives no violation count")
    if logged[-1] != count:
        raise ReportError(f"{report} lists {count} violations, {log} ends with {logged[-1]}")
    return count


def read_ports(netlist, top):
    """List the bits of every port of the top module of a netlist, by direction"""
    if not netlist.is_file():
        raise ReportError(f"{netlist} is missing")
    ports = {"input": set(), "output": set(), "inout": set()}
    inside = False
    for line in netlist.read_text().splitlines():
        if not inside:
            inside = re.match(rf"^\s*module\s+{re.escape(top)}\b", line) is not None
            continue
        if re.match(r"^\s*endmodule\b", line):
            break
        match = PORT_LINE.match(line)
        if not match:
            if re.match(r"^\s*(input|output|inout)\b", line):
                raise ReportError(f"{netlist}: unparsed port line '{line.strip()}'")
            continue
        direction, high, low, port = match.groups()
        if high is None:
            ports[direction].add(port)
        else:
            step = 1 if int(high) >= int(low) else -1
            ports[direction].update(f"{port}[{bit}]" for bit in range(int(low), int(high) + step, step))
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"{netlist}: no ports of {top} found")
    if ports["inout"]:
        raise ReportError(f"{netlist}: {top} has inout ports, which the check does not cover")
    return ports


def read_port_delays(sdc, ports):
    """Check that every port but the clock has a minimum and a maximum delay"""
    if not sdc.is_file():
        raise ReportError(f"{sdc} is missing")
    clocks = {}
    given = set()
    for number, line in enumerate(sdc.read_text().splitlines(), 1):
        if line.startswith("create_clock"):
            match = CLOCK_LINE.match(line)
            if not match:
                raise ReportError(f"{sdc}:{number}: unparsed clock line '{line}'")
            clocks[match.group(3)] = float(match.group(2))
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY_LINE.match(line)
            if not match:
                raise ReportError(f"{sdc}:{number}: unparsed port delay line '{line}'")
            direction, _, kind, names = match.groups()
            for port in names.split():
                given.add((direction, kind, port))
    if len(clocks) != 1:
        raise ReportError(f"{sdc}: {len(clocks)} clocks on ports, one expected")
    clock_port, period = next(iter(clocks.items()))
    missing = []
    for direction in ("input", "output"):
        for port in sorted(ports[direction] - {clock_port}):
            for kind in ("min", "max"):
                if (direction, kind, port) not in given:
                    missing.append((port, f"{kind} {direction} delay"))
    checked = len(ports["input"] - {clock_port}) + len(ports["output"])
    return period, checked, missing


def read_latency(path):
    """Read the earliest and latest clock pin latency of the rising edge at each corner"""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    latency = {}
    corner = None
    rising = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.match(r"^corner (\S+)$", line)
        if match:
            corner = match.group(1)
            latency[corner] = {}
            continue
        if re.match(r"^\S+ -> \S+$", line):
            rising = line == "rise -> rise"
            continue
        match = re.match(r"^\s+(-?\d+\.\d+)\s+network latency (\S+)$", line)
        if match and rising and corner is not None:
            # The min column ends at the eighth character and the max column after it
            kind = "min" if match.end(1) <= 8 else "max"
            latency[corner][kind] = (float(match.group(1)), match.group(2))
    for corner in CORNERS:
        if set(latency.get(corner, {})) != {"min", "max"}:
            raise ReportError(f"{path}: no rising network latency at corner {corner}")
    return latency


def read_times(path):
    """Read the step times written by the make rule, where there are any"""
    if not path.is_file():
        return []
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def main():
    parser = argparse.ArgumentParser(description="Print the layout figures of each build")
    parser.add_argument("builds", nargs="+", type=Path, help="build folders under build/pnr")
    parser.add_argument("--top", help="top module of every build given (default: the one design folder of each)")
    options = parser.parse_args()

    failures = []
    for folder in options.builds:
        name = folder.name
        try:
            top = find_design(folder, options.top)
        except ReportError as error:
            print(f"figures: {name}: {error}")
            failures.append(f"{name}: no design found")
            continue
        reports = folder / REPORTS / top / VARIANT
        logs = folder / LOGS / top / VARIANT
        print(f"figures: {name} build of {top}, reports in {reports}")
        # Read the router's count on its own, so that it is shown for a run that
        # stopped before the final report
        try:
            drc = read_drc(reports, logs)
        except ReportError as error:
            print(f"figures: {name}: {error}")
            drc = None
        try:
            figures = read_figures(reports / "6_figures.rpt")
        except ReportError as error:
            print(f"figures: {name}: {error}")
            if drc is not None:
                print(f"  router violations     {drc}")
            failures.append(f"{name}: reports unreadable")
            continue
        if drc is None:
            failures.append(f"{name}: router violations unreadable")
            continue
        figures["drc"] = drc
        results = folder / RESULTS / top / VARIANT
        try:
            ports = read_ports(results / "6_final.v", top)
            period, checked, missing = read_port_delays(results / "6_final.sdc", ports)
        except ReportError as error:
            print(f"figures: {name}: {error}")
            failures.append(f"{name}: port constraints unreadable")
            continue
        try:
            latency = read_latency(reports / "6_clock_latency.rpt")
        except ReportError as error:
            print(f"figures: {name}: {error}")
            failures.append(f"{name}: clock latency unreadable")
            continue

        print(f"  cells                 {figures['cells']}")
        print(f"  macros                {figures['macros']}")
        print(f"  cell area             {figures['cell area']:.1f} um2")
        print(f"  macro area            {figures['macro area']:.1f} um2")
        print(f"  die area              {figures['die area']:.1f} um2")
        print(f"  clock period          {period:.1f} ps")
        print(f"  ports with a minimum and a maximum delay  {checked - len({port for port, _ in missing})} of {checked}")
        for corner in CORNERS:
            for check in CHECKS:
                print(f"  worst {check:5s} slack {corner}  {figures[f'{check} {corner}']:.2f} ps")
        for corner in CORNERS:
            for check in PORT_CHECKS:
                port = check.split()[0]
                print(f"  worst hold slack of an {port} port {corner}  {figures[f'{check} {corner}']:.2f} ps")
        for corner in CORNERS:
            (early, early_pin), (late, late_pin) = latency[corner]["min"], latency[corner]["max"]
            print(f"  clock tree latency {corner}  {early:.1f} to {late:.1f} ps ({early_pin} to {late_pin})")
        print(f"  router violations     {figures['drc']}")
        print(f"  unrouted nets         {figures['unrouted nets']} of {figures['unrouted nets'] + figures['routed nets']}")
        for line in read_times(folder / "times.txt"):
            print(f"  time {line}")

        # Check the requirements
        for corner in CORNERS:
            for check in CHECKS + PORT_CHECKS:
                if figures[f"{check} {corner}"] < 0:
                    failures.append(f"{name}: negative {check} slack at {corner}")
        if figures["drc"]:
            failures.append(f"{name}: {figures['drc']} router violations")
        if figures["unrouted nets"]:
            failures.append(f"{name}: {figures['unrouted nets']} unrouted nets")
        for port, delay in missing:
            failures.append(f"{name}: no {delay} of {port}")
        if period != CLOCK_PERIOD_PS:
            failures.append(f"{name}: clock period {period:.1f} ps, not {CLOCK_PERIOD_PS:.1f} ps")

    for failure in failures:
        print(f"figures: FAIL {failure}")
    if failures:
        return 1
    print("figures: every build routed, clean and timed at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
