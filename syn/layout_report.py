#!/usr/bin/env python3
"""Print the figures of routed units and fail where one misses a requirement or can't be read."""

import argparse
import filecmp
import json
import pathlib
import re
import sys

SOURCES = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(SOURCES / "tools"))
from equiv_verdict import VerdictError, read_verdict  # noqa: E402

CLOCK_PERIOD_PS = 2713.0
LAYOUT_SDC = SOURCES / "syn" / "gd_layout.sdc"
CHECKS = ("setup", "hold")
FIGURE_LINE = re.compile(r"^(?P<name>[a-z_A-Z]+) (?P<value>-?\d+(?:\.\d+)?)$")

# counts that must be zero
ZERO_COUNTS = {
    "unrouted_nets": "unrouted nets",
    "wiring_faults": "wiring faults",
    "final_drc": "DRC violations on the final layout",
    "antenna_violations": "antenna violations",
    "unannotated_drivers": "drivers without parasitics",
    "no_input_delay": "inputs without delay",
    "no_output_delay": "outputs without delay",
    "multiple_clock": "clock pins with several clocks",
    "no_clock": "unclocked register pins",
    "loops": "combinational loops",
    "generated_clocks": "unconnected generated clocks",
    "clock_gating": "unchecked clock gates",
    "unconstrained_endpoints": "unconstrained endpoints",
}
OTHER_FIGURES = ("cells", "macros", "area", "parasitics_extracted", "clock_period")

DRC_ENTRY = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+\S.*$")
DRC_METRIC = "detailedroute__route__drc_errors"

PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*\s-(min|max)\s.*\[get_ports \{([^}]*)\}\]$")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]$")


class Unreadable(Exception):
    pass


def text_of(path):
    if not path.is_file():
        raise Unreadable(f"{path}: missing")
    return path.read_text()


def same_file(first, second):
    text_of(first)
    text_of(second)
    return filecmp.cmp(first, second, shallow=False)


def layout_corners():
    match = re.search(r"^export CORNERS\s*=\s*(.+)$",
                      (SOURCES / "syn" / "config.mk").read_text(), re.MULTILINE)
    if not match:
        raise SystemExit("layout_report: syn/config.mk sets no CORNERS")
    return match[1].split()


def read_figures(path, corners, unreadable):
    """The figures that can be read, each missing or unparsed one noted in unreadable."""
    expected = set(ZERO_COUNTS) | set(OTHER_FIGURES) | {
        f"{check}_{corner}_{kind}" for check in CHECKS for corner in corners
        for kind in ("wns", "tns", "worst")
    }
    figures = {}
    try:
        lines = text_of(path).splitlines()
    except Unreadable as error:
        unreadable.append(str(error))
        return figures
    for number, line in enumerate(lines, 1):
        match = FIGURE_LINE.match(line)
        if not match or match["name"] not in expected or match["name"] in figures:
            unreadable.append(f"{path}:{number}: cannot parse '{line}'")
        else:
            figures[match["name"]] = float(match["value"])
    missing = sorted(expected - set(figures))
    if missing:
        unreadable.append(f"{path}: no {', '.join(missing)}")
    return figures


def read_router_drc(report, metrics):
    """Violations left in the router report, which the route repair hook writes again."""
    entries = 0
    for number, line in enumerate(text_of(report).splitlines(), 1):
        if DRC_ENTRY.match(line):
            entries += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise Unreadable(f"{report}:{number}: cannot parse '{line}'")
    counted = json.loads(text_of(metrics)).get(DRC_METRIC)
    if counted is None:
        raise Unreadable(f"{metrics}: no {DRC_METRIC}")
    if int(counted) != entries:
        raise Unreadable(f"{report}: {entries} violations, the router counted {counted}")
    return entries


def ports_without_delays(netlist, sdc):
    """Data ports of the routed netlist that lack a minimum or a maximum delay."""
    ports = {}
    for line in text_of(netlist).splitlines():
        match = PORT_DECLARATION.match(line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise Unreadable(f"{netlist}: no ports")
    delays = set()
    for line in text_of(sdc).splitlines():
        match = CLOCK_PORT.match(line)
        if match:
            for name in match[1].split():
                ports.pop(name, None)
        match = PORT_DELAY.match(line)
        if match:
            delays.update((match[1], match[2], name) for name in match[3].split())
    return sorted(name for name, direction in ports.items()
                  if not {(direction, "min", name), (direction, "max", name)} <= delays)


def check_unit(flow, corners):
    """Return the figures of one unit, its misses and what could not be read."""
    unit_dir = flow.parent
    unit, variant = unit_dir.name, unit_dir.parent.name
    results = flow / "results" / "asap7" / unit / variant
    reports = flow / "reports" / "asap7" / unit / variant
    logs = flow / "logs" / "asap7" / unit / variant
    figures, misses, unreadable = {}, [], []

    def attempt(check):
        try:
            return check()
        except (Unreadable, VerdictError, ValueError, OSError) as error:
            unreadable.append(str(error))
            return None

    figures.update(read_figures(reports / "6_figures.rpt", corners, unreadable))
    for check in CHECKS:
        for corner in corners:
            worst = figures.get(f"{check}_{corner}_worst", 0)
            if abs(worst) >= 1e6:
                misses.append(f"{check} {corner} not timed")
            elif worst < 0:
                misses.append(f"{check} {corner} {worst:+.0f} ps")
    for name, text in ZERO_COUNTS.items():
        if figures.get(name, 0) != 0:
            misses.append(f"{figures[name]:.0f} {text}")
    if figures.get("parasitics_extracted", 1) != 1:
        misses.append("no parasitics extracted")
    if figures.get("clock_period", CLOCK_PERIOD_PS) != CLOCK_PERIOD_PS:
        misses.append(f"clock period {figures['clock_period']:.1f} ps")

    drc = attempt(lambda: read_router_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json"))
    if drc is not None:
        figures["drc"] = drc
        if drc:
            misses.append(f"{drc} router DRC violations")

    if attempt(lambda: same_file(results / "1_2_yosys.sdc", LAYOUT_SDC)) is False:
        misses.append("constraints differ from syn/gd_layout.sdc")
    gaps = attempt(lambda: ports_without_delays(results / "6_final.v", results / "6_final.sdc"))
    if gaps:
        misses.append(f"{len(gaps)} ports without both minimum and maximum delay ({gaps[0]})")

    synthesized = unit_dir / "synth" / f"{unit}.v"
    if attempt(lambda: same_file(results / "1_2_yosys.v", synthesized)) is False:
        misses.append("layout netlist is not the synthesis netlist")
    verdict = attempt(lambda: read_verdict(unit_dir / "equiv", unit))
    if verdict:
        proved, note = verdict
        figures["equiv"] = note
        if proved and not attempt(lambda: same_file(unit_dir / "equiv" / "in" / "net.v",
                                                    results / "6_final.v")):
            note = "equivalence proved another netlist than 6_final.v"
            proved = False
        if not proved:
            misses.append(note)
    return unit, variant, figures, misses, unreadable


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flows", nargs="+", type=pathlib.Path,
                        help="flow folders, WORK/VARIANT/UNIT/flow")
    args = parser.parse_args()
    corners = layout_corners()

    header = ("build", "unit", "cells", "macros", "area um2",
              *(f"{corner} {check} wns/tns (worst)" for corner in corners for check in CHECKS),
              "drc", "unrouted", "equiv", "result")
    rows = []
    failed = False
    for flow in args.flows:
        unit, variant, figures, misses, unreadable = check_unit(flow, corners)

        def shown(name, form="{:.0f}"):
            return form.format(figures[name]) if name in figures else "?"

        slack = [
            f"{shown(f'{check}_{corner}_wns')}/{shown(f'{check}_{corner}_tns')}"
            f" ({shown(f'{check}_{corner}_worst', '{:+.0f}')})"
            for corner in corners for check in CHECKS
        ]
        result = "; ".join(misses + (["unreadable"] if unreadable else [])) or "pass"
        rows.append((variant, unit, shown("cells"), shown("macros"), shown("area"), *slack,
                     shown("drc"), shown("unrouted_nets"), shown("equiv", "{}"), result))
        for problem in unreadable:
            print(f"layout_report: {variant}/{unit}: {problem}", file=sys.stderr)
        failed = failed or bool(misses or unreadable)

    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
