#!/usr/bin/env python3
"""Reads the eqcheck jobs of one netlist and fails unless every job proved its module equivalent.

Usage: equiv_summary.py EQUIV_DIR TOTAL_WALL_MS MODULE...
"""
import json
import sys
from pathlib import Path


def judge(folder):
    """Verdict, exit, wall time in s and notes of one job. Anything unread is a failure."""
    status_path = folder / "status"
    if not status_path.exists():
        return "NOT RUN", "-", 0.0, {}, "no status file"
    words = status_path.read_text().split()
    if len(words) != 2:
        return "UNREAD", "-", 0.0, {}, f"unparsed status: {' '.join(words)}"
    status, wall = words[0], int(words[1]) / 1000
    if status == "reference":
        return "NO REFERENCE", "-", wall, {}, f"see {folder / 'ref.log'}"
    try:
        report = json.loads((folder / "report.json").read_text())
    except (OSError, ValueError) as error:
        return "NO REPORT", status, wall, {}, str(error)
    verdict = report.get("verdict", "none")
    if status != "0" or report.get("exit_code") != 0 or verdict != "EQUIVALENT":
        return verdict, status, wall, report, report.get("why", "")
    return verdict, status, wall, report, ""


def main():
    folder, total_ms, modules = Path(sys.argv[1]), int(sys.argv[2]), sys.argv[3:]
    rows = []
    failed = []
    for module in modules:
        verdict, status, wall, report, note = judge(folder / module)
        counted = report.get("counted", {})
        resources = report.get("resources", {})
        rows.append((module, verdict, status, wall, resources.get("cpu_s"),
                     resources.get("peak_rss_mb"), counted.get("outputs_compared"),
                     counted.get("box_pins_compared"), note))
        if status != "0" or verdict != "EQUIVALENT" or note:
            failed.append(module)

    def shown(value, form="{}"):
        return "-" if value is None else form.format(value)

    print(f"{'job':<16} {'verdict':<14} {'exit':>4} {'wall s':>8} {'cpu s':>8} {'peak MB':>8} "
          f"{'outputs':>8} {'box pins':>8}")
    for module, verdict, status, wall, cpu, peak, outputs, pins, note in rows:
        print(f"{module:<16} {verdict:<14} {status:>4} {wall:>8.1f} {shown(cpu, '{:.1f}'):>8} "
              f"{shown(peak):>8} {shown(outputs):>8} {shown(pins):>8}")
        if note:
            print(f"  {note}")
    longest = max(rows, key=lambda row: row[3])
    print(f"jobs {len(rows)}, proved {len(rows) - len(failed)}, longest {longest[0]} "
          f"{longest[3]:.1f} s, all jobs {total_ms / 1000:.1f} s of wall time")
    # Parameters of the configuration that each reference took (module_params.sh)
    taken = {}
    for module in modules:
        path = folder / module / "params.txt"
        if path.exists() and path.read_text().strip():
            taken.setdefault(path.read_text().strip(), []).append(module)
    for parameters, names in sorted(taken.items()):
        print(f"reference with {parameters} ({len(names)} jobs): {' '.join(names)}")
    reconnected = folder / "reconnected.txt"
    if reconnected.exists():
        print(f"split: {reconnected.read_text().strip()}")
    claims = {row[0]: "" for row in rows}
    for module in modules:
        path = folder / module / "report.json"
        if path.exists():
            try:
                claims[module] = json.loads(path.read_text()).get("claim", "")
            except ValueError:
                pass
    for claim in sorted(set(claims.values()) - {""}):
        print(f"claim ({sum(1 for value in claims.values() if value == claim)} jobs): {claim}")

    if failed:
        print(f"FAIL equivalence: {' '.join(failed)}")
        return 1
    print("PASS equivalence")
    return 0


if __name__ == "__main__":
    sys.exit(main())
