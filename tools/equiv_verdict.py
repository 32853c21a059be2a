#!/usr/bin/env python3
"""Verdict of one equivalence run of tools/pnr_unit.sh, from its exit status and report."""

import json
import pathlib
import sys

# the candidate as the job of pnr_unit.sh names it
CANDIDATE = "in/net.v"


class VerdictError(Exception):
    pass


def read_verdict(folder, unit):
    """Return (proved, note) for the run in folder, or raise VerdictError if it can't be read."""
    status_file = folder / "exit"
    report_file = folder / "report.json"
    if not status_file.is_file():
        return False, "equivalence not run"
    status = status_file.read_text().strip()
    if not status.isdigit():
        raise VerdictError(f"{status_file}: cannot parse '{status}'")
    if not report_file.is_file():
        raise VerdictError(f"{report_file}: missing")
    try:
        report = json.loads(report_file.read_text())
        verdict = report["verdict"]
        code = report["exit_code"]
        designs = {design["role"]: design for design in report["designs"]}
        candidate = designs["candidate"]
        golden = designs["golden"]
    except (ValueError, KeyError, TypeError) as error:
        raise VerdictError(f"{report_file}: cannot read ({error!r})") from error

    if code != int(status):
        raise VerdictError(f"{report_file}: exit {code}, the run ended {status}")
    if candidate["inputs"][:1] != [CANDIDATE] or {candidate["top"], golden["top"]} != {unit}:
        raise VerdictError(f"{report_file}: compares {candidate['inputs'][:1]} of "
                           f"{candidate['top']} with {golden['top']}, not {CANDIDATE} of {unit}")
    if status == "0" and verdict == "EQUIVALENT" and report.get("end") == "pass":
        return True, "proved"
    return False, f"equivalence {verdict.lower()} (exit {status})"


def main():
    if len(sys.argv) != 3:
        print(f"usage: {sys.argv[0]} EQUIV_FOLDER UNIT", file=sys.stderr)
        return 2
    try:
        proved, note = read_verdict(pathlib.Path(sys.argv[1]), sys.argv[2])
    except (VerdictError, OSError) as error:
        print(f"equiv_verdict: {error}", file=sys.stderr)
        return 1
    print(note)
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
