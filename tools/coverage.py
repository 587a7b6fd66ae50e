#!/usr/bin/env python3
"""Measure line, branch and cover point coverage of the RTL by running the CI tests in Verilator."""

import argparse
import concurrent.futures
import glob
import heapq
import os
import re
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import FAIL_MARKER, PASS_MARKER, read_registry, read_times  # noqa: E402

RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
COVER_DIR = "dv/cover"
POINT_TYPES = ("line", "branch")
COVER_LABEL = re.compile(r"\b(c_\w+)\s*:\s*cover\s+property\b")
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")

OUTPUT_LOCK = threading.Lock()
RUNNING = set()


def progress(message):
    with OUTPUT_LOCK:
        sys.stdout.write(f"coverage: {message}\n")
        sys.stdout.flush()


# -------------------------------------------------------------------------
# Plan

def parse_lanes(items):
    """Map each bench to the lane counts of its coverage models, from BENCH:L1,L2 items."""
    plan = {}
    for item in items:
        bench, _, counts = item.partition(":")
        if not bench or not counts or not all(count.isdigit() for count in counts.split(",")):
            sys.exit(f"FAIL  --lanes {item}: expected BENCH:L1,L2")
        plan[bench] = [count for count in counts.split(",")]
    return plan


def plan_runs(tests, lanes_plan):
    """Give every test the lane count it runs at. A bench in the plan runs each test at its
    registered count when that count has a model, and at the bench's first count otherwise."""
    runs = []
    for test in tests:
        counts = lanes_plan.get(test["bench"])
        lanes = test["lanes"] if not counts or test["lanes"] in counts else counts[0]
        runs.append(dict(test, lanes=lanes, registered=test["lanes"]))
    return runs


def write_times(path, times):
    with open(path, "w") as listing:
        for name in sorted(times):
            listing.write(f"{name} {times[name]:.1f}\n")


# -------------------------------------------------------------------------
# Models and runs

def run_step(command, log_path, timeout):
    """Run one command into its log. The command gets a process group of its own, so that a
    time-out also stops the compiler jobs that a model build has started."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            log.write(f"\n{error}\n")
            return str(error)
        RUNNING.add(process)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\ntime-out after {timeout} s\n")
            return "time-out"
        finally:
            RUNNING.discard(process)
    return None if returncode == 0 else f"exit code {returncode}"


def stop(number, frame):
    """Stop every build and run in its own process group, which a signal to this one misses."""
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    progress(f"FAIL  stopped by signal {number}")
    os._exit(1)


def model_dir(build, bench, lanes):
    return os.path.join(build, "model", f"{bench}_{lanes}")


def run_dir(build, run, seed):
    return os.path.join(build, "run", run["bench"], f"{run['name']}_{seed}")


def write_config(build):
    """Count lines and branches in the RTL only. Cover points are counted everywhere."""
    path = os.path.join(build, "testbench_off.vlt")
    with open(path, "w") as config:
        config.write("`verilator_config\n")
        config.write('coverage_off -file "dv/*"\n')
    return path


def cover_lists(bench):
    """Add the bench's own list of bind modules, dv/cover/BENCH.f, when its file list does not
    name it, so that a unit bench counts the cover points of the units it holds."""
    cover_list = os.path.join(COVER_DIR, f"{bench}.f")
    if not os.path.isfile(cover_list):
        return []
    with open(os.path.join("dv", bench, "tb.f")) as file_list:
        if any(line.split() == ["-f", cover_list] for line in file_list):
            return []
    return ["-f", cover_list]


def build_model(bench, lanes, build, timeout, c_flags, build_jobs, config):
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
               config, "-f", os.path.join(bench_dir, "tb.f"), *cover_lists(bench), *c_files,
               "--top-module", f"oph_tb_{bench}", f"-GNUM_LANES={lanes}",
               "-CFLAGS", c_flags, "--build-jobs", str(build_jobs),
               "-Mdir", out_dir, "-o", "Vtb"]
    failure = run_step(command, os.path.join(out_dir, "build.log"), timeout)
    if not failure and not os.path.isfile(binary):
        failure = "no model binary"
    return failure


def run_test(run, seed, build, timeout):
    bench = run["bench"]
    bench_dir = os.path.join("dv", bench)
    out_dir = run_dir(build, run, seed)
    os.makedirs(out_dir, exist_ok=True)
    data_file = os.path.join(out_dir, "coverage.dat")
    if os.path.exists(data_file):
        os.remove(data_file)

    # Generate the same inputs as the simulator runner, for the lane count of the model
    generator = os.path.join(bench_dir, "gen.py")
    if os.path.isfile(generator):
        command = [sys.executable, generator, "--test", run["name"], "--seed", str(seed),
                   "--lanes", run["lanes"], "--out", out_dir]
        failure = run_step(command, os.path.join(out_dir, "gen.log"), timeout)
        if failure:
            return f"generator {failure}, see {out_dir}/gen.log"

    # Run the model with the runner's plusargs
    sim_log = os.path.join(out_dir, "sim.log")
    binary = os.path.join(model_dir(build, bench, run["lanes"]), "Vtb")
    command = [binary, f"+TEST={run['name']}", f"+SEED={seed}", f"+DIR={out_dir}",
               f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data_file}"]

    # Start a random-start test from values drawn from the seed. The models are built with
    # Verilator's default --x-initial unique, which takes this at run time, but it draws the
    # testbench's four-state variables too, not the design's alone as the simulator does.
    if run.get("start") == "random":
        command.append("+verilator+rand+reset+2")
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


class Cores:
    """Cores of the step, handed out in the order of the tickets. A model build takes as many as
    it runs compilers, a test run one, and nothing passes an earlier ticket that waits."""

    def __init__(self, total):
        self.total = total
        self.used = 0
        self.issued = 0
        self.waiting = []
        self.condition = threading.Condition()

    def ticket(self):
        with self.condition:
            self.issued += 1
            heapq.heappush(self.waiting, self.issued)
            return self.issued

    def take(self, ticket, count):
        with self.condition:
            while self.waiting[0] != ticket or (self.used and self.used + count > self.total):
                self.condition.wait()
            heapq.heappop(self.waiting)
            self.used += count
            self.condition.notify_all()

    def give(self, count):
        with self.condition:
            self.used -= count
            self.condition.notify_all()

    def resize(self, total):
        with self.condition:
            if total != self.total:
                progress(f"cores of the step: {self.total} to {total}")
                self.total = total
                self.condition.notify_all()


def follow_cores(cores, path, stop):
    """Follow the core count that another process writes into a file, for as long as the step
    runs, so that the step takes over the cores that other steps leave."""
    while not stop.wait(5.0):
        try:
            with open(path) as count_file:
                total = int(count_file.read().split()[0])
        except (OSError, ValueError, IndexError):
            continue
        if total > 0:
            cores.resize(total)


def c_flags_of(args, bench):
    """C++ flags of a bench's model: its own from --bench-c-flags, else --c-flags."""
    for item in args.bench_c_flags:
        name, _, flags = item.partition(":")
        if name == bench:
            return flags
    return args.c_flags


def build_jobs_of(args, bench):
    count = args.top_build_jobs if bench == "top" and args.top_build_jobs else args.build_jobs
    return max(1, min(args.jobs, count))


def run_all(args, runs, models, config, times):
    """Build the models and run the tests on the step's cores. The top-level model starts first
    with the most compilers, because it is the longest build. A test starts as soon as its model
    is built, longest first by the last run's times, else by its registered lane count, so that
    the small benches run while the top-level model is still compiling."""
    failures = []
    cores = Cores(args.jobs)
    stop = threading.Event()
    if args.jobs_file:
        threading.Thread(target=follow_cores, args=(cores, args.jobs_file, stop), daemon=True).start()

    def build(model, ticket):
        bench, lanes = model
        count = build_jobs_of(args, bench)
        cores.take(ticket, count)
        try:
            progress(f"build {bench} lanes={lanes}, {count} compilers, {c_flags_of(args, bench)}")
            start = time.monotonic()
            failure = build_model(bench, lanes, args.build, args.timeout, c_flags_of(args, bench), count,
                              config)
            return failure, time.monotonic() - start
        finally:
            cores.give(count)

    def test(run, ticket):
        cores.take(ticket, 1)
        try:
            start = time.monotonic()
            failure = run_test(run, args.seed, args.build, args.timeout)
            return failure, time.monotonic() - start
        finally:
            cores.give(1)

    def test_label(run):
        moved = "" if run["lanes"] == run["registered"] else f" (registered at {run['registered']})"
        state = " start=random" if run.get("start") == "random" else ""
        return f"{run['bench']}/{run['name']} lanes={run['lanes']}{moved} seed={args.seed}{state}"

    def test_key(run):
        return f"test:{run['bench']}/{run['name']}"

    def test_order(run):
        return (-times.get(test_key(run), 0.0), -int(run["registered"]))

    # Every build and run waits for its cores in a thread of its own, in the order of its ticket
    workers = len(models) + len(runs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, workers)) as pool:
        pending = {}
        for model in models:
            pending[pool.submit(build, model, cores.ticket())] = ("build", model)
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                failure, seconds = future.result()
                if kind == "build":
                    bench, lanes = item
                    name = f"build {bench} lanes={lanes}"
                    times[f"build:{bench}_{lanes}"] = seconds
                    waiting = [run for run in runs if (run["bench"], run["lanes"]) == item]
                    if failure:
                        failures.append(name)
                        failures += [f"{test_label(run)}: model not built" for run in waiting]
                        progress(f"FAIL  {name} ({seconds:.0f} s): {failure}")
                        continue
                    progress(f"PASS  {name} ({seconds:.0f} s), starting {len(waiting)} tests")
                    waiting.sort(key=test_order)
                    for run in waiting:
                        pending[pool.submit(test, run, cores.ticket())] = ("test", run)
                else:
                    name = test_label(item)
                    times[test_key(item)] = seconds
                    if failure:
                        failures.append(name)
                        progress(f"FAIL  {name} ({seconds:.0f} s): {failure}")
                    else:
                        progress(f"PASS  {name} ({seconds:.0f} s)")
    stop.set()
    return failures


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


def read_data(path):
    """Yield the fields and count of every point of a data file."""
    with open(path, errors="replace") as data:
        for text in data:
            match = DATA_LINE.match(text.rstrip("\n"))
            if match:
                yield parse_key(match.group(1)), int(match.group(2))


def read_points(path):
    """Sum the merged points of the RTL over instances and models, by file, line and kind."""
    points = {}
    for fields, count in read_data(path):
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind not in POINT_TYPES or not RTL_FILE.match(name):
            continue
        line = int(fields["l"])
        key = (name, line, kind, fields.get("o", ""))
        point = points.setdefault(key, {"count": 0, "span": set()})
        point["count"] += count
        point["span"] |= parse_span(fields.get("S", ""), line)
    return points


def is_cover_file(name):
    return name.startswith(COVER_DIR + "/") or bool(RTL_FILE.match(name))


def read_covers(path):
    """Sum the cover points of the plan and of the RTL by file and label."""
    covers = {}
    for fields, count in read_data(path):
        name = fields.get("f", "")
        if fields.get("t") != "user" or not is_cover_file(name):
            continue
        key = (name, fields.get("o", ""))
        covers[key] = covers.get(key, 0) + count
    return covers


def declared_covers():
    """List the labelled cover properties of the plan's bind modules and of the RTL."""
    declared = []
    for path in sorted(glob.glob(os.path.join(COVER_DIR, "*.sv")) + glob.glob("rtl/*.sv")):
        with open(path, errors="replace") as source:
            text = source.read()
        declared += [(path, label) for label in COVER_LABEL.findall(text)]
    return declared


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


def cover_report(merged, data_files, path):
    """Write every declared cover point with its hits and the tests that hit it most.
    Return the problems: a point that is missing from the data or never hit."""
    declared = declared_covers()
    totals = read_covers(merged)
    by_test = {}
    for data_file in data_files:
        test = os.path.basename(os.path.dirname(data_file)).rsplit("_", 1)[0]
        for key, count in read_covers(data_file).items():
            if count:
                by_test.setdefault(key, []).append((count, test))

    problems = []
    with open(path, "w") as report:
        report.write(f"{'cover point':<44} {'hits':>10}  tests with most hits\n")
        for key in declared:
            file_name, label = key
            name = f"{os.path.basename(file_name)[:-3]}.{label}"
            if key not in totals:
                problems.append(f"{name}: not in the coverage data")
                report.write(f"{name:<44} {'missing':>10}\n")
                continue
            tests = sorted(by_test.get(key, []), reverse=True)
            named = ", ".join(f"{test} {count}" for count, test in tests[:3])
            more = f" and {len(tests) - 3} more" if len(tests) > 3 else ""
            report.write(f"{name:<44} {totals[key]:>10}  {named}{more}\n")
            if not totals[key]:
                problems.append(f"{name}: never hit")
        for key in sorted(set(totals) - set(declared)):
            problems.append(f"{key[0]}.{key[1]}: in the data but not declared as 'c_NAME : cover property'")
    return problems


def merge(build, data_files):
    merged = os.path.join(build, "coverage.dat")
    progress(f"merging {len(data_files)} data files into {merged}")
    for command in (["verilator_coverage", "--write", merged, *data_files],
                    ["verilator_coverage", "--write-info", os.path.join(build, "coverage.info"), merged],
                    ["verilator_coverage", "--annotate", os.path.join(build, "annotate"),
                     "--annotate-min", "1", merged]):
        try:
            result = subprocess.run(command, capture_output=True, text=True)
        except OSError as error:
            progress(f"FAIL  {command[0]}: {error}")
            return None
        if result.returncode:
            progress(f"FAIL  {' '.join(command[:2])}: exit code {result.returncode}\n{result.stderr}")
            return None
    if not os.path.isfile(merged):
        progress(f"FAIL  no merged data in {merged}")
        return None
    return merged


# -------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--skips", default="dv/coverage_skips.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="builds and runs at a time")
    parser.add_argument("--build-jobs", type=int, default=2, help="C++ compile jobs of a unit bench model")
    parser.add_argument("--top-build-jobs", type=int, default=0,
                        help="C++ compile jobs of a top-level model, --build-jobs when 0")
    parser.add_argument("--jobs-file", help="file whose number, when set, replaces --jobs as it changes")
    parser.add_argument("--lanes", action="append", default=[], metavar="BENCH:L1,L2",
                        help="lane counts of a bench's models; its other tests run at the first")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each build or run")
    parser.add_argument("--c-flags", default="-O0", help="C++ flags of the models, for a short compile")
    parser.add_argument("--bench-c-flags", action="append", default=[], metavar="BENCH:FLAGS",
                        help="C++ flags of one bench's models, for a bench whose runs outlast its build")
    parser.add_argument("--times-seed", help="times of builds and runs to order them by when the build "
                        "folder has none from a last run")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="merge and report the last runs again")
    args = parser.parse_args()
    wall_start = time.monotonic()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    tests = [test for test in read_registry(args.list) if test["ci"]]
    if not tests:
        sys.exit(f"FAIL  no test in {args.list} is marked for CI")

    # Leave out the tests that fail in the coverage models only, each with its written reason
    skips = {}
    if os.path.isfile(args.skips):
        with open(args.skips) as skip_file:
            for number, line in enumerate(skip_file, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                fields = [field.strip() for field in line.split("|")]
                if len(fields) != 2 or not fields[1]:
                    sys.exit(f"FAIL  {args.skips}:{number}: expected 'test | reason'")
                skips[fields[0]] = fields[1]
    unknown = sorted(set(skips) - {test["name"] for test in tests})
    if unknown:
        sys.exit(f"FAIL  {args.skips} names tests that CI does not run: {' '.join(unknown)}")
    for name, reason in sorted(skips.items()):
        progress(f"skipped {name}: {reason}")
    tests = [test for test in tests if test["name"] not in skips]
    runs = plan_runs(tests, parse_lanes(args.lanes))
    os.makedirs(args.build, exist_ok=True)
    times_path = os.path.join(args.build, "times.txt")
    times = read_times([times_path, args.times_seed])
    failures = []

    # Build the top-level model first, because its build is the longest and its tests the most,
    # then the others by the time from the start of the build to the end of the longest test on
    # the model, by the last run's times (or the seed's), else the most lanes first
    def finish(model):
        longest = max((times.get(f"test:{run['bench']}/{run['name']}", 0.0) for run in runs
                       if (run["bench"], run["lanes"]) == model), default=0.0)
        return times.get(f"build:{model[0]}_{model[1]}", 0.0) + longest

    models = sorted({(run["bench"], run["lanes"]) for run in runs},
                    key=lambda model: (model[0] != "top", -finish(model), -int(model[1]), model[0]))

    if not args.report_only:
        progress(f"{len(models)} models ({' '.join(f'{bench}_{lanes}' for bench, lanes in models)}), "
                 f"{len(runs)} tests, {args.jobs} jobs")
        config = write_config(args.build)
        failures = run_all(args, runs, models, config, times)
        write_times(times_path, times)

    # Merge the data of every run
    wanted = [os.path.join(run_dir(args.build, run, args.seed), "coverage.dat") for run in runs]
    data_files = [path for path in wanted if os.path.isfile(path)]
    if args.report_only:
        failures += [f"no coverage data at {path}" for path in wanted if path not in data_files]
    if not data_files:
        progress("FAIL  no coverage data to merge")
        return 1
    merged = merge(args.build, data_files)
    if not merged:
        return 1

    # Count lines and branches of rtl/*.sv after the waivers
    points = read_points(merged)
    if not points:
        progress(f"FAIL  no line or branch point of rtl/ in {merged}")
        return 1
    waivers = read_waivers(args.waivers if os.path.isfile(args.waivers) else "")
    if not waivers:
        progress(f"FAIL  no waivers read from {args.waivers}")
        return 1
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

    # Report the cover points
    covers_path = os.path.join(args.build, "covers.txt")
    cover_problems = cover_report(merged, data_files, covers_path)
    sys.stdout.write("\n")
    with open(covers_path) as report:
        sys.stdout.write(report.read())
    for problem in cover_problems:
        progress(f"FAIL  cover point {problem}")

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
    if cover_problems:
        progress(f"FAIL  {len(cover_problems)} cover points missing or never hit")
    progress(f"took {time.monotonic() - wall_start:.0f} s")
    return 1 if below or failures or problems or cover_problems else 0


if __name__ == "__main__":
    sys.exit(main())
