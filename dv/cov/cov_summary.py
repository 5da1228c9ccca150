#!/usr/bin/env python3
"""Per-file line and branch coverage of the design from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

# A point's comment can quote an expression that holds a quote of its own (32'sh1)
RECORD = re.compile(r"^C '(?P<keys>.*)' (?P<count>\d+)$")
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


def read_table(path, columns):
    """Lines of whitespace-separated fields, the last one free text; # starts a comment line."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, columns - 1)
            if len(fields) < columns:
                sys.exit(f"{path}:{number}: expected {columns} fields")
            rows.append((number, fields))
    return rows


def design_files(file_list):
    files = []
    with open(file_list, encoding="utf-8") as listing:
        for text in listing:
            text = text.strip()
            if text.endswith(".sv") or text.endswith(".v"):
                files.append(text)
    return files


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def write_rst(path, table, totals):
    def cell(hit, total):
        return f"{hit}/{total} ({100.0 * hit / total:.1f}%)" if total else "none"

    with open(path, "w", encoding="utf-8") as out:
        out.write(".. list-table::\n   :header-rows: 1\n\n   * - File\n     - Line\n     - Branch\n")
        for name in sorted(table):
            out.write(f"   * - {name.split('/')[-1]}\n")
            for kind in TYPES:
                out.write(f"     - {cell(*table[name][kind])}\n")
        out.write("   * - Total\n")
        for kind in TYPES:
            out.write(f"     - {cell(*totals[kind])}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--files", help="file list of the design; each file must be reported")
    parser.add_argument("--no-points", help="design files that hold no point, with the reason")
    parser.add_argument("--exclude", help="points left out of the figures, with the reason")
    parser.add_argument("--min", type=float, default=0.0,
                        help="least percentage of line and of branch points, per file and overall")
    parser.add_argument("--holes", action="store_true", help="list every point not hit")
    parser.add_argument("--rst", help="also write the per-file table as reStructuredText")
    args = parser.parse_args()
    failures = []

    points = read_points(args.coverage)
    design = [p for p in points if p.get("f", "").startswith(args.prefix)]
    if not design:
        sys.exit(f"{args.coverage}: no coverage point in {args.prefix}")
    # Verilator's own std package may carry points; anything else outside the design means the
    # coverage configuration missed a file
    strays = {p["f"] for p in points
              if p.get("t") in TYPES and p not in design and "verilated_std" not in p.get("f", "")}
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
        hier = point.get("h", "")
        if hier.endswith("[*"):
            variant = hier.split(".")[0] + ":" + point.get("page", "").split("/")[-1]
        else:
            variant = hier
        variants[place][variant] = variants[place].get(variant, 0) + point["count"]

    # Exclusions: file, line, type, comment (or *), reason. One that matches no point is stale.
    excluded = {}
    if args.exclude:
        for number, (name, line, kind, comment, reason) in read_table(args.exclude, 5):
            matched = [p for p in places
                       if p[0] == name and p[1] == int(line) and p[3] == kind
                       and comment in ("*", p[4])]
            if not matched:
                failures.append(f"{args.exclude}:{number}: exclusion matches no point")
            for place in matched:
                excluded[place] = reason

    # Per file and type: points hit, points in all
    table = collections.defaultdict(lambda: {t: [0, 0] for t in TYPES})
    for place, count in places.items():
        if place in excluded:
            continue
        cell = table[place[0]][place[3]]
        cell[1] += 1
        if count > 0:
            cell[0] += 1

    # Every file of the design is reported, or listed as holding no point
    no_points = {}
    if args.no_points:
        for _, (name, reason) in read_table(args.no_points, 2):
            no_points[name] = reason
    if args.files:
        for name in design_files(args.files):
            if name in table and name in no_points:
                failures.append(f"{name}: listed as holding no point, but has {sum(t[1] for t in table[name].values())}")
            elif name not in table and name not in no_points:
                failures.append(f"{name}: missing from the coverage data")

    width = max(len(name) for name in list(table) + list(no_points)) + 2
    print(f"{'file':<{width}}{'line hit/total':>18}{'':>8}{'branch hit/total':>18}")
    totals = {t: [0, 0] for t in TYPES}
    for name in sorted(table):
        row = f"{name:<{width}}"
        for kind in TYPES:
            hit, total = table[name][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            row += f"{f'{hit}/{total}':>18}{percent(hit, total):>8}"
            if total and 100.0 * hit / total < args.min:
                failures.append(f"{name}: {kind} coverage {percent(hit, total).strip()} below {args.min:g}%")
        print(row)
    row = f"{'total':<{width}}"
    for kind in TYPES:
        hit, total = totals[kind]
        row += f"{f'{hit}/{total}':>18}{percent(hit, total):>8}"
        if total and 100.0 * hit / total < args.min:
            failures.append(f"total: {kind} coverage {percent(hit, total).strip()} below {args.min:g}%")
    print(row)

    if args.rst:
        write_rst(args.rst, table, totals)

    if no_points:
        print()
        print("files without points")
        for name in sorted(no_points):
            print(f"  {name}: {no_points[name]}")

    if excluded:
        print()
        print("excluded points (file:line type comment count: reason)")
        for place in sorted(excluded):
            print(f"  {place[0]}:{place[1]} {place[3]} {place[4]} {places[place]}: {excluded[place]}")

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
            if places[place] == 0 and place not in excluded:
                print(f"  {place[0]}:{place[1]} {place[3]} {place[4]}")
        print()
        print("points hit in some module variants only (file:line type comment: variants not hit)")
        for place in sorted(places):
            missed = sorted(v for v, c in variants[place].items() if c == 0)
            if places[place] > 0 and missed:
                print(f"  {place[0]}:{place[1]} {place[3]} {place[4]}: {' '.join(missed)}")

    if failures:
        print()
        for failure in failures:
            print(f"FAIL {failure}")
        sys.exit(1)


if __name__ == "__main__":
    main()
