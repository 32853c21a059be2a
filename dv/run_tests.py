#!/usr/bin/env python3
"""Run the tests of a test list in parallel, one line of result per test."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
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


def run_test(test, sim, out_dir, timeout):
    log_path = out_dir / f"{test['name']}.log"
    started = time.monotonic()
    failure = None
    with log_path.open("w") as log:
        if not pathlib.Path(test["filelist"]).exists():
            failure = f"no file list {test['filelist']}"
        if not test["seeds"]:
            failure = "no seed"
        for seed in test["seeds"] if failure is None else []:
            run_dir = (out_dir / test["name"] / f"seed{seed}").resolve()
            run_dir.mkdir(parents=True, exist_ok=True)
            post = [arg[5:] for arg in test["args"] if arg.startswith("post=")]
            sim_args = [arg for arg in test["args"] if not arg.startswith("post=")]
            command = [sim, test["filelist"], test["top"], seed] + sim_args + [f"+outdir={run_dir}"]
            log.write(f"== seed {seed}: {shlex.join(command)}\n")
            log.flush()
            try:
                result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                        text=True, errors="replace", timeout=timeout,
                                        env=dict(os.environ, TMPDIR=str(run_dir)))
                output, code = result.stdout, result.returncode
            except subprocess.TimeoutExpired as expired:
                output = expired.stdout or ""
                if isinstance(output, bytes):
                    output = output.decode(errors="replace")
                code = None
            log.write(output)
            lines = [line.strip() for line in output.splitlines() if line.strip()]
            if code is None:
                failure = f"seed {seed}: timeout after {timeout} s"
            elif code != 0:
                failure = f"seed {seed}: exit code {code}"
            elif not lines or lines[-1] != "PASS":
                failure = f"seed {seed}: last line is not PASS"
            for script in post if failure is None else []:
                check = subprocess.run([sys.executable, script, str(run_dir)], stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True, errors="replace",
                                       timeout=timeout)
                log.write(f"== post {script}\n{check.stdout}")
                check_lines = [line.strip() for line in check.stdout.splitlines() if line.strip()]
                if check.returncode != 0 or not check_lines or check_lines[-1] != "PASS":
                    failure = f"seed {seed}: {script} did not pass"
            if failure:
                break
        log.write(f"== {'FAIL ' + failure if failure else 'PASS'}\n")
    return failure, time.monotonic() - started, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", type=pathlib.Path, required=True)
    parser.add_argument("--known-failing", type=pathlib.Path)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--sim", required=True, help="command taking FILELIST TOP SEED [ARGS...]")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per seed")
    parser.add_argument("--only", help="comma-separated test names")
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

    passed = failed = known_passed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_test, test, args.sim, args.out, args.timeout): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            failure, seconds, log_path = future.result()
            is_known = test["name"] in known
            if failure is None:
                status = "PASS (known failing)" if is_known else "PASS"
            else:
                status = "FAIL (known failing)" if is_known else "FAIL"
            detail = f"  {failure}, see {log_path}" if failure else ""
            print(f"{status:<21} {test['name']:<32} {seconds:7.1f} s{detail}", flush=True)
            if is_known:
                known_passed += failure is None
                known_failed += failure is not None
            else:
                passed += failure is None
                failed += failure is not None

    print(f"known failing tests: {known_passed + known_failed} run, {known_failed} still failing, "
          f"{known_passed} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
