#!/usr/bin/env python3
"""Read the sign-off figures of a routed layout and fail on any miss.

Reads signoff.txt, written by signoff.tcl after the flow's final report, and
the router's DRC report 5_route_drc.rpt, both in the flow's reports folder.
A missing file, a missing figure or a line that cannot be parsed fails.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_FIGURES = ("setup_worst_slack_ps", "setup_total_negative_ps",
                  "hold_worst_slack_ps", "hold_total_negative_ps")
COUNTS = ("cells", "physical_cells", "signal_nets", "unrouted_nets", "ports", "ports_untimed", "ports_without_max_delay",
          "ports_without_min_delay")

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
CORNER_LINE = re.compile(rf"^(\w+) (\w+) ({NUMBER})$")
COUNT_LINE = re.compile(r"^(\w+) ([0-9]+)$")

# lines of one violation in the router's report
DRC_START = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs|bbox|congestion information|comment)\b.*$")


def fail(message):
    print(f"read_reports: {message}", file=sys.stderr)
    sys.exit(1)


def read_signoff(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = CORNER_LINE.match(line)
        if match and match.group(1) in CORNER_FIGURES and match.group(2) in CORNERS:
            figures[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = COUNT_LINE.match(line)
        if match and match.group(1) in COUNTS:
            figures[match.group(1)] = int(match.group(2))
            continue
        fail(f"{path}:{number}: unparsed line '{line}'")

    wanted = [(name, corner) for corner in CORNERS for name in CORNER_FIGURES] + list(COUNTS)
    missing = [key for key in wanted if key not in figures]
    if missing:
        fail(f"{path}: missing {', '.join(' '.join(k) if isinstance(k, tuple) else k for k in missing)}")
    return figures


def count_violations(path):
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_START.match(line):
            violations += 1
        elif violations > 0 and DRC_DETAIL.match(line):
            continue
        elif line.strip():
            fail(f"{path}:{number}: unparsed line '{line}'")
    return violations


def main():
    if len(sys.argv) != 2:
        fail("usage: read_reports.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    signoff = reports / "signoff.txt"
    drc = reports / "5_route_drc.rpt"
    for path in (signoff, drc):
        if not path.is_file():
            fail(f"no report {path}")

    figures = read_signoff(signoff)
    violations = count_violations(drc)

    misses = []
    print(f"{'cells':<28} {figures['cells']}")
    print(f"{'physical_cells':<28} {figures['physical_cells']}")
    print(f"{'signal_nets':<28} {figures['signal_nets']}")
    print(f"{'unrouted_nets':<28} {figures['unrouted_nets']}")
    print(f"{'router_drc_violations':<28} {violations}")
    if figures["signal_nets"] == 0:
        misses.append("no signal net in the layout")
    if figures["unrouted_nets"] != 0:
        misses.append(f"{figures['unrouted_nets']} unrouted nets")
    if violations != 0:
        misses.append(f"{violations} router DRC violations")
    print(f"{'ports':<28} {figures['ports']}")
    print(f"{'ports_untimed':<28} {figures['ports_untimed']}")
    for name in ("ports_without_max_delay", "ports_without_min_delay"):
        print(f"{name:<28} {figures[name]}")
        if figures[name] != 0:
            misses.append(f"{figures[name]} {name.replace('_', ' ')}")
    if figures["ports"] == 0:
        misses.append("no port checked for its delays")
    for corner in CORNERS:
        for name in CORNER_FIGURES:
            value = figures[(name, corner)]
            print(f"{name + ' ' + corner:<28} {value:.1f}")
            if value < 0:
                misses.append(f"{name} {corner} {value:.1f}")

    if misses:
        fail("sign-off missed: " + "; ".join(misses))
    print("sign-off met")


if __name__ == "__main__":
    main()
