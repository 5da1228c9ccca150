#!/usr/bin/env python3
"""Bins of the testbench's covergroups, hit or missed, from a merged Verilator coverage file.

The figures come from the data file, because get_coverage() returns 0 under Verilator. A bin is
named group.coverpoint.bin; the waiver file lists the bins no test is expected to hit, each with
its reason, and a missed bin that is not listed fails the report.
"""

import argparse
import collections
import sys

from cov_summary import read_points, read_table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--waivers", help="bins not expected to be hit, with the reason")
    parser.add_argument("--groups", nargs="*", default=[], help="covergroups that must be present")
    parser.add_argument("--rst", help="also write the bins as a reStructuredText table")
    args = parser.parse_args()

    bins = collections.Counter()
    for point in read_points(args.coverage):
        if point.get("t") != "covergroup":
            continue
        name = point.get("h", "")
        if name.count(".") < 2:
            sys.exit(f"{args.coverage}: covergroup point without group, coverpoint and bin: {name}")
        bins[name] += point["count"]

    waivers = {}
    if args.waivers:
        for _, (name, reason) in read_table(args.waivers, 2):
            waivers[name] = reason

    failures = []
    groups = {name.split(".")[0] for name in bins}
    for group in args.groups:
        if group not in groups:
            failures.append(f"covergroup {group} has no bin in the data")
    for name in waivers:
        if name not in bins:
            failures.append(f"waiver names an unknown bin {name}")

    width = max(len(name) for name in bins) + 2 if bins else 10
    print(f"{'bin':<{width}}{'count':>10}  result")
    hit = 0
    for name in sorted(bins):
        count = bins[name]
        if count > 0:
            hit += 1
            result = "hit" + (f" (listed: {waivers[name]})" if name in waivers else "")
        elif name in waivers:
            result = f"missed, listed: {waivers[name]}"
        else:
            result = "MISSED"
            failures.append(f"bin {name} missed")
        print(f"{name:<{width}}{count:>10}  {result}")
    if args.rst:
        with open(args.rst, "w", encoding="utf-8") as out:
            out.write(".. list-table::\n   :header-rows: 1\n\n   * - Bin\n     - Count\n     - Result\n")
            for name in sorted(bins):
                if bins[name] > 0:
                    result = "hit"
                elif name in waivers:
                    result = "missed, listed"
                else:
                    result = "missed"
                out.write(f"   * - ``{name}``\n     - {bins[name]}\n     - {result}\n")
    print()
    print(f"{hit} of {len(bins)} bins hit, {sum(1 for n in bins if bins[n] == 0 and n in waivers)} "
          f"missed and listed, {sum(1 for n in bins if bins[n] == 0 and n not in waivers)} missed "
          "and not listed")
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        sys.exit(1)


if __name__ == "__main__":
    main()
