#!/usr/bin/env python3
"""Run the tests of a test list in parallel, one line of result per test."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import threading
import time


def read_names(path):
    names = set()
    if path and path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def read_tests(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = shlex.split(line, comments=True)
        if not words:
            continue
        if len(words) < 4:
            sys.exit(f"{path}:{number}: expected NAME FILELIST TOP SEEDS [ARGS...]")
        name, filelist, top, seeds = words[:4]
        tests.append({
            "name": name,
            "filelist": filelist,
            "top": top,
            "seeds": [seed for seed in seeds.split(",") if seed],
            "args": words[4:],
        })
    return tests


def run_child(command, timeout, stdout=subprocess.PIPE, **options):
    """Exit code (None past the timeout), the output when stdout is a pipe, and the CPU seconds
    of the child and of every process that it waited for."""
    timed_out = []
    process = subprocess.Popen(command, stdout=stdout, stderr=subprocess.STDOUT, **options)
    timer = threading.Timer(timeout, lambda: (timed_out.append(1), process.kill()))
    timer.start()
    try:
        output = None
        if stdout == subprocess.PIPE:
            output = process.stdout.read().decode(errors="replace")
            process.stdout.close()
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return (None if timed_out else process.returncode), output, usage.ru_utime + usage.ru_stime


def run_seed(test, seed, sim, out_dir, timeout):
    run_dir = (out_dir / test["name"] / f"seed{seed}").resolve()
    run_dir.mkdir(parents=True, exist_ok=True)
    log_path = out_dir / test["name"] / f"seed{seed}.log"
    post = [arg[5:] for arg in test["args"] if arg.startswith("post=")]
    sim_args = [arg for arg in test["args"] if not arg.startswith("post=")]
    command = [sim, test["filelist"], test["top"], seed] + sim_args + [f"+outdir={run_dir}"]
    failure = None
    with log_path.open("w") as log:
        log.write(f"== seed {seed}: {shlex.join(command)}\n")
        log.flush()
        code, output, cpu = run_child(command, timeout, env=dict(os.environ, TMPDIR=str(run_dir)))
        log.write(output)
        lines = [line.strip() for line in output.splitlines() if line.strip()]
        if code is None:
            failure = f"seed {seed}: timeout after {timeout} s"
        elif code != 0:
            failure = f"seed {seed}: exit code {code}"
        elif not lines or lines[-1] != "PASS":
            failure = f"seed {seed}: last line is not PASS"
        for script in post if failure is None else []:
            check_code, check_output, check_cpu = run_child([sys.executable, script, str(run_dir)],
                                                            timeout)
            cpu += check_cpu
            log.write(f"== post {script}\n{check_output}")
            check_lines = [line.strip() for line in check_output.splitlines() if line.strip()]
            if check_code != 0 or not check_lines or check_lines[-1] != "PASS":
                failure = f"seed {seed}: {script} did not pass"
    return failure, cpu


def source_size(filelist, seen):
    size = 0
    for line in pathlib.Path(filelist).read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "-f" and words[1] not in seen:
            seen.add(words[1])
            size += source_size(words[1], seen)
        elif len(words) == 1 and pathlib.Path(words[0]).is_file():
            size += pathlib.Path(words[0]).stat().st_size
    return size


def read_seconds(path):
    seconds = {}
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 3:
            seconds[(words[0], words[1])] = float(words[2])
    return seconds


def hinted(test, seed, hint, tests):
    """Seconds of this test and seed in the hint, or else the longest hinted seed of the tests on
    the same file list and top, so that a new test is not left for the end."""
    if (test["name"], seed) in hint:
        return hint[(test["name"], seed)]
    alike = {other["name"] for other in tests
             if (other["filelist"], other["top"]) == (test["filelist"], test["top"])}
    return max([seconds for (name, _), seconds in hint.items() if name in alike], default=None)


def estimate(test, seconds):
    """Seconds of the last run of this test and seed, or else the size of its sources scaled by
    the largest number of a define or parameter (the chain count)."""
    if seconds:
        return seconds
    numbers = [int(word) for arg in test["args"] if arg.startswith(("+define+", "-G"))
               for word in re.findall(r"=(\d+)$", arg)]
    return source_size(test["filelist"], set()) * max([1] + numbers) / 1e6


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", type=pathlib.Path, required=True)
    parser.add_argument("--known-failing", type=pathlib.Path)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--sim", required=True, help="command taking FILELIST TOP SEED [ARGS...]")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per seed")
    parser.add_argument("--only", help="comma-separated test names")
    parser.add_argument("--hint", type=pathlib.Path,
                        help="CPU seconds per seed of an earlier run, for the order of a first run")
    args = parser.parse_args()

    tests = read_tests(args.list)
    known = read_names(args.known_failing)
    if args.only:
        wanted = set(args.only.split(","))
        missing = wanted - {test["name"] for test in tests}
        if missing:
            sys.exit(f"not in {args.list}: {', '.join(sorted(missing))}")
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        sys.exit(f"no tests to run in {args.list}")
    args.out.mkdir(parents=True, exist_ok=True)

    # every seed is a run of its own, the longest first, with the CPU seconds of the last run
    times_path = args.out / "seconds.txt"
    last = read_seconds(times_path) if times_path.exists() else {}
    for test in tests:
        if not pathlib.Path(test["filelist"]).exists():
            test["failure"] = f"no file list {test['filelist']}"
        elif not test["seeds"]:
            test["failure"] = "no seed"
        test["left"] = 0 if "failure" in test else len(test["seeds"])
        test["seconds"] = 0.0
        test["failures"] = []
    runs = [(test, seed) for test in tests if test["left"] for seed in test["seeds"]]
    hint = read_seconds(args.hint) if args.hint and args.hint.exists() else {}
    runs.sort(key=lambda run: estimate(run[0], last.get((run[0]["name"], run[1]))
                                       or hinted(run[0], run[1], hint, tests)), reverse=True)

    counts = {"passed": 0, "failed": 0, "known passed": 0, "known failed": 0}

    def report(test):
        failure = test.get("failure") or "; ".join(test["failures"]) or None
        log_path = args.out / f"{test['name']}.log"
        with log_path.open("w") as log:
            for seed in test["seeds"] if "failure" not in test else []:
                log.write((args.out / test["name"] / f"seed{seed}.log").read_text())
            log.write(f"== {'FAIL ' + failure if failure else 'PASS'}\n")
        is_known = test["name"] in known
        status = "PASS" if failure is None else "FAIL"
        detail = f"  {failure}, see {log_path}" if failure else ""
        print(f"{status + (' (known failing)' if is_known else ''):<21} {test['name']:<32} "
              f"{test['seconds']:7.1f} s CPU{detail}", flush=True)
        counts[("known " if is_known else "") + ("passed" if failure is None else "failed")] += 1

    for test in tests:
        if not test["left"]:
            report(test)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_seed, test, seed, args.sim, args.out, args.timeout): (test, seed)
                   for test, seed in runs}
        for future in concurrent.futures.as_completed(futures):
            test, seed = futures[future]
            failure, seconds = future.result()
            last[(test["name"], seed)] = seconds
            test["seconds"] += seconds
            if failure:
                test["failures"].append(failure)
            test["left"] -= 1
            if not test["left"]:
                report(test)
    times_path.write_text("".join(f"{name} {seed} {seconds:.1f}\n"
                                  for (name, seed), seconds in sorted(last.items())))

    known_run = counts["known passed"] + counts["known failed"]
    print(f"known failing tests: {known_run} run, {counts['known failed']} still failing, "
          f"{counts['known passed']} now passing")
    print(f"{counts['passed']} passed, {counts['failed']} failed, "
          f"{sum(test['seconds'] for test in tests) / 60:.1f} CPU minutes")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
