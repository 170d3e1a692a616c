#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Every line of a unit's final timing report matches one of these.
KNOWN_LINES = [
    r"design \S+, stage final, clock period \d+ ps",
    r"standard cells \d+, macros \d+, \d+ ports with minimum and maximum delays",
    r"size \S+",
    r"instance\s+cells\s+macros",
    r"\S+\s+\d+\s+\d+",
    r"corner\s+setup slack \(ps\)\s+hold slack \(ps\)",
    r"(WC|BC)\s+-?[\d.]+\s+-?[\d.]+",
    r"unrouted nets \d+",
    r"power (WC|BC) [\d.e+-]+ W, activity \S+",
    r"worst (max|min) paths at (WC|BC): slack \(ps\), depth, start -> end",
    r"(all|flops)\s+-?[\d.]+\s+\d+\s+\S+ -> \S+",
    r"",
]

# Every one of these must be present, each once.
SECTIONS = [
    r"design \S+, stage final, clock period \d+ ps",
    r"standard cells \d+, macros \d+, \d+ ports with minimum and maximum delays",
    r"size \S+",
    r"instance\s+cells\s+macros",
    r"corner\s+setup slack \(ps\)\s+hold slack \(ps\)",
    r"unrouted nets \d+",
] + [rf"{corner}\s+-?[\d.]+\s+-?[\d.]+" for corner in CORNERS] \
  + [rf"power {corner} [\d.e+-]+ W, activity \S+" for corner in CORNERS] \
  + [rf"worst {check} paths at {corner}: slack \(ps\), depth, start -> end"
     for corner in CORNERS for check in ("max", "min")]


def fail(message):
    print(f"layout_report: {message}", file=sys.stderr)
    sys.exit(1)


def metric(path, key):
    if not path.is_file():
        fail(f"missing report {path}")
    values = json.loads(path.read_text())
    if key not in values:
        fail(f"{path} has no {key}")
    return values[key]


def unit_summary(work, unit):
    report = work / f"{unit}_final.txt"
    if not report.is_file():
        fail(f"missing report {report}")
    lines = report.read_text().splitlines()
    for number, line in enumerate(lines, 1):
        if not any(re.fullmatch(pattern, line) for pattern in KNOWN_LINES):
            fail(f"{report}:{number}: unparsed line: {line}")
    for section in SECTIONS:
        found = [line for line in lines if re.fullmatch(section, line)]
        if len(found) != 1:
            fail(f"{report} has {len(found)} lines matching '{section}', not one")

    def field(pattern):
        for line in lines:
            found = re.fullmatch(pattern, line)
            if found:
                return found.groups()
        fail(f"{report} has no line matching '{pattern}'")

    (design,) = field(r"design (\S+), stage final, clock period \d+ ps")
    if design != unit:
        fail(f"{report} is the report of {design}")
    slack = {}
    for corner in CORNERS:
        setup, hold = field(rf"{corner}\s+(-?[\d.]+)\s+(-?[\d.]+)")
        slack[corner] = (float(setup), float(hold))
    (size,) = field(r"size (\S+)")
    cells, macros = field(r"standard cells (\d+), macros (\d+), .*")
    (unrouted,) = field(r"unrouted nets (\d+)")
    power, activity = field(r"power WC ([\d.e+-]+) W, activity (\S+)")

    logs = work / "logs" / "asap7" / unit / "base"
    area = metric(logs / "6_report.json", "finish__design__instance__area")
    utilisation = metric(logs / "6_report.json", "finish__design__instance__utilization")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")

    problems = []
    if int(unrouted) > 0:
        problems.append(f"{unrouted} unrouted nets")
    if int(drc) > 0:
        problems.append(f"{drc} DRC violations")
    for corner, (setup, hold) in slack.items():
        if setup < 0 or hold < 0:
            problems.append(f"negative slack at {corner} (setup {setup}, hold {hold})")

    row = (f"{unit:<18} {size:<5} {int(cells):>7} {int(macros):>6} {area:>10.1f} {100 * utilisation:>5.1f} "
           f"{slack['WC'][0]:>9.1f} {slack['BC'][1]:>8.1f} {int(drc):>4} {int(unrouted):>8} "
           f"{1000 * float(power):>9.3f}  {Path(activity).name}")
    return row, problems


def main():
    if len(sys.argv) < 3:
        fail("usage: layout_report.py WORK_FOLDER UNIT_OR_PARTITION...")
    work = Path(sys.argv[1])
    print("unit or partition  size    cells macros area (um2) util%  WC setup  BC hold  DRC unrouted  power mW  activity")
    problems = []
    for unit in sys.argv[2:]:
        row, unit_problems = unit_summary(work, unit)
        print(row)
        problems += [f"{unit}: {problem}" for problem in unit_problems]
    for problem in problems:
        print(f"layout_report: {problem}", file=sys.stderr)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
