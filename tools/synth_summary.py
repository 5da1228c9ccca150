#!/usr/bin/env python3
"""Summary of a synthesis run and the static timing of its netlist."""

import argparse
import re
import sys
from pathlib import Path

ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)$")
ESTIMATE_RE = re.compile(r"^Path from (\S+) to (\S+): .*slack (\S+)$")
PATH_HEAD_RE = re.compile(r"^Endpoint (\S+), slack (\S+)$")
# A message of gatesyn, such as its progress note on a long run (BASE-010), can land between
# the lines of a section, because the log holds both of its output streams
TOOL_MESSAGE_RE = re.compile(r"^(Note|Warning|Error): \[[A-Z]+-\d+\] ")
STA_END_RE = re.compile(r"^(\S+) \((\S+)\)\s+(\S+)\s+(\S+)\s+(\S+) \((MET|VIOLATED)\)$")


class SummaryError(Exception):
    pass


def unit_of(name):
    """Top-level instance of a pin, or the port group of a port."""
    if name.startswith("u_"):
        return re.split(r"[./]", name)[0]
    return "port " + re.sub(r"\[.*", "", name)


def sections(text):
    """Split the synthesis log at its '== name' lines."""
    found = {}
    current = None
    for line in text.splitlines():
        if TOOL_MESSAGE_RE.match(line):
            if line.startswith("Error"):
                raise SummaryError(f"synthesis reported an error: {line}")
            continue
        if line.startswith("== "):
            current = line[3:].strip()
            found[current] = []
        elif current is not None:
            found[current].append(line)
    return found


def need(found, name):
    if name not in found or not found[name]:
        raise SummaryError(f"synthesis log has no '{name}' section")
    return found[name]


def field(lines, key):
    for line in lines:
        words = line.split()
        if len(words) >= 2 and " ".join(words[:-1]) == key:
            return float(words[-1])
    raise SummaryError(f"no '{key}' line in the results")


def full_paths(lines):
    """Slack, startpoint and depth of each full path, by endpoint, in report order."""
    paths = {}
    endpoint = None
    for line in lines:
        head = PATH_HEAD_RE.match(line)
        if head:
            endpoint = head.group(1)
            paths[endpoint] = {"slack": float(head.group(2)), "start": "?", "cells": 0}
        elif endpoint and line.startswith("Startpoint "):
            paths[endpoint]["start"] = line.split()[1].rstrip(",")
        elif endpoint and "->" in line and "(sg13g2_" in line:
            paths[endpoint]["cells"] += 1
    for path in paths.values():
        # The launch flop is not counted as logic depth
        start_is_port = not path["start"].endswith(("/CLK", "/CK"))
        path["depth"] = path["cells"] - (0 if start_is_port else 1)
    return paths


def path_depths(lines):
    return {name: path["depth"] for name, path in full_paths(lines).items()}


def sta_group(path, group):
    """Endpoints of one path group in a report of end format."""
    if not path.exists():
        raise SummaryError(f"missing timing report {path}")
    rows = []
    inside = False
    for line in path.read_text().splitlines():
        if line.startswith(("max_delay/setup group", "min_delay/hold group")):
            inside = line.split()[-1] == group
            continue
        match = STA_END_RE.match(line.strip())
        if inside and match:
            rows.append((float(match.group(5)), match.group(1)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path)
    args = parser.parse_args()

    log = args.build / "synth.log"
    if not log.exists():
        raise SummaryError(f"missing {log}")
    found = sections(log.read_text())

    results = need(found, "results")
    cells = int(field(results, "cells"))
    registers = int(field(results, "registers"))
    area = field(results, "area")
    wns = field(results, "worst slack")
    tns = field(results, "total negative slack")

    endpoints = []
    for line in need(found, "endpoints"):
        match = ENDPOINT_RE.match(line)
        if match:
            endpoints.append((float(match.group(2)), match.group(1), match.group(3)))
        elif line.strip():
            raise SummaryError(f"unparsed endpoint line: {line}")
    if not endpoints:
        raise SummaryError("no endpoints listed")

    depths = path_depths(need(found, "paths"))
    grant_depths = path_depths(need(found, "grant path"))
    grant = [PATH_HEAD_RE.match(line) for line in found["grant path"]]
    grant = [match for match in grant if match]
    if not grant:
        raise SummaryError("no path into the macro command register")

    estimates = []
    for line in need(found, "estimate"):
        match = ESTIMATE_RE.match(line)
        if match:
            estimates.append((float(match.group(3)), match.group(1), match.group(2)))
    if not estimates:
        raise SummaryError("no estimated paths")
    estimates.sort()

    setup_slow = sta_group(args.build / "sta_slow_setup_end.rpt", "clk")
    recovery_slow = sta_group(args.build / "sta_slow_setup_end.rpt", "asynchronous")
    hold_fast = sta_group(args.build / "sta_fast_hold_end.rpt", "clk")
    hold_violators = sta_group(args.build / "sta_fast_hold_violators.rpt", "clk")
    for name, rows in (("setup slow", setup_slow), ("hold fast", hold_fast)):
        if not rows:
            raise SummaryError(f"no data-pin endpoints in the {name} report")

    failing = [row for row in endpoints if row[0] < 0]
    listed = len(endpoints)
    print(f"cells {cells}")
    print(f"registers {registers}")
    print(f"area_um2 {area:.0f}")
    print(f"setup_slow_netlist_wns_ns {wns:.3f}")
    print(f"setup_slow_netlist_tns_ns {tns:.3f}")
    more = "+" if len(failing) == listed else ""
    print(f"setup_slow_netlist_failing_endpoints {len(failing)}{more} of {listed} listed")
    print(f"setup_slow_estimate_wns_ns {estimates[0][0]:.3f} ({estimates[0][1]} -> {estimates[0][2]})")
    print(f"setup_slow_pin_loads_wns_ns {min(setup_slow)[0]:.3f} ({min(setup_slow)[1]})")
    if recovery_slow:
        print(f"recovery_slow_unbuffered_reset_wns_ns {min(recovery_slow)[0]:.3f}")
    print(f"hold_fast_wns_ns {min(hold_fast)[0]:.3f} ({min(hold_fast)[1]})")
    print(f"hold_fast_violators {len(hold_violators)}")

    units = {}
    for slack, name, start in failing:
        units.setdefault(unit_of(name), []).append(slack)
    for unit, slacks in sorted(units.items(), key=lambda item: min(item[1])):
        print(f"failing_unit {unit} endpoints {len(slacks)} worst {min(slacks):.3f}")

    print("worst_endpoints slack unit endpoint startpoint depth")
    for slack, name, start in endpoints[:10]:
        depth = depths.get(name, "?")
        print(f"  {slack:.3f} {unit_of(name)} {name} {start} {depth}")

    worst_grant = grant[0]
    print(
        f"grant_path {float(worst_grant.group(2)):.3f} {worst_grant.group(1)} "
        f"depth {grant_depths.get(worst_grant.group(1), '?')}"
    )
    print("unit_worst slack unit endpoint startpoint depth")
    unit_paths = sorted(
        full_paths(need(found, "unit paths")).items(), key=lambda item: item[1]["slack"]
    )
    for name, path in unit_paths:
        print(f"  {path['slack']:.3f} {unit_of(name)} {name} {path['start']} {path['depth']}")

    print("estimate_worst")
    for slack, start, end in estimates[:6]:
        print(f"  {slack:.3f} {start} -> {end}")

    def verdict(slack):
        return "met" if slack >= 0 else "NOT MET"

    print(f"setup at the slow corner, netlist: {verdict(wns)}")
    print(f"setup at the slow corner, layout estimate: {verdict(estimates[0][0])}")
    print(f"hold at the fast corner, before layout: {verdict(min(hold_fast)[0])}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except SummaryError as error:
        print(f"FAIL synthesis summary: {error}")
        sys.exit(1)
