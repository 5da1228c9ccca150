#!/usr/bin/env python3
"""Pass or fail of one unit's layout: routing, router DRC and slack at both corners."""

import json
import re
import sys
from pathlib import Path


def main():
    build = Path(sys.argv[1])
    unit = sys.argv[2]
    failures = []
    route = build / "logs" / "ihp-sg13g2" / unit / "base" / "5_2_route.json"
    if not route.exists():
        print(f"FAIL pnr {unit}: no routing metrics")
        return 1
    metrics = json.loads(route.read_text())
    drc = metrics.get("detailedroute__route__drc_errors")
    if drc is None:
        failures.append("router DRC count missing")
    elif drc != 0:
        failures.append(f"router DRC violations {drc}")
    print(f"router DRC violations {drc}")

    for corner in ("slow", "fast"):
        log = build / f"sta_{corner}.log"
        text = log.read_text() if log.exists() else ""
        for kind, label in (("max", "setup"), ("min", "hold")):
            match = re.search(rf"^worst slack {kind} (\S+)$", text, re.MULTILINE)
            if not match:
                failures.append(f"no {label} slack at the {corner} corner")
                continue
            slack = float(match.group(1))
            print(f"{label} worst slack at the {corner} corner {slack:.3f} ns")
            if slack < 0:
                failures.append(f"{label} fails at the {corner} corner")

    if failures:
        print(f"FAIL pnr {unit}: " + ", ".join(failures))
        return 1
    print(f"PASS pnr {unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
