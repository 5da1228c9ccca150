#!/usr/bin/env python3
"""Self-test of pnr_check.py on the fixture layout in pnr_check_cases and on faults planted in it"""

import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
FIXTURE = HERE / "pnr_check_cases"
UNIT = "lzf_pcmc"
REPORT = Path("reports/ihp-sg13g2") / UNIT / "base/6_finish_corners.rpt"
ROW = re.compile(r"^(?P<end>\S+(?: \([^)]*\))?)(?P<gap1>\s+)(?P<required>-?\d+\.\d+)(?P<gap2>\s+)"
                 r"(?P<arrival>-?\d+\.\d+)\s+(?P<slack>-?\d+\.\d+) \((?:MET|VIOLATED)\)$")

IRQ_D = "u_telemetry/u_irq.q$_DFF_PN0_/D"
IRQ_RESET = "u_telemetry/u_irq.q$_DFF_PN0_/RESET_B"
GATE = "u_gate_port.u_icg/GATE"


def section_span(lines, title):
    start = lines.index(f"== {title}")
    end = next((index for index in range(start + 1, len(lines)) if lines[index].startswith("== ")),
               len(lines))
    return start, end


def set_slack(lines, title, endpoint, slack):
    """Move the arrival of one endpoint row so that its slack becomes the given one."""
    start, end = section_span(lines, title)
    hold = title.startswith("hold")
    for index in range(start, end):
        match = ROW.match(lines[index])
        if match and match["end"].split(" ")[0] == endpoint:
            required = float(match["required"])
            arrival = required + slack if hold else required - slack
            verdict = "MET" if slack >= 0 else "VIOLATED"
            lines[index] = (f"{match['end']}{match['gap1']}{required:.3f}{match['gap2']}"
                            f"{arrival:.3f}   {slack:6.3f} ({verdict})")
            return lines
    raise ValueError(f"no row {endpoint} in '{title}'")


def drop_group(lines, title, group):
    start, end = section_span(lines, title)
    header = next(index for index in range(start, end) if lines[index].endswith(f" group {group}"))
    after = next((index for index in range(header + 1, end) if " group " in lines[index]), end)
    return lines[:header] + lines[after:]


def drop_section(lines, title):
    start, end = section_span(lines, title)
    return lines[:start] + lines[end:]


def add_line(lines, title, text):
    start, _ = section_span(lines, title)
    return lines[:start + 1] + [text] + lines[start + 1:]


def edits(*steps):
    def apply(lines):
        for step, *arguments in steps:
            lines = step(lines, *arguments)
        return lines
    return apply


# Name, change to the passing report, words that the verdict must contain
CASES = [
    ("passing layout", edits(), ["PASS pnr lzf_pcmc"]),
    ("setup at the fast corner",
     edits((set_slack, "setup fast", IRQ_D, -0.020)),
     ["setup fails at the fast corner by 0.020 ns"]),
    ("hold at the slow corner",
     edits((set_slack, "hold slow", IRQ_D, -0.050)),
     ["hold fails at the slow corner by 0.050 ns"]),
    ("reset removal at the slow corner",
     edits((set_slack, "hold slow", IRQ_RESET, -0.030)),
     ["reset removal fails at the slow corner by 0.030 ns"]),
    ("reset recovery at the fast corner",
     edits((set_slack, "setup fast", IRQ_RESET, -0.040)),
     ["reset recovery fails at the fast corner by 0.040 ns"]),
    ("gate enable hold at the slow corner",
     edits((set_slack, "hold slow clock gate enables (1 gates)", GATE, -0.010)),
     [f"clock gate enable {GATE} fails hold at the slow corner by 0.010 ns"]),
    ("hold, removal and gate enable hold at -0.050 ns at the slow corner",
     edits((set_slack, "hold slow", IRQ_D, -0.050),
           (set_slack, "hold slow", IRQ_RESET, -0.050),
           (set_slack, "hold slow clock gate enables (1 gates)", GATE, -0.050)),
     ["hold fails at the slow corner by 0.050 ns",
      "reset removal fails at the slow corner by 0.050 ns",
      f"clock gate enable {GATE} fails hold at the slow corner by 0.050 ns"]),
    ("no reset removal check at the slow corner",
     edits((drop_group, "hold slow", "asynchronous")),
     ["no reset removal check at the slow corner"]),
    ("no reset recovery check at the fast corner",
     edits((drop_group, "setup fast", "asynchronous")),
     ["no reset recovery check at the fast corner"]),
    ("missing endpoint section",
     edits((drop_section, "hold fast")),
     ["report unreadable: missing section 'hold fast'"]),
    ("missing worst path section",
     edits((drop_section, "setup fast worst path")),
     ["report unreadable: missing or unparsed section 'setup fast worst path'"]),
    ("endpoint section without an endpoint",
     edits((drop_group, "setup slow", "asynchronous"), (drop_group, "setup slow", "clk")),
     ["report unreadable: no endpoint in 'setup slow'"]),
    ("endpoint row wrapped onto two lines",
     edits((add_line, "hold slow", IRQ_D + " (sg13g2_dfrbpq_1)")),
     ["report unreadable: unparsed line in 'hold slow'"]),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", type=Path, default=HERE / "pnr_check.py")
    parser.add_argument("--work", type=Path, help="folder for the fixture builds")
    arguments = parser.parse_args()

    if arguments.work:
        shutil.rmtree(arguments.work, ignore_errors=True)
        arguments.work.mkdir(parents=True)
        work = arguments.work
    else:
        work = Path(tempfile.mkdtemp(prefix="pnr_check_test_"))
    original = (FIXTURE / REPORT).read_text().splitlines()

    failed = 0
    for number, (name, change, expected) in enumerate(CASES):
        build = work / f"case_{number}"
        shutil.copytree(FIXTURE, build)
        (build / REPORT).write_text("\n".join(change(list(original))) + "\n")
        run = subprocess.run([sys.executable, str(arguments.check), str(build), UNIT],
                             capture_output=True, text=True, timeout=60)
        verdict = run.stdout.strip().splitlines()[-1] if run.stdout.strip() else run.stderr.strip()
        # A planted slack fault must fail as a slack fault, not as an unreadable report
        should_fail = not expected[0].startswith("PASS")
        good = (run.returncode == (1 if should_fail else 0)
                and all(words in verdict for words in expected)
                and ("unreadable" not in verdict
                     or any("unreadable" in words for words in expected)))
        print(f"{'ok  ' if good else 'FAIL'} {name}: {verdict}")
        failed += not good

    if not arguments.work:
        shutil.rmtree(work)
    print(f"{'FAIL' if failed else 'PASS'} pnr_check self-test: "
          f"{len(CASES) - failed} of {len(CASES)} cases as expected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
