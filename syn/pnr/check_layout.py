#!/usr/bin/env python3
# =============================================================================
# check_layout.py : layout verdict from the flow's reports
# =============================================================================
"""Reads the reports of one or more layouts of the stock flow and prints one
line of figures for each. Exits 1 if a layout fails, or if a report, a
section or a line of one is missing or cannot be read."""

import glob
import json
import os
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
CORNER_HEAD = re.compile(r"^corner (\w+) (max|min)$")
GROUP_SLACK = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
NETS_LINE = re.compile(r"^nets (\d+) unrouted (\d+)$")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as handle:
        metrics = json.load(handle)
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        values[key] = metrics[key]
    return values


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if not lines:
        raise ReportError(f"{path}: empty")
    return lines


# -----------------------------------------------------------------------------
# One layout
# -----------------------------------------------------------------------------
def check_layout(work_home):
    name = os.path.basename(os.path.normpath(work_home))
    logs = os.path.join(work_home, "logs", PLATFORM, name, VARIANT)
    reports = os.path.join(work_home, "reports", PLATFORM, name, VARIANT)

    # Cells, area and macros after routing
    final = read_json(os.path.join(logs, "6_report.json"), (
        "finish__design__instance__count",
        "finish__design__instance__area",
        "finish__design__instance__count__macros",
    ))

    # Router violations
    route = read_json(os.path.join(logs, "5_2_route.json"),
                      ("detailedroute__route__drc_errors",))
    drc = int(route["detailedroute__route__drc_errors"])

    # Setup and hold slack of each corner, the worst of its path groups
    slack = {}
    section = None
    for line in read_lines(os.path.join(reports, "6_corner_slack.rpt")):
        head = CORNER_HEAD.match(line)
        group = GROUP_SLACK.match(line)
        if head:
            section = (head.group(1), head.group(2))
        elif line.startswith("Group") or set(line) == {"-"}:
            continue
        elif group and section:
            value = float(group.group(2))
            slack[section] = min(value, slack.get(section, value))
        else:
            raise ReportError(f"6_corner_slack.rpt: cannot read '{line}'")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slack:
                raise ReportError(f"6_corner_slack.rpt: no {delay} slack at {corner}")

    # Routed nets
    nets_lines = read_lines(os.path.join(reports, "6_routed_nets.rpt"))
    match = NETS_LINE.match(nets_lines[0])
    if not match:
        raise ReportError(f"6_routed_nets.rpt: cannot read '{nets_lines[0]}'")
    nets, unrouted = int(match.group(1)), int(match.group(2))

    # Run time of every step
    step_logs = sorted(glob.glob(os.path.join(logs, "[0-9]_*.log")))
    step_logs = [path for path in step_logs if not path.endswith(".tmp.log")]
    if not step_logs:
        raise ReportError(f"{logs}: no step logs")
    seconds = 0.0
    for path in step_logs:
        times = [ELAPSED.match(line) for line in read_lines(path)]
        times = [match for match in times if match]
        if len(times) != 1:
            raise ReportError(f"{path}: {len(times)} elapsed times, expected one")
        hours, minutes, secs = times[0].groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)

    failures = []
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for (corner, delay), value in sorted(slack.items()):
        if value < 0:
            kind = "setup" if delay == "max" else "hold"
            failures.append(f"{kind} slack {value} ps at {corner}")

    figures = (
        f"{name:18s} cells {int(final['finish__design__instance__count']):>9,}"
        f"  area {float(final['finish__design__instance__area']):>11,.1f} um2"
        f"  macros {int(final['finish__design__instance__count__macros'])}"
        f"  setup WC {slack[('WC', 'max')]:+.1f}  hold BC {slack[('BC', 'min')]:+.1f}"
        f"  setup BC {slack[('BC', 'max')]:+.1f}  hold WC {slack[('WC', 'min')]:+.1f} ps"
        f"  DRC {drc}  nets {nets - unrouted}/{nets}  time {seconds / 60:.1f} min"
    )
    return figures, failures


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main(work_homes):
    if not work_homes:
        print("usage: check_layout.py WORK_HOME...")
        return 1
    failed = False
    for work_home in work_homes:
        try:
            figures, failures = check_layout(work_home)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"FAIL {os.path.basename(work_home)}: {error}")
            failed = True
            continue
        verdict = "FAIL" if failures else "PASS"
        print(f"{verdict} {figures}")
        for failure in failures:
            print(f"     {failure}")
        failed = failed or bool(failures)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
