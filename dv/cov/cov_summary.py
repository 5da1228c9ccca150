#!/usr/bin/env python3
"""Per-file line and branch coverage of the design from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

RECORD = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")
TYPES = ("line", "branch")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            sys.exit(f"{path}: not a coverage file")
        for number, text in enumerate(data, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = RECORD.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group("keys").split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group("count"))
            points.append(fields)
    return points


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--holes", action="store_true", help="list every point not hit")
    args = parser.parse_args()

    points = read_points(args.coverage)
    design = [p for p in points if p.get("f", "").startswith(args.prefix)]
    if not design:
        sys.exit(f"{args.coverage}: no coverage point in {args.prefix}")
    strays = {p["f"] for p in points if p.get("t") in TYPES and p not in design}
    if strays:
        sys.exit("line or branch points outside the design: " + " ".join(sorted(strays)))

    # A point is a place in the source. It is hit when any instance, module variant or test
    # hit it, so the figures do not grow with the number of instances or testbenches.
    places = {}
    variants = collections.defaultdict(dict)
    for point in design:
        kind = point.get("t")
        if kind not in TYPES:
            sys.exit(f"unexpected point type {kind} in {point['f']}")
        place = (point["f"], int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""))
        places[place] = places.get(place, 0) + point["count"]
        # Name a module variant by its instance where only one instance uses it, else by its
        # testbench and the variant name of that build
        hier = point.get("h", "")
        if hier.endswith("[*"):
            variant = hier.split(".")[0] + ":" + point.get("page", "").split("/")[-1]
        else:
            variant = hier
        variants[place][variant] = variants[place].get(variant, 0) + point["count"]

    # Per file and type: points hit, points in all
    table = collections.defaultdict(lambda: {t: [0, 0] for t in TYPES})
    for place, count in places.items():
        cell = table[place[0]][place[3]]
        cell[1] += 1
        if count > 0:
            cell[0] += 1

    width = max(len(name) for name in table) + 2
    print(f"{'file':<{width}}{'line hit/total':>18}{'':>8}{'branch hit/total':>18}")
    totals = {t: [0, 0] for t in TYPES}
    for name in sorted(table):
        row = f"{name:<{width}}"
        for kind in TYPES:
            hit, total = table[name][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            row += f"{f'{hit}/{total}':>18}{percent(hit, total):>8}"
        print(row)
    row = f"{'total':<{width}}"
    for kind in TYPES:
        hit, total = totals[kind]
        row += f"{f'{hit}/{total}':>18}{percent(hit, total):>8}"
    print(row)

    # Cover properties of the checkers
    covers = collections.Counter()
    for point in points:
        if point.get("t") == "user":
            covers[(point["f"], int(point.get("l", 0)), point.get("o", ""))] += point["count"]
    if covers:
        print()
        print("cover properties")
        for place in sorted(covers):
            print(f"  {covers[place]:>10}  {place[0]}:{place[1]} {place[2]}")

    if args.holes:
        print()
        print("points not hit (file:line type comment)")
        for place in sorted(places):
            if places[place] == 0:
                print(f"  {place[0]}:{place[1]} {place[3]} {place[4]}")
        print()
        print("points hit in some module variants only (file:line type comment: variants not hit)")
        for place in sorted(places):
            missed = sorted(v for v, c in variants[place].items() if c == 0)
            if places[place] > 0 and missed:
                print(f"  {place[0]}:{place[1]} {place[3]} {place[4]}: {' '.join(missed)}")


if __name__ == "__main__":
    main()
