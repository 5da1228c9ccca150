#!/usr/bin/env python3
"""Writes the eqcheck job that proves the synthesized netlist against the RTL reference.

Paths are relative to the build folder, where eqcheck runs.
"""
import argparse


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--netlist", default="syn/lzf_pcmc.v")
    parser.add_argument("--stages", default="syn/stages")
    parser.add_argument("--out", default="syn/equiv")
    args = parser.parse_args()

    reference = f"{args.out}/{args.top}_ref.v"
    boxes = reference + ".boxes"
    # Registers are free (mode replace): synthesis merges and drops registers, so they do not
    # pair one to one. An x of the RTL is not a don't-care: the netlist must agree whatever it holds.
    lines = [
        "input_paths:",
        f"  - {quoted([reference, boxes])}",
        f"  - {quoted([args.netlist, boxes])}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted([args.lib])}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
        f"hints: {quoted([args.stages])}",
        f"report_json: '{args.out}/report.json'",
        f"log_file: '{args.out}/eqcheck.log'",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
    ]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
