#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, or run them against their tests.

draw: candidate lines of the unit RTL are shuffled with shuf (fixed random
source) and the first lines that one of the fixed operators applies to are
taken, half of them control lines unless --control and --data say otherwise,
and none whose text a row already holds. --files limits a draw to the named
files (shell patterns) and --since to the lines changed since a revision.
Rows are only appended.
run: each row is applied to a copy of rtl/, dv/ and tools/, the copy is
elaborated by the synthesis lint at 4 chains, and the row's test is run there
with its first seed. A row's line is found by its text, nearest to its
recorded number, and is gone only when the file no longer holds that text. A
row is killed when its test does not pass. A mutant that does not build (the
simulator or the synthesis lint refuses it) has left the table like one whose
line is gone, and one that runs out of time is reported as such, never as
killed. A survivor that dv/mutants/equivalent.list names is proved equal to
the design by scripts/mutant_equiv.py, and the run fails while a survivor is
neither proved nor waived in dv/mutants_waived.list.
"""

import argparse
import collections
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import concurrent.futures
import fnmatch
import threading

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
UNITS = ["regs", "cfr", "act", "bank", "lutb", "obs", "cap", "align", "solve", "guard", "dma",
         "temp"]
GENERATED = {"gd_power_table.v"}

# fixed operator list: (class, pattern, replacement)
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r"\bif \(!", "if ("),
    ("data", r" \+ ", " - "),
    ("data", r" - ", " + "),
    ("data", r">>>", ">>"),
    ("data", r"\+ 1'b1", "+ 1'b0"),
    ("data", r"~", ""),
]

NOTICE = ("# Deliberate test bugs. Each row is applied by scripts/mutants.py to a copy of the "
          "RTL, never to the design itself.\n")
HEADER = "id\tfile\tline\tclass\told\tnew\ttest\n"

# wall clock of one test; a mutant that runs past it is not killed
TIME_LIMIT = 3600
LOG_LIMIT = 1 << 24
BUILD_ERROR = re.compile(r"(syntax error|not found|unknown module|Cannot find|compile failed)",
                         re.IGNORECASE)


def changed_lines(path, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          stdout=subprocess.PIPE, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match[1])
        count = int(match[2]) if match[2] is not None else 1
        numbers.update(range(start, start + count))
    return numbers


def candidates(cls, files=(), since=None):
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            name = str(path.relative_to(ROOT))
            if path.name in GENERATED:
                continue
            if files and not any(fnmatch.fnmatch(name, pattern) for pattern in files):
                continue
            changed = changed_lines(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if changed is not None and number not in changed:
                    continue
                code = text.split("//", 1)[0]
                if not code.strip() or code.strip().startswith(("input", "output", "`", "parameter",
                                                                 "localparam")):
                    continue
                for op_class, pattern, _ in OPERATORS:
                    if op_class == cls and re.search(pattern, code):
                        rows.append(f"{path.relative_to(ROOT)}:{number}")
                        break
    return rows


def line_text(place):
    file_name, number = place.split(":")
    return (ROOT / file_name).read_text().splitlines()[int(number) - 1].strip()


def unit_test(path, tests):
    unit = pathlib.Path(path).parts[1]
    for name in tests:
        if name.startswith(unit + "_"):
            return name
    return "-"


def read_tests():
    tests = {}
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        words = shlex.split(line, comments=True)
        if len(words) >= 4:
            tests[words[0]] = words
    return tests


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.strip() and not line.startswith(("#", "id\t")):
            fields = line.split("\t")
            rows.append(dict(zip(HEADER.strip().split("\t"), fields)))
    return rows


def draw(counts, seed, files=(), since=None):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    tests = read_tests()
    added = []
    for cls in ("control", "data"):
        pool = [c for c in candidates(cls, files, since)
                if (c.split(":")[0], line_text(c)) not in taken]
        source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}{cls}",
                                 "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                                stdout=subprocess.PIPE, check=True).stdout
        random_file = ROOT / "build" / f"shuf_{cls}.bin"
        random_file.parent.mkdir(parents=True, exist_ok=True)
        random_file.write_bytes(source)
        shuffled = subprocess.run(["shuf", f"--random-source={random_file}"],
                                  input="\n".join(pool) + "\n", text=True,
                                  stdout=subprocess.PIPE, check=True).stdout.split()
        for place in shuffled[:counts[cls]]:
            file_name, number = place.split(":")
            code = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            for op_class, pattern, replacement in OPERATORS:
                if op_class == cls and re.search(pattern, code.split("//", 1)[0]):
                    new = re.sub(pattern, replacement, code, count=1)
                    added.append({"file": file_name, "line": number, "class": cls,
                                  "old": code.strip(), "new": new.strip(),
                                  "test": unit_test(file_name, tests)})
                    break
    start = len(rows)
    with TABLE.open("a") as table:
        if start == 0:
            table.write(NOTICE + HEADER)
        for offset, row in enumerate(added):
            table.write("\t".join([f"m{start + offset + 1:02d}", row["file"], row["line"],
                                   row["class"], row["old"], row["new"], row["test"]]) + "\n")
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}")


def find_line(lines, index, text):
    """The line holding text nearest to index, because edits above it move it."""
    places = [number for number, line in enumerate(lines) if line.strip() == text]
    if not places:
        return None
    return min(places, key=lambda number: (abs(number - index), number))


def reap(process):
    """Exit code and CPU seconds of a child whose output has been read to the end."""
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def run_one(row, tests, out):
    spent = [0.0]
    result = apply_and_run(row, tests, out, spent)
    return result + (spent[0],)


def apply_and_run(row, tests, out, spent):
    work = out / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, work / folder)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = find_line(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return row["id"], "line gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if row["test"] not in tests:
        return row["id"], "no test", ""
    log = work / "run.log"
    elab = subprocess.Popen(["tools/elab_check.sh", "rtl/gd_top_obs1.f", "4"], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace")
    elab_output = elab.stdout.read()
    elab_code, spent[0] = reap(elab)
    if elab_code != 0:
        log.write_text(elab_output)
        return row["id"], "no build", str(log)
    words = tests[row["test"]]
    command = ["tools/sim_run.sh", words[1], words[2], words[3].split(",")[0]] + words[4:]
    code, last, passed, build_error, cpu = run_logged(command, work, log)
    spent[0] += cpu
    if code is None:
        return row["id"], "time-out", str(log)
    if build_error and not passed:
        return row["id"], "no build", str(log)
    if code == 0 and last == "PASS":
        return row["id"], "survived", str(log)
    return row["id"], "killed", str(log)


def run_logged(command, cwd, log_path):
    """Exit code (None past the time limit), last line, whether any line is PASS, whether a
    build error was printed and the CPU seconds of the run. The output streams to the log,
    which keeps its first LOG_LIMIT characters and its last lines, because a mutant can print
    gigabytes before it stops."""
    timed_out = []
    last, passed, build_error, written = "", False, False, 0
    tail = collections.deque(maxlen=200)
    with log_path.open("w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace")
        timer = threading.Timer(TIME_LIMIT, lambda: (timed_out.append(1), process.kill()))
        timer.start()
        try:
            for line in process.stdout:
                if written < LOG_LIMIT:
                    log.write(line)
                    written += len(line)
                else:
                    tail.append(line)
                text = line.strip()
                if text:
                    last = text
                    passed = passed or text == "PASS"
                    build_error = build_error or BUILD_ERROR.search(text) is not None
            code, cpu = reap(process)
        finally:
            timer.cancel()
        if tail:
            log.write(f"... output cut after {LOG_LIMIT} characters, its last lines:\n")
            log.writelines(tail)
    return (None if timed_out else code), last, passed, build_error, cpu


def read_waived():
    path = ROOT / "dv" / "mutants_waived.list"
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")}


def run(only_tests, jobs, out):
    rows = read_table()
    tests = read_tests()
    known = set()
    known_path = ROOT / "dv" / "known_failing.list"
    if known_path.exists():
        known = {line.split()[0] for line in known_path.read_text().splitlines()
                 if line.strip() and not line.startswith("#")}
    joined = [row for row in rows if row["test"] in tests and row["test"] not in known]
    if only_tests:
        joined = [row for row in joined if row["test"] in only_tests]
    if not joined:
        print("no mutant has a passing unit test to run against")
        return 1
    # the proof of a listed survivor starts as soon as its run ends, beside the other runs
    import mutant_equiv
    proofs = mutant_equiv.read_list()
    table = {row["id"]: row for row in rows}
    results = {}
    durations = {}
    proving = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = [pool.submit(run_one, row, tests, out) for row in joined]
        for future in concurrent.futures.as_completed(runs):
            mutant, status, log, seconds = future.result()
            results[mutant] = status
            durations[mutant] = seconds
            print(f"{mutant}  {status:<9} {seconds:6.0f} s CPU  {log}", flush=True)
            if status == "survived" and mutant in proofs:
                proof = pool.submit(mutant_equiv.prove, mutant, out / "equiv", proofs, table)
                proving[proof] = mutant
        for future in concurrent.futures.as_completed(proving):
            mutant = proving[future]
            verdict = future.result()
            if verdict == "equivalent":
                results[mutant] = "equivalent"
            print(f"{mutant}  {verdict:<9} {out / 'equiv' / mutant / 'equiv.log'}", flush=True)

    out.mkdir(parents=True, exist_ok=True)
    (out / "seconds.txt").write_text("".join(f"{mutant} {table[mutant]['test']} {seconds:.1f}\n"
                                             for mutant, seconds in sorted(durations.items())))

    # a row whose line is gone has left the table; anything else must be killed or proved
    waived = read_waived()
    settled = ("killed", "equivalent", "line gone", "no build")
    failing = sorted(m for m, s in results.items() if s not in settled and m not in waived)
    counts = {}
    for status in results.values():
        counts[status] = counts.get(status, 0) + 1
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())) +
          f", {len(rows) - len(joined)} not joined to a test")
    for mutant in sorted(m for m, s in results.items() if s not in settled):
        print(f"{mutant}  {results[mutant]}, " + ("waived" if mutant in waived else "open"))
    if not counts.get("killed"):
        print("no mutant was killed, so the run itself is suspect")
        return 1
    return 1 if failing else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--count", type=int, default=30,
                        help="rows to draw, half of them control lines")
    parser.add_argument("--control", type=int,
                        help="control rows to draw, with --data in place of --count")
    parser.add_argument("--data", type=int)
    parser.add_argument("--seed", default="gorontalo")
    parser.add_argument("--files", default="",
                        help="draw only from these files, comma-separated shell patterns")
    parser.add_argument("--since", help="draw only from lines changed since this revision")
    parser.add_argument("--tests", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"),
                        help="work folder of the run, one copy per row")
    args = parser.parse_args()
    if args.action == "draw":
        if args.control is not None or args.data is not None:
            counts = {"control": args.control or 0, "data": args.data or 0}
        else:
            counts = {"control": args.count // 2, "data": args.count - args.count // 2}
        draw(counts, args.seed, list(filter(None, args.files.split(","))), args.since)
        return 0
    return run(set(filter(None, args.tests.split(","))), args.jobs,
               pathlib.Path(args.out).resolve())


if __name__ == "__main__":
    sys.exit(main())
