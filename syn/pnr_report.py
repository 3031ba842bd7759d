#!/usr/bin/env python3
"""Layout results of make pnr, one row per run."""

import os
import re
import sys

CHECK_LINE = re.compile(
    r"^(?:slack (WC|BC) (setup|hold) (-?[\d.]+) (-?[\d.]+)"
    r"|(unrouted|cells|macros) (\d+)"
    r"|area ([\d.]+))$"
)


def read_run(out, name):
    base = os.path.join(out, name)
    reports = os.path.join(base, "reports", "asap7", name, "base")
    logs = os.path.join(base, "logs", "asap7", name, "base")
    problems = []
    row = {"run": name}

    # Own timing and routing check
    check = os.path.join(reports, "6_check.rpt")
    if not os.path.isfile(check):
        return row, [f"{check} is missing"]
    for line in open(check).read().splitlines():
        match = CHECK_LINE.match(line)
        if not match:
            problems.append(f"unparsed line in {check}: {line!r}")
        elif match.group(1):
            corner, kind = match.group(1), match.group(2)
            row[f"{corner} {kind}"] = float(match.group(3))
            row[f"{corner} {kind} tns"] = float(match.group(4))
        elif match.group(5):
            row[match.group(5)] = int(match.group(6))
        else:
            row["area"] = float(match.group(7))
    for key in ("WC setup", "WC hold", "BC setup", "BC hold", "unrouted", "cells", "macros", "area"):
        if key not in row:
            problems.append(f"no '{key}' in {check}")

    # Router violations
    drc = os.path.join(reports, "5_route_drc.rpt")
    route_log = os.path.join(logs, "5_2_route.log")
    if not os.path.isfile(drc):
        problems.append(f"{drc} is missing")
    else:
        row["drc"] = sum(1 for line in open(drc) if line.startswith("violation type"))
    if not os.path.isfile(route_log):
        problems.append(f"{route_log} is missing")
    else:
        counts = re.findall(r"Number of violations = (\d+)", open(route_log).read())
        if not counts:
            problems.append(f"no violation count in {route_log}")
        elif "drc" in row and int(counts[-1]) != row["drc"]:
            problems.append(f"{route_log} ends with {counts[-1]} violations, the report lists {row['drc']}")

    # Verdict
    for key in ("WC setup", "WC hold", "BC setup", "BC hold"):
        if row.get(key, 0.0) < 0:
            problems.append(f"{key} slack {row[key]:.1f} ps")
    if row.get("unrouted", 0):
        problems.append(f"{row['unrouted']} nets not routed")
    if row.get("drc", 0):
        problems.append(f"{row['drc']} router DRC violations")
    return row, problems


def main():
    out = sys.argv[1]
    failed = False
    print(f"{'Run':<18} {'Cells':>7} {'Macros':>6} {'Area um2':>9} {'WC setup':>9} {'WC hold':>8} "
          f"{'BC setup':>9} {'BC hold':>8} {'DRC':>4}  Result")
    for name in sys.argv[2:]:
        row, problems = read_run(out, name)

        def cell(key, width, form):
            return format(row[key], form).rjust(width) if key in row else "-".rjust(width)

        print(f"{name:<18} {cell('cells', 7, 'd')} {cell('macros', 6, 'd')} {cell('area', 9, '.0f')} "
              f"{cell('WC setup', 9, '.1f')} {cell('WC hold', 8, '.1f')} {cell('BC setup', 9, '.1f')} "
              f"{cell('BC hold', 8, '.1f')} {cell('drc', 4, 'd')}  {'FAIL' if problems else 'pass'}")
        for problem in problems:
            print(f"    {problem}")
        failed = failed or bool(problems)
    print("Slack in ps after routing, from extracted parasitics with a propagated clock.")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
