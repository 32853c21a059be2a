#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the cover groups of the testbench over a test list, in Verilator."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

from run_tests import read_names, read_seconds, read_tests, run_child, source_size

COMPILE_PREFIXES = ("+define+", "+incdir+", "-G")
TOP_FOLDER = "dv/tests/"
# CPU seconds per seed in the simulator. Above about 5 s an unoptimized run costs more than its
# faster compile saves: obs_sched_n64 takes 26.8 s there, and in Verilator 967 s unoptimized
# against 160 s at -O1.
SHORT_RUN = 5
FINISH_LINE = re.compile(r"^- .*: Verilog \$finish$")

# the requirements' corner cases, each a bin that must be hit over the whole test list
REQUIRED_BINS = [("corner_cg", "corner_cp", name) for name in (
    "commit_in_strobe", "disable_mid_capture", "uplink_mid_capture", "rollback_while_building",
    "rank_no_update", "low_drive_no_update")] + [
    ("temp_corner_cg", "temp_corner_cp", name) for name in (
        "step_absolute", "step_delta", "hold_rollback", "hold_bound", "rollback_step_waiting",
        "rollback_step_started", "init_or_image_step_waiting", "init_or_image_step_started",
        "load_while_due", "table_load_step", "save_step_started", "strobe_step_waiting",
        "strobe_step_started", "commit_step_waiting", "commit_step_started", "reading_at_step_start",
        "clear_in_point_write")] + [
    ("shape_corner_cg", "shape_corner_cp", name) for name in (
        "commit_in_strobe", "commit_during_synthesis", "write_while_pending", "restart")]


def fill(template, **values):
    words = []
    for word in shlex.split(template):
        if word.startswith("{") and word.endswith("}") and isinstance(values.get(word[1:-1]), list):
            words += values[word[1:-1]]
        else:
            words.append(word.format(**values))
    return words


def function_lines(path, name):
    text = pathlib.Path(path).read_text().splitlines()
    for first, line in enumerate(text, 1):
        if re.match(rf"\s*function\b.*\b{name}\s*;", line):
            for last in range(first, len(text) + 1):
                if re.match(r"\s*endfunction\b", text[last - 1]):
                    return first, last
    return None


def read_exclusions(path, tests):
    lines, arguments, skipped = [], {}, {}
    test_args = {test["name"]: test["args"] for test in tests}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        words = text.split("#", 1)[0].split(None, 3)
        if not words:
            continue
        if words and words[0] == "test":
            words = text.split("#", 1)[0].split(None, 2)
            if len(words) < 3 or words[1] not in test_args:
                sys.exit(f"{path}:{number}: expected 'test NAME REASON' with a test of the list")
            skipped[words[1]] = words[2]
            continue
        if len(words) < 4 or words[0] not in ("lines", "function", "argument"):
            sys.exit(f"{path}:{number}: expected 'lines FILE FIRST[-LAST] REASON', "
                     f"'function FILE NAME REASON', 'argument TEST ARGUMENT REASON' "
                     f"or 'test NAME REASON'")
        if words[0] in ("lines", "function") and not pathlib.Path(words[1]).is_file():
            sys.exit(f"{path}:{number}: no file {words[1]}")
        if words[0] == "lines":
            first, _, last = words[2].partition("-")
            lines.append((words[1], int(first), int(last or first)))
        elif words[0] == "function":
            span = function_lines(words[1], words[2])
            if span is None:
                sys.exit(f"{path}:{number}: no function {words[2]} in {words[1]}")
            lines.append((words[1],) + span)
        elif words[2] in test_args.get(words[1], []):
            arguments[(words[1], words[2])] = words[3]
        else:
            sys.exit(f"{path}:{number}: no test {words[1]} with argument {words[2]} in the test list")
    return lines, arguments, skipped


def plan(tests, arguments, last):
    builds = {}
    for test in tests:
        compile_args, test["run_args"], test["notes"], test["post"] = [], [], [], []
        for arg in test["args"]:
            if (test["name"], arg) in arguments:
                test["notes"].append(f"{arg}: left out, {arguments[(test['name'], arg)]}")
            elif arg.startswith(COMPILE_PREFIXES):
                compile_args.append(arg)
            elif arg.startswith("+"):
                test["run_args"].append(arg)
            elif arg.startswith("post="):
                test["post"].append(arg[5:])
            elif arg.startswith("random-start="):
                test["random_start"] = True
                test["notes"].append(f"{arg}: every variable of the build starts at random, "
                                     f"not only those of {arg[13:]}")
            else:
                test["notes"].append(f"{arg}: left out, an option of the simulator alone")
        key = (pathlib.Path(test["filelist"]).read_text(), test["top"], tuple(compile_args))
        build = builds.setdefault(key, {"name": test["name"], "filelist": test["filelist"],
                                        "top": test["top"], "args": compile_args, "tests": []})
        build["tests"].append(test)

    # The build that the most time waits on starts first and takes every core. That is the
    # last run's seconds of the build and its runs, or else its sources times its tests.
    def estimate(build):
        if build["name"] in last:
            return last[build["name"]]
        return source_size(build["filelist"], set()) * len(build["tests"])
    return sorted(builds.values(), key=estimate, reverse=True)


def short_runs(build, hint):
    """Whether every run of a build took under SHORT_RUN CPU seconds in the simulator, so that
    its compile is most of its time. A test with no hint counts as long."""
    if build["filelist"].startswith(TOP_FOLDER):
        return False
    seconds = [hint.get((test["name"], test["seeds"][0])) for test in build["tests"]]
    return all(value is not None and value < SHORT_RUN for value in seconds)


def build_one(build, template, out, jobs, timeout):
    build["dir"] = out / "builds" / build["name"]
    log = out / "builds" / f"{build['name']}.log"
    command = fill(template, dir=str(build["dir"]), top=build["top"], jobs=str(jobs),
                   args=["-f", build["filelist"]] + build["args"])
    code, output, cpu = run_child(command, timeout)
    failure = None if code == 0 else f"timeout after {timeout} s" if code is None else f"exit code {code}"
    log.write_text(shlex.join(command) + "\n" + output)
    if failure:
        errors = [line for line in output.splitlines() if line.startswith(("%Error", "%Warning"))]
        failure = "\n".join([f"{failure}, see {log}"] + errors[:5])
    return failure, cpu


def run_one(test, build, templates, out, timeout):
    run_dir = (out / "runs" / test["name"]).resolve()
    run_dir.mkdir(parents=True, exist_ok=True)
    test["data"] = run_dir / "coverage.dat"
    test["data"].unlink(missing_ok=True)
    command = fill(templates.run, dir=str(build["dir"]), seed=test["seeds"][0], data=str(test["data"]))
    if test.get("random_start"):
        command += shlex.split(templates.random_start)
    command += test["run_args"] + [f"+outdir={run_dir}"]
    log = out / "runs" / f"{test['name']}.log"
    with log.open("w") as handle:
        handle.write(shlex.join(command) + "\n")
        handle.flush()
        code, _, cpu = run_child(command, timeout, stdout=handle)
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()[1:]]
    lines = [line for line in lines if line and not FINISH_LINE.match(line)]
    if code is None:
        failure = f"timeout after {timeout} s"
    elif code != 0:
        failure = f"exit code {code}"
    elif not lines or lines[-1] != "PASS":
        failure = "last line is not PASS"
    elif not test["data"].exists():
        failure = "no coverage data written"
    else:
        failure = None
    for script in test["post"] if failure is None else []:
        check_code, check_output, check_cpu = run_child([sys.executable, script, str(run_dir)], timeout)
        cpu += check_cpu
        with log.open("a") as handle:
            handle.write(f"== {script}\n{check_output}")
        check_lines = [line.strip() for line in check_output.splitlines() if line.strip()]
        # The targets are judged by make test in the simulator. This simulator draws other random
        # stimulus, so a missed target here is reported, and the coverage data still counts.
        if check_code != 0 or not check_lines or check_lines[-1] != "PASS":
            print(f"note {test['name']}: {script} did not pass on this simulator's stimulus, "
                  f"see {log}", flush=True)
    if failure:
        failure += f", see {log}"
    return failure, cpu


def read_points(path):
    points = collections.defaultdict(int)
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        lines = []
        for part in fields.get("S", fields["l"]).split(","):
            first, _, last = part.partition("-")
            lines += range(int(first), int(last or first) + 1)

        # line and branch points are merged over instances, cover points are kept per instance
        instance = "" if fields["t"] in ("line", "branch") else fields.get("h", "")
        key = (fields["f"], fields["t"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
               tuple(lines), instance)
        points[key] += int(match.group(2))
    return points


def read_groups(path):
    """Bin counts of the covergroups, keyed by group, point and bin, summed over instances."""
    bins = collections.defaultdict(int)
    sources = {}
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") != "covergroup":
            continue
        group = fields.get("page", "").partition("v_covergroup/")[2]
        name, hierarchy = fields.get("bin", ""), fields.get("h", "")
        if not group or not name or not hierarchy.startswith(group + ".") \
                or not hierarchy.endswith("." + name):
            sys.exit(f"{path}: unparsed covergroup point: {match.group(1)!r}")
        point = hierarchy[len(group) + 1:-len(name) - 1]
        bins[(group, point, name)] += int(match.group(2))
        sources.setdefault(group, fields.get("f", "?"))
    return bins, sources


def natural(text):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", text)]


def group_report(bins, sources, ran_all):
    points = collections.defaultdict(list)
    for (group, point, name), count in bins.items():
        points[(group, point)].append((name, count))
    full = ["", "cover groups: bins hit of bins, and hits per bin over every passing run"]
    shown = full[:]
    for (group, point), entries in sorted(points.items()):
        entries.sort(key=lambda entry: natural(entry[0]))
        hit = sum(count > 0 for _, count in entries)
        title = f"{group + '.' + point:<36} {hit:5d} of {len(entries):<5d} {sources[group]}"
        listing = [f"    {name:<40} {count:>10}" for name, count in entries]
        full += [title] + listing
        shown.append(title)
        if any(group == required[0] and point == required[1] for required in REQUIRED_BINS):
            shown += listing

    failures = []
    if not bins:
        failures.append("no covergroup data in the merged coverage")
    for group, point, name in REQUIRED_BINS:
        if (group, point, name) not in bins:
            failures.append(f"corner case {group}.{point}.{name}: no such bin in the coverage data")
        elif bins[(group, point, name)] == 0:
            failures.append(f"corner case {group}.{point}.{name}: not hit"
                            + ("" if ran_all else " in the tests run, a part of the test list"))
    return full, shown, failures


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and spans[-1][1] == number - 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(first) if first == last else f"{first}-{last}" for first, last in spans)


def percent(hit, total):
    return f"{hit:6d}/{total:<6d} {100.0 * hit / total if total else 100.0:6.1f} %"


def report(points, groups, excluded_lines, read_files, minimum, ran_all, out):
    def excluded(file, line):
        return any(file == name and first <= line <= last for name, first, last in excluded_lines)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = collections.defaultdict(lambda: [0, 0, 0, []])
    for (file, kind, line, column, comment, spans, instance), count in points.items():
        if kind not in ("line", "branch", "toggle", "expr", "covergroup"):
            cover = covers[(file, line, comment)]
            cover[0] += count
            cover[1] += count > 0
            cover[2] += 1
            if count == 0:
                cover[3].append(instance.rsplit(".", 2)[0])
        if not file.startswith("rtl/") or file.startswith("rtl/sim/") or not file.endswith(".v"):
            continue
        if kind == "branch" and not excluded(file, line):
            arm = (line, column, comment)
            branches[file][arm] = branches[file].get(arm, 0) + count
        if kind in ("line", "branch"):
            for number in spans:
                if not excluded(file, number):
                    lines[file][number] = lines[file].get(number, 0) + count

    rtl = sorted(str(path) for path in pathlib.Path("rtl").rglob("*.v")
                 if not str(path).startswith("rtl/sim/"))
    unread = [file for file in rtl if file not in read_files]
    no_points = [file for file in rtl if file in read_files and file not in lines]

    # per unit folder
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for file in lines:
        unit = units[file.split("/")[1]]
        unit[0] += sum(count > 0 for count in lines[file].values())
        unit[1] += len(lines[file])
        unit[2] += sum(count > 0 for count in branches[file].values())
        unit[3] += len(branches[file])
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]
    summary = [f"{'unit':<8} {'lines':>22}   {'branches':>22}"]
    for name, unit in sorted(units.items()) + [("total", total)]:
        summary.append(f"{name:<8} {percent(unit[0], unit[1])}   {percent(unit[2], unit[3])}")

    # per file, the lower of line and branch coverage first
    def ratios(file):
        line_ratio = sum(count > 0 for count in lines[file].values()) / len(lines[file])
        if not branches[file]:
            return line_ratio
        return min(line_ratio, sum(count > 0 for count in branches[file].values()) / len(branches[file]))

    blocks = []
    for file in sorted(lines, key=ratios):
        line_hit = sum(count > 0 for count in lines[file].values())
        branch_hit = sum(count > 0 for count in branches[file].values())
        block = [f"{file:<34} lines {percent(line_hit, len(lines[file]))}"
                 f"   branches {percent(branch_hit, len(branches[file]))}"]
        missed = [number for number, count in lines[file].items() if count == 0]
        if missed:
            block.append(f"    lines not reached: {ranges(missed)}")
        arms = [f"{line}:{comment}" for (line, _, comment), count in sorted(branches[file].items())
                if count == 0]
        if arms:
            block.append(f"    branches not taken: {' '.join(arms)}")
        blocks.append("\n".join(block))
    if no_points:
        blocks.append("no coverage points (continuous assignments only, or never instantiated): "
                      + ", ".join(no_points))
    if unread:
        blocks.append("read by no test: " + ", ".join(unread))

    # cover properties of the checkers
    covers_text = ["", "cover properties: hits, and instances hit of instances"]
    for (file, line, comment), (count, hit, instances, missed) in sorted(covers.items()):
        covers_text.append(f"{file}:{line:<5} {comment:<28} {count:>10} {hit:>4} of {instances}")
        covers_text += [f"    not hit in {name}" for name in sorted(missed)]
    groups_full, groups_shown, failures = group_report(*groups, ran_all)

    if unread:
        failures.append(f"{len(unread)} RTL files are read by no test, listed in the report")
    for name, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if count == 0 or 100.0 * hit / count < minimum:
            failures.append(f"{name} coverage below {minimum} %")
    full = summary + ["", "files, least covered first"] + blocks + covers_text + groups_full
    (out / "report.txt").write_text("\n".join(full) + "\n")
    shown = (summary + ["", f"least covered files, all {len(lines)} in the report"] + blocks[:10]
             + covers_text + groups_shown)
    return shown, failures


def read_files(build_dir):
    files = set()
    for path in build_dir.glob("*__verFiles.dat"):
        files.update(re.findall(r'^S .*"([^"]+)"$', path.read_text(errors="replace"), re.MULTILINE))
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--known-failing", type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--min", type=float, default=90.0, help="line and branch coverage in percent")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build and per run")
    parser.add_argument("--only", help="comma-separated test names")
    parser.add_argument("--hint", type=pathlib.Path,
                        help="seconds per seed of make test, which pick the builds of short runs")
    for name in ("build", "unit-build", "run", "random-start", "merge", "annotate"):
        parser.add_argument(f"--{name}", required=True, help="command line from tools/flow.mk")
    args = parser.parse_args()
    started = time.monotonic()

    tests = read_tests(args.list)
    known = read_names(args.known_failing)
    excluded_lines, arguments, skipped = read_exclusions(args.exclusions, tests)
    for name, reason in skipped.items():
        print(f"note {name}: left out of the coverage run, {reason}")
    tests = [test for test in tests if test["name"] not in skipped]
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"not in {args.list}: {', '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in wanted]
    failures = [f"{test['name']}: no file list {test['filelist']}" for test in tests
                if not pathlib.Path(test["filelist"]).exists()]
    failures += [f"{test['name']}: no seed" for test in tests if not test["seeds"]]
    tests = [test for test in tests if pathlib.Path(test["filelist"]).exists() and test["seeds"]]
    times_path = args.out / "seconds.txt"
    last = {}
    if times_path.exists():
        last = {name: float(seconds) for name, seconds in
                (line.split() for line in times_path.read_text().splitlines())}
    builds = plan(tests, arguments, last)
    hint = read_seconds(args.hint) if args.hint and args.hint.exists() else {}
    for test in tests:
        for note in test["notes"]:
            print(f"note {test['name']}: {note}")
    (args.out / "builds").mkdir(parents=True, exist_ok=True)
    (args.out / "runs").mkdir(parents=True, exist_ok=True)

    # One build at a time on up to four cores, beside the pools of make test, because each
    # compile of a top-level build holds over a gigabyte. Runs start as soon as their build ends.
    build_jobs = 1
    build_threads = min(args.jobs, 4)
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=build_jobs) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as run_pool:
        pending = {build_pool.submit(build_one, build,
                                     args.unit_build if short_runs(build, hint) else args.build,
                                     args.out, build_threads, args.timeout): build
                   for build in builds}
        for future in concurrent.futures.as_completed(pending):
            build = pending[future]
            failure, seconds = future.result()
            build["seconds"] = seconds
            names = ", ".join(test["name"] for test in build["tests"])
            print(f"{'build' if failure is None else 'BUILD FAIL':<10} {build['name']:<24} {seconds:6.0f} s CPU  "
                  + (failure.replace("\n", "\n    ") if failure else names), flush=True)
            if failure:
                failures += [f"{test['name']}: build failed" for test in build["tests"]]
                continue
            for test in build["tests"]:
                runs[run_pool.submit(run_one, test, build, args, args.out, args.timeout)] = test
        for future in concurrent.futures.as_completed(runs):
            test = runs[future]
            failure, seconds = future.result()
            test["passed"] = failure is None
            test["seconds"] = seconds
            status = "run" if failure is None else "RUN FAIL" if test["name"] not in known else "known fail"
            print(f"{status:<10} {test['name']:<24} {seconds:6.0f} s CPU" + (f"  {failure}" if failure else ""),
                  flush=True)
            if failure and test["name"] not in known:
                failures.append(f"{test['name']}: run failed")

    for build in builds:
        if "seconds" in build:
            last[build["name"]] = build["seconds"] + sum(test.get("seconds", 0.0)
                                                         for test in build["tests"])
    times_path.write_text("".join(f"{name} {seconds:.0f}\n" for name, seconds in sorted(last.items())))
    (args.out / "items.txt").write_text(
        "".join(f"build {build['name']} {build['seconds']:.0f}\n" for build in builds if "seconds" in build)
        + "".join(f"run {test['name']} {test['seconds']:.0f}\n" for test in runs.values()))

    # a failed run's data is left out, whether or not the failure is known
    data = [str(test["data"]) for test in runs.values() if test["passed"]]
    merged = args.out / "merged.dat"
    if data:
        subprocess.run(fill(args.merge, out=str(merged), inputs=data), check=True)
        subprocess.run(fill(args.annotate, dir=str(args.out / "annotated"), data=str(merged)),
                       stdout=subprocess.DEVNULL, check=True)
        sources = set().union(*(read_files(build["dir"]) for build in builds if "dir" in build))
        text, report_failures = report(read_points(merged), read_groups(merged), excluded_lines, sources,
                                       args.min, not args.only, args.out)
        print("\n".join(text))
        failures += report_failures
    else:
        failures.append("no coverage data")

    cpu = sum(build.get("seconds", 0.0) for build in builds) \
        + sum(test.get("seconds", 0.0) for test in runs.values())
    print(f"\n{len(runs)} runs in {len(builds)} builds, {time.monotonic() - started:.0f} s, "
          f"{cpu / 60:.1f} CPU minutes, report in "
          f"{args.out / 'report.txt'}, annotated sources in {args.out / 'annotated'}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
