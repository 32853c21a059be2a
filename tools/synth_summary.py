#!/usr/bin/env python3
"""Print a short summary of one synthesis run from its log and reports."""

import argparse
import pathlib
import re
import sys

FLOW_040 = re.compile(
    r"\[FLOW-040\] (?P<cells>\d+) cells, (?P<registers>\d+) of them registers, "
    r"area (?P<area>\d+(?:\.\d+)?); the clock of (?P<period>\d+) ps is "
    r"(?:(?P<missed>missed by)|met with) (?P<slack>\d+(?:\.\d+)?) ps"
    r"(?P<borders>.*the slack of paths across borders of modules is not known)?"
)
FLOW_046 = re.compile(
    r"\[FLOW-046\] the latest path runs from (?P<start>\S+) to (?P<end>\S+?)"
    r"(?: in module (?P<module>\S+?))?(?P<whole>, by a timing of the whole[^;]*)?; "
)
STAT_CELL = re.compile(r"^\s*(?P<count>\d+)\s+(?P<area>\d+(?:\.\d+)?)\s+(?P<name>\S+)$")
STAT_TOTAL = re.compile(r"^\s*(?P<count>\d+)\s+(?P<area>\d+(?:\.\d+)?)\s+cells$")
STAT_OTHER = (
    re.compile(r"^=== \S+ ===$"),
    re.compile(r"^\s*\d+\s+- port(?: bit)?s$"),
    re.compile(r"^\s*Chip area for module '\S+': \d+(?:\.\d+)?$"),
    re.compile(r"^\s*of which used for sequential elements: \d+(?:\.\d+)? \(\d+(?:\.\d+)?%\)$"),
)
RESULT_LINE = re.compile(r"^(?P<key>cpu|peak memory) (?P<value>\d+(?:\.\d+)?) (?P<unit>s|MB)$")


class ReportError(Exception):
    pass


def one_match(pattern, lines, path, what):
    found = [m for m in map(pattern.search, lines) if m]
    if len(found) != 1:
        raise ReportError(f"{path}: expected one {what} line, found {len(found)}")
    return found[0]


def read_log(path):
    lines = path.read_text(errors="replace").splitlines()
    timing = one_match(FLOW_040, lines, path, "FLOW-040")
    latest = one_match(FLOW_046, lines, path, "FLOW-046")
    slack = float(timing["slack"]) * (-1 if timing["missed"] else 1)
    return {
        "cells": int(timing["cells"]),
        "registers": int(timing["registers"]),
        "area": float(timing["area"]),
        "period": int(timing["period"]),
        "slack": slack,
        "borders": bool(timing["borders"]),
        "start": latest["start"],
        "end": latest["end"],
        "module": latest["module"],
        "whole": bool(latest["whole"]),
    }


def read_stat(path, macro_names):
    macros = {}
    total = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or any(p.match(line) for p in STAT_OTHER):
            continue
        match = STAT_TOTAL.match(line)
        if match:
            if total is not None:
                raise ReportError(f"{path}:{number}: a second cell total")
            total = int(match["count"])
            continue
        match = STAT_CELL.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        if match["name"] in macro_names:
            macros[match["name"]] = macros.get(match["name"], 0) + int(match["count"])
    if total is None:
        raise ReportError(f"{path}: no cell total")
    return total, macros


def read_results(path):
    values = {}
    for line in path.read_text().splitlines():
        match = RESULT_LINE.match(line)
        if match:
            values[match["key"]] = float(match["value"])
    for key in ("cpu", "peak memory"):
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    return values


def read_run(prefix, macro_names):
    log = read_log(pathlib.Path(f"{prefix}.log"))
    cells, macros = read_stat(pathlib.Path(f"{prefix}.stat"), macro_names)
    results = read_results(pathlib.Path(f"{prefix}.results"))
    if cells != log["cells"]:
        raise ReportError(f"{prefix.name}: {cells} cells in the stat file, {log['cells']} in the log")
    return log, macros, results


def slack_text(log):
    timed_by = "a timing of the whole design" if log["whole"] else "the layout estimate"
    return (f"{log['slack']:+.0f} ps at {log['period']} ps by {timed_by}, "
            f"from {log['start']} to {log['end']}"
            + (f" in {log['module']}" if log["module"] else ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("prefix", type=pathlib.Path, help="PREFIX of PREFIX.log, .stat, .results")
    parser.add_argument("--macro", action="append", default=[], help="name of a macro cell")
    parser.add_argument("--part", action="append", default=[],
                        help="a module built alone into PREFIX.MODULE.* and placed in the top as "
                             "a cell of its timing model")
    parser.add_argument("--seconds", type=int, help="wall time of the run")
    args = parser.parse_args()

    name = args.prefix.name
    macro_names = set(args.macro)
    try:
        log, macros, results = read_run(args.prefix, macro_names)
        parts = {}
        for part in args.part:
            part_prefix = args.prefix.with_name(f"{name}.{part}")
            part_log, part_macros, part_results = read_run(part_prefix, macro_names)
            _, places = read_stat(pathlib.Path(f"{args.prefix}.stat"), {part})
            if not places.get(part):
                raise ReportError(f"{name}: no cell {part} in the stat file")
            parts[part] = (places[part], part_log, part_macros, part_results)
    except (OSError, ReportError) as error:
        print(f"synth summary: {error}", file=sys.stderr)
        return 1

    # the top counts each part as one cell of the area of its netlist
    cells = log["cells"]
    registers = log["registers"]
    cpu = results["cpu"]
    memory = results["peak memory"]
    for places, part_log, part_macros, part_results in parts.values():
        cells += places * (part_log["cells"] - 1)
        registers += places * part_log["registers"]
        for macro, count in part_macros.items():
            macros[macro] = macros.get(macro, 0) + places * count
        cpu += part_results["cpu"]
        memory = max(memory, part_results["peak memory"])

    macro_text = ", ".join(f"{count} {macro}" for macro, count in sorted(macros.items())) or "none"
    run_text = f"cpu {cpu:.0f} s, peak memory {memory / 1024:.1f} GB"
    if args.seconds is not None:
        run_text = f"wall {args.seconds} s, " + run_text
    print(f"{name}: {cells} cells ({registers} registers), area {log['area']:.1f} um2")
    print(f"{name}: macros {macro_text}")
    worst = log["slack"]
    print(f"{name}: worst setup slack {slack_text(log)}"
          + (", borders of the parts timed through their models" if parts else ""))
    for part, (places, part_log, _, _) in parts.items():
        worst = min(worst, part_log["slack"])
        print(f"{name}: {part} ({places} places) worst setup slack {slack_text(part_log)}")
    if parts:
        print(f"{name}: worst setup slack of all runs {worst:+.0f} ps")
    if log["borders"]:
        print(f"{name}: paths across the borders of kept modules are not timed")
    print(f"{name}: {run_text}")
    if worst < 0:
        print(f"synth summary: {name} misses the clock by {-worst:.0f} ps", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
