#!/usr/bin/env python3
"""Worst chain of each loop test over its seeds, from the logs of a run of dv/tests/loop_seeds.list."""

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
    print(f"{'test':<22} {'seeds':>5}  {'worst improvement':>24}  {'largest difference':>25}  failed")
    for folder in sorted(path for path in out.iterdir() if path.is_dir()):
        worst = largest = None
        seeds = 0
        failed = []
        for log in sorted(folder.glob("seed*.log"), key=lambda path: int(path.stem[4:])):
            text = log.read_text(errors="replace")
            rows = chain_rows(text)
            if not rows:
                failed.append(f"{log.stem} (no figures)")
                continue
            seeds += 1
            if not re.search(r"^PASS$", text.split("== post", 1)[-1], re.MULTILINE):
                failed.append(log.stem)
            for chain, improvement, difference in rows:
                if worst is None or improvement < worst[0]:
                    worst = (improvement, log.stem, chain)
                if largest is None or abs(difference) > abs(largest[0]):
                    largest = (difference, log.stem, chain)
        if worst is None:
            print(f"{folder.name:<22} {0:>5}  no figures")
            continue
        print(f"{folder.name:<22} {seeds:>5}  {worst[0]:7.1f} dB ({worst[1]}, chain {worst[2]})"
              f"  {largest[0]:+7.1f} dB ({largest[1]}, chain {largest[2]})  "
              f"{', '.join(failed) if failed else '-'}")


if __name__ == "__main__":
    main()
