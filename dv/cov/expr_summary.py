#!/usr/bin/env python3
"""Per-file expression coverage from a merged Verilator coverage file, for a chosen set of files."""

import argparse
import collections
import sys

from cov_summary import read_points


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def write_rst(path, table, names):
    with open(path, "w", encoding="utf-8") as out:
        out.write(".. list-table::\n   :header-rows: 1\n\n   * - File\n     - Expression points\n")
        for name in names:
            hit, total = table[name]
            out.write(f"   * - {name.split('/')[-1]}\n     - {hit}/{total} ({100.0 * hit / total:.1f}%)\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--files", nargs="+", required=True, help="source files to report")
    parser.add_argument("--rst", help="also write the table as reStructuredText")
    args = parser.parse_args()
    failures = []

    # A point is a place in the source and a term combination. It is hit when any instance or
    # testbench hit it.
    places = collections.Counter()
    for point in read_points(args.coverage):
        if point.get("t") != "expr" or point.get("f") not in args.files:
            continue
        place = (point["f"], int(point.get("l", 0)), point.get("n", ""), point.get("o", ""))
        places[place] += point["count"]

    table = {}
    for name in args.files:
        mine = [count for place, count in places.items() if place[0] == name]
        if not mine:
            failures.append(f"{name}: no expression point in the data")
        table[name] = (sum(1 for count in mine if count > 0), len(mine))

    width = max(len(name) for name in args.files) + 2
    print(f"{'file':<{width}}{'expression hit/total':>22}")
    hit_all = total_all = 0
    for name in args.files:
        hit, total = table[name]
        hit_all += hit
        total_all += total
        print(f"{name:<{width}}{f'{hit}/{total}':>22}{percent(hit, total):>8}")
    print(f"{'total':<{width}}{f'{hit_all}/{total_all}':>22}{percent(hit_all, total_all):>8}")

    if args.rst and not failures:
        write_rst(args.rst, table, args.files)

    print()
    print("points not hit (file:line term combination => value)")
    for place in sorted(places):
        if places[place] == 0:
            print(f"  {place[0]}:{place[1]} {place[3]}")

    if failures:
        print()
        for failure in failures:
            print(f"FAIL {failure}")
        sys.exit(1)


if __name__ == "__main__":
    main()
