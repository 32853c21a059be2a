#!/usr/bin/env python3
"""Cut the supply pins of an abstract LEF down to the shapes on one layer."""

import argparse
import pathlib
import re

SUPPLY_PIN = re.compile(r"^\s*PIN\s+(VDD|VSS)\s*$")
LAYER = re.compile(r"^\s*LAYER\s+(\S+)\s*;")
SHAPE = re.compile(r"^\s*(RECT|POLYGON|PATH|VIA)\b")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lef", type=pathlib.Path)
    parser.add_argument("layer", help="routing layer whose shapes stay, e.g. M8")
    args = parser.parse_args()

    source = args.lef.with_suffix(".full.lef")
    args.lef.replace(source)
    kept = 0
    with source.open() as lef_in, args.lef.open("w") as lef_out:
        pin = None
        layer = None
        for line in lef_in:
            if pin is None:
                match = SUPPLY_PIN.match(line)
                if match:
                    pin = match.group(1)
                lef_out.write(line)
                continue
            if re.match(rf"^\s*END\s+{pin}\s*$", line):
                pin = None
                layer = None
                lef_out.write(line)
                continue
            match = LAYER.match(line)
            if match:
                layer = match.group(1)
                if layer == args.layer:
                    lef_out.write(line)
                continue
            if SHAPE.match(line):
                # vias of the grid below go, and shapes stay only on the given layer
                if not line.lstrip().startswith("VIA") and layer == args.layer:
                    lef_out.write(line)
                    kept += 1
                continue
            lef_out.write(line)
    if kept == 0:
        raise SystemExit(f"{args.lef}: no supply shape on {args.layer}")
    print(f"{args.lef}: {kept} supply shapes on {args.layer} kept")


if __name__ == "__main__":
    main()
