#!/usr/bin/env python3
"""Prove listed mutants equal to the design they were drawn from.

Each line of dv/mutants/equivalent.list names a mutant, the method, the module at whose
ports the two are compared and its sources. The original and the mutated sources are copied
apart and proved equal, by tools/mutant_equiv.sh (method netlist), by the Yosys equivalence
commands with induction over matched signals (method induct), or by sequential equivalence of a
miter from the state with every register at zero in ABC (method sec). A mutant counts as
equivalent only when its proof passes.
"""

import argparse
import os
import pathlib
import shlex
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
LIST = ROOT / "dv" / "mutants" / "equivalent.list"
METHODS = ("netlist", "induct", "sec")
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402


def read_list():
    entries = {}
    for line in LIST.read_text().splitlines():
        words = shlex.split(line, comments=True)
        if len(words) < 4:
            continue
        options = dict(word.split("=", 1) for word in words[3:] if "=" in word)
        entries[words[0]] = {"method": words[1], "top": words[2], "options": options,
                             "sources": [word for word in words[3:] if "=" not in word]}
    return entries


def copy_sources(folder, sources, row=None):
    for source in ["rtl/gd_defs.vh"] + sources:
        target = folder / source
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copyfile(ROOT / source, target)
    if row is None:
        return None
    if row["file"] not in sources:
        return "file not listed"
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def netlist_command(work, entry):
    for side in ("golden", "mutant"):
        folder = work / "in" / side
        (work / "in" / f"{side}.f").write_text(
            "\n".join([f"+incdir+{folder / 'rtl'}"] +
                      [str(folder / source) for source in entry["sources"]]) + "\n")
    return [str(ROOT / "tools" / "mutant_equiv.sh"), str(work), entry["top"],
            str(work / "in" / "golden.f"), str(work / "in" / "mutant.f")]


def induct_command(work, entry):
    steps = int(entry["options"].get("steps", "4"))
    unmatched = [name for name in entry["options"].get("unmatched", "").split(",") if name]
    (work / "unmatched.txt").write_text("".join(name + "\n" for name in unmatched))
    script = []
    for side, name in (("golden", "gold"), ("mutant", "gate")):
        folder = work / "in" / side
        script += [f"read_verilog -I {folder / 'rtl'} " +
                   " ".join(str(folder / source) for source in entry["sources"]),
                   f"prep -flatten -top {entry['top']}",
                   f"rename {entry['top']} {name}",
                   f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold",
               "design -copy-from gate -as gate gate",
               f"equiv_make -blacklist {work / 'unmatched.txt'} gold gate equiv",
               "hierarchy -top equiv",
               "async2sync",
               f"equiv_simple -seq {steps}",
               f"equiv_induct -seq {steps}",
               "equiv_status -assert"]
    (work / "equiv.ys").write_text("\n".join(script) + "\n")
    return ["yosys", "-q", "-l", str(work / "yosys.log"), str(work / "equiv.ys")]


def sec_command(work, entry):
    script = []
    for side, name in (("golden", "gold"), ("mutant", "gate")):
        folder = work / "in" / side
        script += [f"read_verilog -I {folder / 'rtl'} " +
                   " ".join(str(folder / source) for source in entry["sources"]),
                   f"rename {entry['top']} {name}"]
    script += ["proc", "opt_clean", "miter -equiv -flatten -ignore_gold_x gold gate miter",
               "hierarchy -top miter", "setundef -init -zero", "techmap", "opt -fast",
               "dffunmap", "abc -g AND", f"write_aiger -zinit {work / 'miter.aig'}"]
    (work / "miter.ys").write_text("\n".join(script) + "\n")
    # ABC prints its verdict and exits 0 either way, so the verdict line decides
    return ["sh", "-c", f"yosys -q {work / 'miter.ys'} && "
            f"yosys-abc -c 'read_aiger {work / 'miter.aig'}; dprove' | tee {work / 'abc.log'} && "
            f"grep -q '^Networks are equivalent' {work / 'abc.log'}"]


def prove(mutant, out, entries=None, rows=None):
    """Returns 'equivalent', 'not proved' or why the proof could not be set up."""
    entries = entries if entries is not None else read_list()
    rows = rows if rows is not None else {row["id"]: row for row in mutants.read_table()}
    if mutant not in entries:
        return "no proof"
    if mutant not in rows:
        return "no row"
    entry = entries[mutant]
    if entry["method"] not in METHODS:
        return "no method"
    work = out / mutant
    if work.exists():
        shutil.rmtree(work)
    (work / "in").mkdir(parents=True)
    copy_sources(work / "in" / "golden", entry["sources"])
    problem = copy_sources(work / "in" / "mutant", entry["sources"], rows[mutant])
    if problem:
        return problem
    if entry["method"] == "netlist":
        command = netlist_command(work, entry)
    elif entry["method"] == "sec":
        command = sec_command(work, entry)
    else:
        command = induct_command(work, entry)
    environment = dict(os.environ, TMPDIR="/tmp")
    if "reset" in entry["options"]:
        environment["RESET"] = entry["options"]["reset"]
    with (work / "equiv.log").open("w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=environment)
    return "equivalent" if result.returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutants", nargs="*", help="mutant ids, every listed one if none")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutant_equiv"))
    args = parser.parse_args()
    entries = read_list()
    rows = {row["id"]: row for row in mutants.read_table()}
    out = pathlib.Path(args.out).resolve()
    failed = 0
    for mutant in args.mutants or sorted(entries):
        status = prove(mutant, out, entries, rows)
        print(f"{mutant}  {status:<12} {out / mutant / 'equiv.log'}", flush=True)
        failed += status not in ("equivalent", "line gone")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
