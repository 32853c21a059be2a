#!/usr/bin/env python3
"""Print the figures of routed units and fail where one is missing or misses the target."""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
FIGURE_LINE = re.compile(r"^(?P<name>[a-z_A-Z]+) (?P<value>-?\d+(?:\.\d+)?)$")
COUNTS = ("cells", "macros", "unrouted_nets", "wiring_faults")
FIGURES = COUNTS + ("area",) + tuple(
    f"{check}_{corner}_{kind}" for check in CHECKS for corner in CORNERS
    for kind in ("wns", "tns", "worst")
)
DRC_ENTRY = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+\S.*$")
DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = FIGURE_LINE.match(line)
        if not match or match["name"] not in FIGURES:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if match["name"] in figures:
            raise ReportError(f"{path}:{number}: {match['name']} given twice")
        figures[match["name"]] = float(match["value"])
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_drc(report, metrics):
    if not report.is_file():
        raise ReportError(f"{report}: missing")
    entries = 0
    for number, line in enumerate(report.read_text().splitlines(), 1):
        if DRC_ENTRY.match(line):
            entries += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{report}:{number}: cannot parse '{line}'")
    if not metrics.is_file():
        raise ReportError(f"{metrics}: missing")
    counted = json.loads(metrics.read_text()).get(DRC_METRIC)
    if counted is None:
        raise ReportError(f"{metrics}: no {DRC_METRIC}")
    if int(counted) != entries:
        raise ReportError(f"{report}: {entries} violations, the router counted {counted}")
    return entries


def read_equiv(folder):
    status = folder / "exit"
    if not status.is_file():
        return "not run"
    text = status.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"{status}: cannot parse '{text}'")
    return "pass" if text == "0" else f"fail ({text})"


def read_unit(flow):
    unit_dir = flow.parent
    unit, variant = unit_dir.name, unit_dir.parent.name
    reports = flow / "reports" / "asap7" / unit / variant
    logs = flow / "logs" / "asap7" / unit / variant
    figures = read_figures(reports / "6_figures.rpt")
    figures["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    figures["equiv"] = read_equiv(unit_dir / "equiv")
    return variant, unit, figures


def misses(figures):
    found = []
    for check in CHECKS:
        for corner in CORNERS:
            if figures[f"{check}_{corner}_worst"] < 0:
                found.append(f"{check} {corner}")
    for name in ("drc", "unrouted_nets", "wiring_faults"):
        if figures[name] > 0:
            found.append(name.replace("_", " "))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flows", nargs="+", type=pathlib.Path,
                        help="flow folders, WORK/VARIANT/UNIT/flow")
    args = parser.parse_args()

    header = ("build", "unit", "cells", "macros", "area um2",
              "WC setup wns/tns (worst)", "WC hold", "BC setup", "BC hold",
              "drc", "unrouted", "equiv")
    rows = []
    failed = []
    for flow in args.flows:
        try:
            variant, unit, figures = read_unit(flow)
        except (ReportError, ValueError, OSError) as error:
            print(f"layout_report: {error}", file=sys.stderr)
            failed.append(f"{flow}: unreadable")
            continue
        slack = [
            f"{figures[f'{check}_{corner}_wns']:.0f}/{figures[f'{check}_{corner}_tns']:.0f}"
            f" ({figures[f'{check}_{corner}_worst']:+.0f})"
            for corner in CORNERS for check in CHECKS
        ]
        rows.append((variant, unit, f"{figures['cells']:.0f}", f"{figures['macros']:.0f}",
                     f"{figures['area']:.0f}", *slack, f"{figures['drc']}",
                     f"{figures['unrouted_nets']:.0f}", figures["equiv"]))
        for miss in misses(figures):
            failed.append(f"{variant}/{unit}: {miss}")

    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if failed:
        print("layout_report: " + "; ".join(failed), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
