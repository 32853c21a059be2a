#!/usr/bin/env python3
"""Worst chain of each loop test over its seeds, from the logs of a run of dv/tests/loop_seeds.list.

The checks of a run are told apart by their scripts, so a run checked by check_loop.py and
check_loop_undamped.py counts for the test and for its undamped variant.
"""

import pathlib
import re
import sys


def chain_rows(text):
    """(chain, improvement, difference) of every chain of the ACLR table of a check's output."""
    rows = []
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if not line.startswith("chain  bypass"):
            continue
        for row in lines[index + 1:]:
            words = row.split()
            if not words or not words[0].isdigit():
                break
            # the column "reached at" reads "update N" or "not reached"
            reached = next(k for k, word in enumerate(words) if k and not word[-1].isdigit())
            rows.append((int(words[0]), float(words[reached - 1]), float(words[reached + 2])))
        break
    return rows


def main():
    out = pathlib.Path(sys.argv[1])
    results = {}
    for folder in sorted(path for path in out.iterdir() if path.is_dir()):
        for log in sorted(folder.glob("seed*.log"), key=lambda path: int(path.stem[4:])):
            sections = re.split(r"^== post (\S+)$", log.read_text(errors="replace"), flags=re.M)
            if len(sections) == 1:
                results.setdefault(folder.name, []).append((log.stem, [], False))
            for script, text in zip(sections[1::2], sections[2::2]):
                name = folder.name + ("_undamped" if "undamped" in script else "")
                passed = re.search(r"^PASS$", text, re.M) is not None
                results.setdefault(name, []).append((log.stem, chain_rows(text), passed))

    print(f"{'test':<20} {'seeds':>5}  {'worst improvement':>24}  {'largest difference':>25}  failed")
    for name, runs in sorted(results.items()):
        worst = largest = None
        failed = [seed if rows else f"{seed} (no figures)" for seed, rows, passed in runs
                  if not passed]
        for seed, rows, _ in runs:
            for chain, improvement, difference in rows:
                if worst is None or improvement < worst[0]:
                    worst = (improvement, seed, chain)
                if largest is None or abs(difference) > abs(largest[0]):
                    largest = (difference, seed, chain)
        if worst is None:
            print(f"{name:<20} {len(runs):>5}  no figures")
            continue
        print(f"{name:<20} {len(runs):>5}  {worst[0]:7.1f} dB ({worst[1]}, chain {worst[2]})"
              f"  {largest[0]:+7.1f} dB ({largest[1]}, chain {largest[2]})  "
              f"{', '.join(failed) if failed else '-'}")


if __name__ == "__main__":
    main()
