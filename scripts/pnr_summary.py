#!/usr/bin/env python3
"""Layout summary of one unit: every net routed, no router DRC violation, no electrical violation
and no negative setup or hold slack at either corner. Exits 1 on a miss or on a missing figure."""

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_checks(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 3 and words[0] in ("setup_slack_ps", "hold_slack_ps") \
                and words[1] in CORNERS:
            figures[(words[0], words[1])] = float(words[2])
        elif len(words) == 2 and words[0] == "unrouted_nets":
            figures[words[0]] = int(words[1])
        else:
            raise ValueError(f"{path}:{number}: line not understood: {line!r}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the unit's layout folder (WORK_HOME)")
    parser.add_argument("unit")
    args = parser.parse_args()

    logs = args.work / "logs" / "asap7" / args.unit / "base"
    reports = args.work / "reports" / "asap7" / args.unit / "base"
    lines = []
    misses = []
    try:
        route = json.loads((logs / "5_2_route.json").read_text())
        final = json.loads((logs / "6_report.json").read_text())
        checks = read_checks(reports / "6_checks.txt")
        figures = {
            "router DRC violations": route["detailedroute__route__drc_errors"],
            "unrouted nets": checks["unrouted_nets"],
            "max slew violations": final["finish__timing__drv__max_slew"],
            "max capacitance violations": final["finish__timing__drv__max_cap"],
            "max fanout violations": final["finish__timing__drv__max_fanout"],
        }
        slacks = {f"{kind} slack at {corner} (ps)": checks[(f"{kind}_slack_ps", corner)]
                  for kind in ("setup", "hold") for corner in CORNERS}
        cells = final["finish__design__instance__count__stdcell"]
        macros = final["finish__design__instance__count__macros"]
        area = final["finish__design__die__area"]
        utilization = final["finish__design__instance__utilization"]
    except (OSError, KeyError, ValueError) as error:
        print(f"{args.unit}: layout figures missing or unreadable: {error}")
        return 1

    lines.append(f"unit {args.unit}")
    lines.append(f"cells {cells} (with fill and taps), macros {macros}, die {area:.0f} um2, "
                 f"utilization {utilization:.3f}")
    for name, value in figures.items():
        lines.append(f"{name} {value}")
        if value != 0:
            misses.append(name)
    for name, value in slacks.items():
        lines.append(f"{name} {value:.1f}")
        if value < 0:
            misses.append(name)
    lines.append("met" if not misses else "MISSED: " + ", ".join(misses))
    text = "\n".join(lines) + "\n"
    (args.work / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
