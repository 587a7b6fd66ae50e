#!/usr/bin/env python3
"""Measure line and branch coverage of the RTL by running the CI tests in Verilator."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import FAIL_MARKER, PASS_MARKER, read_registry, run_step  # noqa: E402

RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
POINT_TYPES = ("line", "branch")


OUTPUT_LOCK = threading.Lock()


def progress(message):
    with OUTPUT_LOCK:
        sys.stdout.write(f"coverage: {message}\n")
        sys.stdout.flush()


# -------------------------------------------------------------------------
# Models and runs

def model_dir(build, bench, lanes):
    return os.path.join(build, "model", f"{bench}_{lanes}")


def write_config(build):
    """Count points in the RTL only. The testbenches are left out to keep the models small."""
    path = os.path.join(build, "testbench_off.vlt")
    with open(path, "w") as config:
        config.write("`verilator_config\n")
        config.write('coverage_off -file "dv/*"\n')
    return path


def build_model(bench, lanes, build, timeout, c_flags, config):
    out_dir = model_dir(build, bench, lanes)
    os.makedirs(out_dir, exist_ok=True)
    bench_dir = os.path.join("dv", bench)
    binary = os.path.join(out_dir, "Vtb")
    if os.path.exists(binary):
        os.remove(binary)

    # Keep the C sources absolute, because make runs in the model folder
    c_files = [os.path.abspath(path) for path in sorted(glob.glob(os.path.join(bench_dir, "*.c")))]
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
               "--timescale", "1ps/1ps", "-Wno-fatal", "-Wno-TIMESCALEMOD", "-Wno-lint", "-Wno-style",
               config, "-f", os.path.join(bench_dir, "tb.f"), *c_files,
               "--top-module", f"oph_tb_{bench}", f"-GNUM_LANES={lanes}",
               "-CFLAGS", c_flags, "--build-jobs", "1",
               "-Mdir", out_dir, "-o", "Vtb"]
    start = time.monotonic()
    failure = run_step(command, os.path.join(out_dir, "build.log"), timeout)
    if not failure and not os.path.isfile(binary):
        failure = "no model binary"
    return failure, time.monotonic() - start


def run_test(test, seed, build, timeout):
    bench = test["bench"]
    bench_dir = os.path.join("dv", bench)
    out_dir = os.path.join(build, "run", bench, f"{test['name']}_{seed}")
    os.makedirs(out_dir, exist_ok=True)
    data_file = os.path.join(out_dir, "coverage.dat")
    if os.path.exists(data_file):
        os.remove(data_file)

    # Generate the same inputs as the simulator runner
    generator = os.path.join(bench_dir, "gen.py")
    if os.path.isfile(generator):
        command = [sys.executable, generator, "--test", test["name"], "--seed", str(seed),
                   "--lanes", test["lanes"], "--out", out_dir]
        failure = run_step(command, os.path.join(out_dir, "gen.log"), timeout)
        if failure:
            return f"generator {failure}, see {out_dir}/gen.log"

    # Run the model with the runner's plusargs
    sim_log = os.path.join(out_dir, "sim.log")
    binary = os.path.join(model_dir(build, bench, test["lanes"]), "Vtb")
    command = [binary, f"+TEST={test['name']}", f"+SEED={seed}", f"+DIR={out_dir}",
               f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data_file}"]
    failure = run_step(command, sim_log, timeout)
    if failure:
        return f"model {failure}, see {sim_log}"

    # Look for the verdict of the bench
    with open(sim_log, errors="replace") as log:
        lines = [line.strip() for line in log]
    if any(FAIL_MARKER in line for line in lines):
        return f"'{FAIL_MARKER}' in {sim_log}"
    if not any(PASS_MARKER in line for line in lines):
        return f"no '{PASS_MARKER}' in {sim_log}"
    if not os.path.isfile(data_file):
        return f"no coverage data in {out_dir}"
    return None


# -------------------------------------------------------------------------
# Coverage data

def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def parse_span(text, line):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_points(path):
    """Sum the merged points of the RTL over instances and models, by file, line and kind."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as data:
        for text in data:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = parse_key(match.group(1))
            kind = fields.get("t")
            name = fields.get("f", "")
            if kind not in POINT_TYPES or not RTL_FILE.match(name):
                continue
            line = int(fields["l"])
            key = (name, line, kind, fields.get("o", ""))
            point = points.setdefault(key, {"count": 0, "span": set()})
            point["count"] += int(match.group(2))
            point["span"] |= parse_span(fields.get("S", ""), line)
    return points


def read_waivers(path):
    waivers = []
    if not path:
        return waivers
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 4 or not all(fields):
                sys.exit(f"{path}:{number}: expected 'file | line text | points | reason'")
            waivers.append({"where": f"{path}:{number}", "file": fields[0], "text": fields[1],
                            "points": fields[2].split(","), "reason": fields[3], "lines": []})
    return waivers


def waived_ranges(path, text):
    """Lines that a waiver names: every line holding the text, or 'FIRST ... LAST' spans."""
    with open(path, errors="replace") as source:
        lines = source.read().splitlines()
    first, _, last = text.partition(" ... ")
    ranges = []
    for number, line in enumerate(lines, 1):
        if first not in line:
            continue
        end = number
        if last:
            end = next((other for other in range(number, len(lines) + 1) if last in lines[other - 1]), 0)
            if not end:
                continue
        ranges.append((number, end))
    return ranges


def apply_waivers(points, waivers):
    """Mark waived points. Return the problems: a waiver must name source lines and points."""
    problems = []
    for waiver in waivers:
        if not os.path.isfile(waiver["file"]):
            problems.append(f"{waiver['where']}: no file {waiver['file']}")
            continue
        ranges = waived_ranges(waiver["file"], waiver["text"])
        if not ranges:
            problems.append(f"{waiver['where']}: '{waiver['text']}' is not in {waiver['file']}")
            continue
        waiver["lines"] = [f"{first}-{last}" if last > first else str(first) for first, last in ranges]
        hits = 0
        for (name, line, kind, comment), point in points.items():
            if name != waiver["file"] or not any(first <= line <= last for first, last in ranges):
                continue
            if "all" in waiver["points"] or comment in waiver["points"]:
                point["waiver"] = waiver
                hits += 1
        if not hits:
            problems.append(f"{waiver['where']}: no coverage point of kind {','.join(waiver['points'])} "
                            f"on {waiver['file']}:{','.join(waiver['lines'])}")
    return problems


def summarize(points):
    """Count lines and branches per file, leaving out waived points."""
    files = {}
    for (name, line, kind, comment), point in points.items():
        if point.get("waiver"):
            continue
        entry = files.setdefault(name, {"lines": {}, "branches": {}})
        for number in point["span"]:
            entry["lines"][number] = max(entry["lines"].get(number, 0), point["count"])
        if kind == "branch":
            entry["branches"][(line, comment)] = point["count"]
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_report(files, points, waivers, path, target):
    rows = []
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        entry = files[name]
        line_hit = sum(1 for count in entry["lines"].values() if count)
        branch_hit = sum(1 for count in entry["branches"].values() if count)
        figures = [line_hit, len(entry["lines"]), branch_hit, len(entry["branches"])]
        totals = [total + figure for total, figure in zip(totals, figures)]
        rows.append((name, figures))
    rows.append(("total", totals))

    with open(path, "w") as report:
        report.write(f"{'file':<24} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}\n")
        for name, (line_hit, line_total, branch_hit, branch_total) in rows:
            report.write(f"{name:<24} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>7.1f} "
                         f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>8.1f}\n")
        report.write(f"\ntarget {target:.0f}% of lines and of branches\n")
        report.write("\nwaived points\n")
        for waiver in waivers:
            count = sum(1 for point in points.values() if point.get("waiver") is waiver)
            where = f"{waiver['file']}:{','.join(waiver['lines']) or '?'}"
            report.write(f"  {where} ({','.join(waiver['points'])}, {count} points): {waiver['reason']}\n")
    return totals


def write_missed(files, path):
    sources = {}
    with open(path, "w") as missed:
        for name in sorted(files):
            if name not in sources:
                with open(name, errors="replace") as source:
                    sources[name] = [text.rstrip() for text in source]
            text = sources[name]
            entry = files[name]
            for number in sorted(entry["lines"]):
                if not entry["lines"][number]:
                    missed.write(f"{name}:{number}: line: {text[number - 1].strip()}\n")
            for (number, comment) in sorted(entry["branches"]):
                if not entry["branches"][(number, comment)]:
                    missed.write(f"{name}:{number}: branch {comment}: {text[number - 1].strip()}\n")


# -------------------------------------------------------------------------

def run_parallel(jobs, work, items, label):
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(work, item): item for item in items}
        for future in concurrent.futures.as_completed(futures):
            name = label(futures[future])
            failure, seconds = future.result()
            if failure:
                failures.append(name)
                progress(f"FAIL  {name} ({seconds:.0f} s): {failure}")
            else:
                progress(f"PASS  {name} ({seconds:.0f} s)")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--jobs", type=int, default=3, help="builds or runs at a time")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each build or run")
    parser.add_argument("--c-flags", default="-O0", help="C++ flags of the models, for a short compile")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="merge and report the last runs again")
    args = parser.parse_args()

    tests = [test for test in read_registry(args.list) if test["ci"]]
    if not tests:
        sys.exit(f"FAIL  no test in {args.list} is marked for CI")
    # Interleave the benches, top-level first, so that the bench locks rarely hold a worker
    pairs = sorted({(test["bench"], test["lanes"]) for test in tests},
                   key=lambda pair: (pair[0] != "top", int(pair[1])))
    models = sorted(pairs, key=lambda pair: [other for other in pairs if other[0] == pair[0]].index(pair))
    tests = sorted(tests, key=lambda test: test["bench"] != "top")
    os.makedirs(args.build, exist_ok=True)
    failures = []

    if not args.report_only:
        # Build one model for each bench and lane count
        # Build one bench at a time, because a top-level model takes about 14 GB to convert
        config = write_config(args.build)
        locks = {bench: threading.Lock() for bench, _ in models}

        def locked_build(model):
            with locks[model[0]]:
                progress(f"build {model[0]} lanes={model[1]}")
                return build_model(model[0], model[1], args.build, args.timeout, args.c_flags, config)

        progress(f"building {len(models)} models, {args.jobs} at a time")
        failures += run_parallel(args.jobs, locked_build, models,
                                 lambda model: f"build {model[0]} lanes={model[1]}")

        # Run every CI test in its model
        built = [test for test in tests
                 if os.path.isfile(os.path.join(model_dir(args.build, test["bench"], test["lanes"]), "Vtb"))]
        progress(f"running {len(built)} tests, {args.jobs} at a time")

        def timed_run(test):
            start = time.monotonic()
            return run_test(test, args.seed, args.build, args.timeout), time.monotonic() - start

        failures += run_parallel(
            args.jobs, timed_run, built,
            lambda test: f"{test['bench']}/{test['name']} lanes={test['lanes']} seed={args.seed}")
        failures += [f"{test['bench']}/{test['name']}: model not built" for test in tests if test not in built]

    # Merge the data of every run
    data_files = sorted(glob.glob(os.path.join(args.build, "run", "*", f"*_{args.seed}", "coverage.dat")))
    wanted = {os.path.join(args.build, "run", test["bench"], f"{test['name']}_{args.seed}", "coverage.dat")
              for test in tests}
    data_files = [path for path in data_files if path in wanted]
    if args.report_only:
        failures += [f"no coverage data at {path}" for path in sorted(wanted - set(data_files))]
    if not data_files:
        progress("FAIL  no coverage data to merge")
        return 1
    merged = os.path.join(args.build, "coverage.dat")
    progress(f"merging {len(data_files)} data files into {merged}")
    for command in (["verilator_coverage", "--write", merged, *data_files],
                    ["verilator_coverage", "--write-info", os.path.join(args.build, "coverage.info"), merged],
                    ["verilator_coverage", "--annotate", os.path.join(args.build, "annotate"),
                     "--annotate-min", "1", merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode:
            progress(f"FAIL  {' '.join(command[:2])}: exit code {result.returncode}\n{result.stderr}")
            return 1

    # Count lines and branches of rtl/*.sv after the waivers
    points = read_points(merged)
    waivers = read_waivers(args.waivers if os.path.isfile(args.waivers) else "")
    problems = apply_waivers(points, waivers)
    for problem in problems:
        progress(f"FAIL  waiver {problem}")
    files = summarize(points)
    report_path = os.path.join(args.build, "summary.txt")
    line_hit, line_total, branch_hit, branch_total = write_report(files, points, waivers, report_path,
                                                                  args.target)
    write_missed(files, os.path.join(args.build, "missed.txt"))
    with open(report_path) as report:
        sys.stdout.write(report.read())

    # Judge against the target
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    progress(f"lines {line_percent:.1f}%, branches {branch_percent:.1f}%, target {args.target:.0f}%; "
             f"missed points in {args.build}/missed.txt")
    below = [name for name, figure in (("lines", line_percent), ("branches", branch_percent))
             if figure < args.target]
    if below:
        progress(f"FAIL  {' and '.join(below)} below {args.target:.0f}%")
    if failures:
        progress(f"FAIL  {len(failures)} builds or tests failed:")
        for name in failures:
            progress(f"  failed: {name}")
    if problems:
        progress(f"FAIL  {len(problems)} waivers do not match the source")
    return 1 if below or failures or problems else 0


if __name__ == "__main__":
    sys.exit(main())
