#!/usr/bin/env python3
"""Layout pass check of the ASAP7 flow runs"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
ROUTER_COUNT = re.compile(r"\[INFO DRT-\d+\]\s+Number of violations = (\d+)\.?$")


class ReportError(Exception):
    pass


def read_corner_report(path):
    if not path.is_file():
        raise ReportError(f"missing corner report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        try:
            parse_corner_line(path, number, line, figures)
        except ValueError:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    expected = ["cells", "core_area", "nets", "unrouted_nets"]
    expected += [(corner, check) for corner in CORNERS for check in CHECKS]
    missing = [str(key) for key in expected if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def parse_corner_line(path, number, line, figures):
    fields = line.split()
    if len(fields) == 2 and fields[0] in ("cells", "nets", "unrouted_nets"):
        figures[fields[0]] = int(fields[1])
    elif len(fields) == 2 and fields[0] == "core_area":
        figures["core_area"] = float(fields[1])
    elif len(fields) == 4 and fields[0] == "slack" and fields[1] in CORNERS \
            and fields[2] in CHECKS:
        if fields[3] == "none":
            raise ReportError(f"{path}:{number}: no {fields[2]} path at corner {fields[1]}")
        figures[(fields[1], fields[2])] = float(fields[3])
    else:
        raise ValueError(line)


def count_drc(report, log):
    if not report.is_file():
        raise ReportError(f"missing route DRC report {report}")
    if not log.is_file():
        raise ReportError(f"missing detailed route log {log}")
    listed = sum(1 for line in report.read_text().splitlines()
                 if line.startswith("violation type:"))
    router = None
    for line in log.read_text().splitlines():
        match = ROUTER_COUNT.search(line.strip())
        if match:
            router = int(match.group(1))
    if router is None:
        raise ReportError(f"{log}: no violation count from the detailed router")
    if router != listed:
        raise ReportError(f"{report} lists {listed} violations, the router counted {router}")
    return listed


def run_time(log_dir):
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    seconds = 0.0
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def check_design(flow_dir, platform, design):
    reports = flow_dir / "reports" / platform / design / "base"
    logs = flow_dir / "logs" / platform / design / "base"
    figures = read_corner_report(reports / "6_corners.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    figures["minutes"] = run_time(logs) / 60
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, type=Path, help="WORK_HOME of the flow runs")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("designs", nargs="+", help="design nicknames of the runs")
    args = parser.parse_args()

    failed = 0
    for design in args.designs:
        print(f"pnr-report: {design}")
        try:
            figures = check_design(args.flow, args.platform, design)
        except ReportError as error:
            print(f"pnr-report: {design} FAIL: {error}")
            failed += 1
            continue
        print(f"  cells {figures['cells']}, core area {figures['core_area']:.1f} um2, "
              f"run time {figures['minutes']:.0f} min")
        for corner in CORNERS:
            print(f"  {corner}: WNS {figures[(corner, 'setup')]:.1f} ps, "
                  f"WHS {figures[(corner, 'hold')]:.1f} ps")
        print(f"  nets {figures['nets']}, unrouted {figures['unrouted_nets']}, "
              f"route DRC {figures['drc']}")
        problems = []
        if figures["unrouted_nets"]:
            problems.append(f"{figures['unrouted_nets']} unrouted nets")
        if figures["drc"]:
            problems.append(f"{figures['drc']} DRC violations")
        for corner in CORNERS:
            for check in CHECKS:
                if figures[(corner, check)] < 0:
                    problems.append(f"negative {check} slack at {corner}")
        if problems:
            print(f"pnr-report: {design} FAIL: {', '.join(problems)}")
            failed += 1
        else:
            print(f"pnr-report: {design} PASS")
    if failed:
        print(f"pnr-report: {failed} of {len(args.designs)} runs did not pass")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
