#!/usr/bin/env python3
"""Pass or fail of one layout from the flow's own reports: pnr_check.py BUILD UNIT"""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
END_LINE = re.compile(
    r"^(?P<end>\S+)(?: \((?P<cell>[^)]*)\))?\s+(?P<required>-?\d+\.\d+)\s+(?P<arrival>-?\d+\.\d+)"
    r"\s+(?P<slack>-?\d+\.\d+) \((?:MET|VIOLATED)\)$")
END_HEADER = re.compile(r"^$|^(max|min)_delay/(setup|hold) group (\S+)$|^\s+Required\s+Actual$"
                        r"|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+\.\d+)\[h:\]min:sec\.")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+ |\S+)\s*\((.*)\)\s*$", re.DOTALL)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
OUTPUT_PINS = {"X", "Y", "Q", "Q_N", "GCLK", "L_HI", "L_LO"}


class ReportError(Exception):
    pass


def sections(path):
    """Sections of a report, each under its line '== title'."""
    if not path.exists():
        raise ReportError(f"missing report {path.name}")
    found = {}
    title = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
            found[title] = []
        elif title is not None:
            found[title].append(line)
    return found


def endpoints(found, title):
    """Endpoint rows of one section of report_checks -format end."""
    if title not in found:
        raise ReportError(f"missing section '{title}'")
    rows = []
    group = None
    for line in found[title]:
        match = END_LINE.match(line)
        header = END_HEADER.match(line)
        if match and group:
            rows.append((match["end"], float(match["slack"]), group))
        elif header and header[3]:
            group = header[3]
        elif not header:
            raise ReportError(f"unparsed line in '{title}': {line}")
    if not rows:
        raise ReportError(f"no endpoint in '{title}'")
    return rows


def metric(metrics, key):
    if key not in metrics:
        raise ReportError(f"metric {key} missing")
    return metrics[key]


MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.MULTILINE)


def read_modules(path):
    """Statements of each module of the routed netlist, by module name."""
    if not path.exists():
        raise ReportError(f"missing netlist {path.name}")
    text = re.sub(r"//[^\n]*", "", path.read_text())
    modules = {}
    for part in text.split("endmodule")[:-1]:
        match = MODULE.search(part)
        if not match:
            raise ReportError(f"unparsed module in {path.name}")
        body = part[part.index(");", match.end()) + 2:]
        modules[match[1]] = [statement for statement in body.split(";")]
    return modules


def read_netlist(path, top):
    """Cells of the routed netlist and the pins on each net, with kept modules flattened.

    Inside a module instance, nets take the instance path as prefix, and a one-bit port takes
    the net it is connected to outside. Buses are not followed across ports, which is enough for
    the clock trees, because every unit takes its clock on a one-bit port.
    """
    modules = read_modules(path)
    if top not in modules:
        raise ReportError(f"no module {top} in {path.name}")
    cells = {}
    loads = defaultdict(list)

    def flatten(module, prefix, ports):
        def net_of(net):
            return ports.get(net, prefix + net)

        for statement in modules[module]:
            match = INSTANCE.match(statement)
            if not match or match[1] in ("input", "output", "wire", "assign", "inout"):
                continue
            cell, name = match[1], prefix + match[2].strip()
            pins = {pin: net_of(net) for pin, net in PIN.findall(match[3])}
            if cell in modules:
                flatten(cell, name.lstrip(chr(92)) + "/", pins)
                continue
            cells[name] = (cell, pins)
            for pin, net in pins.items():
                if pin not in OUTPUT_PINS:
                    loads[net].append((name, pin))

    flatten(top, "", {})
    return cells, loads


def clock_tree(cells, loads, net):
    """Registers, gates, buffers and depth of the clock network behind one net."""
    registers, gates, buffers, depth = 0, [], 0, 0
    wave = [net]
    while wave:
        next_wave = []
        for current in wave:
            for name, pin in loads.get(current, []):
                cell, pins = cells[name]
                if "antenna" in cell:
                    continue
                if re.match(r"sg13g2_(buf|inv)_", cell):
                    buffers += 1
                    next_wave.append(pins.get("X", pins.get("Y")))
                elif "lgcp" in cell and pin == "CLK":
                    gates.append(name)
                elif pin == "CLK" and re.match(r"sg13g2_s?df", cell):
                    registers += 1
                else:
                    raise ReportError(f"clock net {current} reaches {name}/{pin} ({cell})")
        wave = next_wave
        depth += 1 if wave else 0
    return registers, gates, buffers, depth


def main():
    build, unit = Path(sys.argv[1]), sys.argv[2]
    logs = build / "logs" / PLATFORM / unit / "base"
    reports = build / "reports" / PLATFORM / unit / "base"
    results = build / "results" / PLATFORM / unit / "base"
    failures = []
    try:
        # Routing
        route_json = logs / "5_2_route.json"
        final_json = logs / "6_report.json"
        for path in (route_json, final_json):
            if not path.exists():
                raise ReportError(f"missing report {path.name}")
        route = json.loads(route_json.read_text())
        final = json.loads(final_json.read_text())
        drc = metric(route, "detailedroute__route__drc_errors")
        found = sections(reports / "6_finish_corners.rpt")
        routing = {}
        for line in found.get("routing", []):
            match = re.match(r"^(routed nets|unrouted nets) (\d+)$|^unrouted \S+$|^$", line)
            if not match:
                raise ReportError(f"unparsed line in 'routing': {line}")
            if match[1]:
                routing[match[1]] = match[2]
        if set(routing) != {"routed nets", "unrouted nets"}:
            raise ReportError("missing section 'routing'")
        unrouted = int(routing["unrouted nets"])
        print(f"router DRC violations {drc}, routed nets {routing['routed nets']}, "
              f"unrouted nets {unrouted}")
        if drc != 0:
            failures.append(f"{drc} router DRC violations")
        if unrouted != 0:
            failures.append(f"{unrouted} nets not routed")

        # Size
        die = metric(final, "finish__design__die__area")
        utilization = metric(final, "finish__design__instance__utilization__stdcell")
        print(f"die {die / 1e6:.3f} mm2, core utilization {100 * utilization:.1f} %")

        # Setup and hold at both corners, reset and clock gate enables included
        for corner in CORNERS:
            for check, reset_check in (("setup", "recovery"), ("hold", "removal")):
                rows = endpoints(found, f"{check} {corner}")
                end, slack, _ = min(rows, key=lambda row: row[1])
                print(f"{check} {corner}: worst slack {slack:.3f} ns at {end}")
                if slack < 0:
                    failures.append(f"{check} fails at the {corner} corner by {-slack:.3f} ns "
                                    f"at {end}")

                # Recovery and removal of the reset are timed in a group of their own
                reset_rows = [row for row in rows if row[2] == "asynchronous"]
                if not reset_rows:
                    failures.append(f"no reset {reset_check} check at the {corner} corner")
                else:
                    end, slack, _ = min(reset_rows, key=lambda row: row[1])
                    print(f"  reset {reset_check}: worst slack {slack:.3f} ns at {end}")
                    if slack < 0:
                        failures.append(f"reset {reset_check} fails at the {corner} corner by "
                                        f"{-slack:.3f} ns at {end}")

                gate_titles = [title for title in found
                               if title.startswith(f"{check} {corner} clock gate")]
                if len(gate_titles) != 1:
                    raise ReportError(f"missing section '{check} {corner} clock gate enables'")
                gate_count = int(re.search(r"\((\d+) gates\)", gate_titles[0])[1])
                gate_rows = endpoints(found, gate_titles[0]) if gate_count else []
                if len(gate_rows) != gate_count:
                    raise ReportError(f"{len(gate_rows)} enable checks for {gate_count} clock gates")
                for end, slack, _ in gate_rows:
                    print(f"  clock gate enable {end}: {check} slack {slack:.3f} ns")
                    if slack < 0:
                        failures.append(f"clock gate enable {end} fails {check} at the {corner} "
                                        f"corner by {-slack:.3f} ns")

        for corner in CORNERS:
            for check in ("setup", "hold"):
                title = f"{check} {corner} worst path"
                lines = found.get(title, [])
                named = [line.split(": ", 1)[1] for line in lines
                         if line.startswith(("Startpoint:", "Endpoint:", "Path Group:"))]
                if not named or len(named) % 3:
                    raise ReportError(f"missing or unparsed section '{title}'")
                for start, end, group in zip(named[0::3], named[1::3], named[2::3]):
                    print(f"{title}, group {group}: {start} to {end}")

        # Cells and clock trees of the routed netlist
        cells, loads = read_netlist(results / "6_final.v", unit)
        flops = sum(1 for cell, pins in cells.values()
                    if "CLK" in pins and re.match(r"sg13g2_s?df", cell))
        print(f"cells {len(cells)} (fill and taps left out), flops {flops}")
        registers, gates, buffers, depth = clock_tree(cells, loads, "clk")
        print(f"clock tree clk: {registers} registers, {len(gates)} gates, {buffers} buffers, "
              f"depth {depth}")
        total = registers
        for gate in sorted(gates):
            gated = clock_tree(cells, loads, cells[gate][1]["GCLK"])
            if gated[1]:
                raise ReportError(f"clock gate behind clock gate {gate}")
            print(f"  gated tree {gate.lstrip(chr(92))}: {gated[0]} registers, {gated[2]} buffers, "
                  f"depth {gated[3]}")
            if gated[0] == 0:
                failures.append(f"clock gate {gate} drives no register")
            total += gated[0]
        if total != flops:
            failures.append(f"clock trees reach {total} of {flops} flops")

        # Run time of the stages
        seconds = 0.0
        for log in sorted(logs.glob("*.log")):
            times = [ELAPSED.match(line) for line in log.read_text().splitlines()]
            times = [match for match in times if match]
            if not times:
                raise ReportError(f"no run time in {log.name}")
            hours, minutes, rest = times[-1].groups()
            seconds += 3600 * int(hours or 0) + 60 * int(minutes) + float(rest)
        print(f"flow run time {seconds / 60:.1f} min")
    except (ReportError, json.JSONDecodeError, ValueError, KeyError) as error:
        failures.append(f"report unreadable: {error}")

    if failures:
        print(f"FAIL pnr {unit}: " + "; ".join(failures))
        return 1
    print(f"PASS pnr {unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
