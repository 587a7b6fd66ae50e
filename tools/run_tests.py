#!/usr/bin/env python3
"""Run the simulation tests of dv/tests.list in the Poppy simulator."""

import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import threading
import time

PASS_MARKER = "TEST PASSED"
FAIL_MARKER = "TEST FAILED"

# Simulation time allowed per event at 32 lanes: 0.006 s on a machine shared with one layout
# run, and 0.021 s seen beside a layout run, CI and other simulations. The bench's cycle
# watchdog is the check that a run is stuck; this limit only ends a simulator that no longer
# advances.
SECONDS_PER_EVENT_32 = 0.05


START_STATES = ("x", "random")


def read_registry(path):
    """Tests of the registry. The fifth column, the start state of the design's registers, is
    optional and x (unknown in four states) when left out."""
    tests = []
    with open(path) as registry:
        for number, line in enumerate(registry, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if (len(words) not in (4, 5) or words[3] not in ("yes", "no") or not words[2].isdigit()
                    or len(words) == 5 and words[4] not in START_STATES):
                sys.exit(f"{path}:{number}: expected 'name bench lanes ci [x|random]', "
                         f"got '{line.strip()}'")
            tests.append({"name": words[0], "bench": words[1], "lanes": words[2], "ci": words[3] == "yes",
                          "start": words[4] if len(words) == 5 else "x"})
    return tests


def run_step(command, log_path, timeout, echo=False):
    """Run one command into its log, and onto the console as well when echo is set."""
    expired = threading.Event()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                       text=True, errors="replace", bufsize=1)
        except OSError as error:
            log.write(f"\n{error}\n")
            return str(error)

        # Kill the command at the time-out; the loop below then sees the end of its output
        def expire():
            expired.set()
            process.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            for line in process.stdout:
                log.write(line)
                if echo:
                    sys.stdout.write(line)
                    sys.stdout.flush()
            returncode = process.wait()
        finally:
            timer.cancel()
        if expired.is_set():
            log.write(f"\ntime-out after {timeout} s\n")
            return "time-out"
    return None if returncode == 0 else f"exit code {returncode}"


def manifest_events(out_dir):
    """Event count that the generator wrote into the test's manifest, 0 when there is none."""
    path = os.path.join(out_dir, "manifest.txt")
    if not os.path.isfile(path):
        return 0
    with open(path) as manifest:
        for line in manifest:
            words = line.split()
            if len(words) == 2 and words[0] == "events" and words[1].isdigit():
                return int(words[1])
    return 0


def simulation_timeout(timeout, events, lanes):
    """The step limit, or the test's own budget from its length when that is longer."""
    budget = SECONDS_PER_EVENT_32 * events * max(int(lanes), 4) / 32
    return max(timeout, int(budget))


def poppy_options(threads, cache):
    """Options that bound a simulation to its cores and keep compiled designs in the cache.

    Poppy simulates and builds on several threads unless told, so that jobs run side by side
    would take several cores each; --threads and --build-threads cap both. The cache holds one
    compiled design for each set of compile options (sources, defines, parameters), and Poppy
    compiles again when a source or an included file behind it has changed; a design that imports
    C functions is never cached.
    """
    options = ["--threads", str(threads), "--build-threads", str(threads)]
    if cache:
        options += ["--cache", cache]
    return options


def start_options(test, seed, design):
    """Poppy options of the test's start state. A random start runs every instance of the design
    in two states from register values drawn from the test's seed; the bench stays in four."""
    if test.get("start", "x") != "random":
        return []
    return [f"--two-state=random:{seed}", "--two-state-module", design]


def run_test(test, seed, build, timeout, echo=False, options=(), design=None):
    bench = test["bench"]
    bench_dir = os.path.join("dv", bench)
    out_dir = os.path.join(build, bench, f"{test['name']}_{seed}")
    os.makedirs(out_dir, exist_ok=True)
    file_list = os.path.join(bench_dir, "tb.f")
    if not os.path.isfile(file_list):
        return f"missing {file_list}"
    if test.get("start", "x") == "random" and not design:
        return "a random start needs the design's top module (--design)"

    # Generate the stimulus and expected files
    generator = os.path.join(bench_dir, "gen.py")
    if os.path.isfile(generator):
        command = [sys.executable, generator, "--test", test["name"], "--seed", str(seed),
                   "--lanes", test["lanes"], "--out", out_dir]
        failure = run_step(command, os.path.join(out_dir, "gen.log"), timeout, echo)
        if failure:
            return f"generator {failure}, see {out_dir}/gen.log"

    # Compile and run the bench
    sim_log = os.path.join(out_dir, "sim.log")
    command = ["poppy", "sim", "-f", file_list, *sorted(glob.glob(os.path.join(bench_dir, "*.c"))),
               "--top", f"oph_tb_{bench}", "--seed", str(seed), "-G", f"NUM_LANES={test['lanes']}",
               f"+TEST={test['name']}", f"+SEED={seed}", f"+DIR={out_dir}", *options,
               *start_options(test, seed, design)]
    sim_timeout = simulation_timeout(timeout, manifest_events(out_dir), test["lanes"])
    if sim_timeout > timeout:
        print(f"      {test['name']}: {manifest_events(out_dir)} events, simulator limit "
              f"{sim_timeout} s", flush=True)
    failure = run_step(command, sim_log, sim_timeout, echo)
    if failure:
        return f"simulator {failure}, see {sim_log}"

    # Look for the verdict of the bench
    with open(sim_log, errors="replace") as log:
        lines = [line.strip() for line in log]
    if any(FAIL_MARKER in line for line in lines):
        return f"'{FAIL_MARKER}' in {sim_log}"
    if not any(PASS_MARKER in line for line in lines):
        return f"no '{PASS_MARKER}' in {sim_log}"
    return None


def read_times(paths):
    """Seconds by name from the first of the files that exists, none if no file does."""
    for path in paths:
        if path and os.path.isfile(path):
            times = {}
            with open(path) as listing:
                for line in listing:
                    words = line.split()
                    if len(words) == 2:
                        try:
                            times[words[0]] = float(words[1])
                        except ValueError:
                            pass
            return times
    return {}


def write_times(path, times):
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path, "w") as listing:
        for name in sorted(times):
            listing.write(f"{name} {times[name]:.0f}\n")


def read_results(path):
    """Results of earlier runs by test name, lanes and seed: PASS or FAIL."""
    results = {}
    if os.path.isfile(path):
        with open(path) as listing:
            for line in listing:
                words = line.split()
                if len(words) >= 4:
                    results[tuple(words[:3])] = words[3]
    return results


def write_results(path, results, seed):
    """Add this run's results to the file, replacing earlier ones of the same test."""
    recorded = read_results(path)
    for name, (test, status, seconds) in results.items():
        recorded[(name, test["lanes"], str(seed))] = status
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path + ".tmp", "w") as listing:
        for key in sorted(recorded):
            listing.write(" ".join(key) + f" {recorded[key]}\n")
    os.replace(path + ".tmp", path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--test", action="append", default=[],
                        help="run this test, whether marked for CI or not; give it again for more")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for each step of a test; a long test's simulation gets its own budget by event count")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_JOBS", "4")),
                        help="tests run at a time")
    parser.add_argument("--threads", type=int, default=int(os.environ.get("TEST_THREADS", "1")),
                        help="simulator threads of each test, so that --jobs counts cores")
    parser.add_argument("--cache", default="",
                        help="folder where the simulator keeps the compiled designs that tests share")
    parser.add_argument("--times", action="append", default=[],
                        help="file of seconds per test from an earlier run, for longest-first order; "
                             "the first that exists is read, and the run writes its own to the first")
    parser.add_argument("--results", help="file to add each test's result to, by name, lanes and seed")
    parser.add_argument("--design", help="top module of the design, whose registers a test with a "
                        "random start starts at random values")
    args = parser.parse_args()
    if args.threads < 1:
        sys.exit(f"FAIL  --threads {args.threads}: at least 1")
    if args.cache:
        os.makedirs(args.cache, exist_ok=True)
    options = poppy_options(args.threads, args.cache)

    tests = read_registry(args.list)
    if args.test:
        missing = [name for name in args.test if name not in {test["name"] for test in tests}]
        if missing:
            sys.exit(f"FAIL  {' '.join(missing)}: not in {args.list}")
        selected = [test for test in tests if test["name"] in args.test]
    else:
        selected = [test for test in tests if test["ci"]]
        if not selected:
            sys.exit(f"FAIL  no test in {args.list} is marked for CI")

    # Run the longest tests first by an earlier run's times, else the most lanes first, so that
    # the many short tests fill the cores at the end
    times = read_times(args.times)
    selected.sort(key=lambda test: (-times.get(test["name"], 0.0), -int(test["lanes"])))
    failures = []
    results = {}
    lock = threading.Lock()

    def run_one(test):
        state = " start=random" if test["start"] == "random" else ""
        label = f"{test['bench']}/{test['name']} lanes={test['lanes']} seed={args.seed}{state}"
        with lock:
            print(f"RUN   {label}", flush=True)
        start = time.monotonic()
        failure = run_test(test, args.seed, args.build, args.timeout, echo=len(args.test) == 1,
                           options=options, design=args.design)
        seconds = time.monotonic() - start
        with lock:
            results[test["name"]] = (test, "FAIL" if failure else "PASS", seconds)
            if failure:
                failures.append(label)
                print(f"FAIL  {label} ({seconds:.0f} s): {failure}", flush=True)
            else:
                print(f"PASS  {label} ({seconds:.0f} s)", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(run_one, selected))

    if args.times:
        times.update({name: seconds for name, (test, status, seconds) in results.items()})
        write_times(args.times[0], times)
    if args.results:
        write_results(args.results, results, args.seed)

    print(f"{len(selected) - len(failures)} of {len(selected)} tests passed")
    for label in failures:
        print(f"  failed: {label}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
