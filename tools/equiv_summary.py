#!/usr/bin/env python3
"""Reads the eqcheck report and fails unless the run proved the designs equivalent.

Usage: equiv_summary.py REPORT.json EXIT_STATUS
"""
import json
import sys


def main():
    report_path, exit_status = sys.argv[1], int(sys.argv[2])
    try:
        with open(report_path) as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"FAIL equivalence: no readable report ({error}), exit {exit_status}")
        return 1

    verdict = report.get("verdict", "none")
    resources = report.get("resources", {})
    counted = report.get("counted", {})
    comparison = report.get("comparison", {})
    stores = counted.get("stores", ["?", "?"])
    print(f"verdict {verdict}, exit {exit_status}")
    print(f"outputs compared {counted.get('outputs_compared', '?')}, "
          f"differences {comparison.get('differences_found', '?')}")
    print(f"registers: reference {stores[0]}, netlist {stores[1]}")
    print(f"wall {resources.get('wall_s', 0):.0f} s, cpu {resources.get('cpu_s', 0):.0f} s, "
          f"peak {resources.get('peak_rss_mb', 0)} MB")
    print(f"claim: {report.get('claim', '')}")
    if report.get("why"):
        print(f"why: {report['why']}")

    if exit_status == 0 and verdict == "EQUIVALENT" and report.get("exit_code") == 0:
        print("PASS equivalence")
        return 0
    print("FAIL equivalence")
    return 1


if __name__ == "__main__":
    sys.exit(main())
