#!/usr/bin/env python3
"""Splits a netlist that keeps its units into one file per module, and writes the eqcheck job of
one module.

  equiv_job.py split NETLIST TOP OUT     OUT/<module>/netlist.v for every module, names printed
  equiv_job.py job --top MODULE ...      the job of one module, on standard output

Paths in a job are relative to the build folder, where eqcheck runs.
"""
import argparse
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+\\?([A-Za-z_][\w$]*)\s*[(;]")


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def split(netlist, top, out):
    """One file per module. The top keeps only its own text, so its units stay black boxes."""
    modules = {}
    current = None
    with open(netlist) as handle:
        for line in handle:
            if current is None:
                match = MODULE_RE.match(line)
                if match:
                    current = match.group(1)
                    if current in modules:
                        raise SystemExit(f"module {current} written twice in {netlist}")
                    modules[current] = [line]
                elif line.strip() and not line.lstrip().startswith(("//", "/*", "*", "`")):
                    raise SystemExit(f"unparsed line outside a module in {netlist}: {line.rstrip()}")
            else:
                modules[current].append(line)
                if line.startswith("endmodule"):
                    current = None
    if current is not None:
        raise SystemExit(f"module {current} has no endmodule in {netlist}")
    if top not in modules:
        raise SystemExit(f"no module {top} in {netlist}")
    for name, text in modules.items():
        folder = Path(out) / name
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "netlist.v").write_text("".join(text))
    units = sorted(name for name in modules if name != top)
    print(" ".join(units + [top]))


def job(args):
    folder = f"{args.out}/{args.top}"
    reference = f"{folder}/ref.v"
    boxes = reference + ".boxes"
    # Registers are free (mode replace): synthesis merges and drops registers, so they do not
    # pair one to one. An x of the RTL is not a don't-care unless the job is named for it: the
    # netlist must agree whatever it holds.
    lines = [
        "input_paths:",
        f"  - {quoted([reference, boxes])}",
        f"  - {quoted([f'{folder}/netlist.v', boxes])}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted([args.lib])}",
        "mode: replace",
        f"golden_x: {'dont_care' if args.x_dont_care else 'free'}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
    ]
    if args.hints:
        lines.append(f"hints: {quoted(args.hints)}")
    lines += [
        f"report_json: '{folder}/report.json'",
        f"log_file: '{folder}/eqcheck.log'",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
    ]
    print("\n".join(lines))


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "split":
        if len(sys.argv) != 5:
            raise SystemExit("usage: equiv_job.py split NETLIST TOP OUT")
        split(*sys.argv[2:])
        return
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["job"])
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--hints", action="append", default=[])
    parser.add_argument("--x-dont-care", action="store_true")
    parser.add_argument("--out", default="syn/equiv")
    job(parser.parse_args())


if __name__ == "__main__":
    main()
