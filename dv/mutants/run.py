#!/usr/bin/env python3
"""Run every mutant of dv/mutants/mutants.tsv against its test, each in a copy of the project."""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2
MAX_JOBS = 4
LEFT_OUT = {"build", ".git"}
TEMPORARY = shutil.ignore_patterns(".*.tmp", ".*.swp", "*~")

COMPILE_ERROR = re.compile(r"^\S+:\d+: error:")
RUNTIME_FAILURE = re.compile(r"^(ERROR:|FATAL:|TEST FAILED)")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table(path):
    rows = []
    with open(path) as handle:
        header = None
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if header is None:
                if fields != COLUMNS:
                    sys.exit(f"run: {path}:{number}: expected the columns {' '.join(COLUMNS)}")
                header = fields
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"run: {path}:{number}: expected {len(COLUMNS)} fields, got {len(fields)}")
            row = dict(zip(COLUMNS, fields))
            row["line"] = int(row["line"])
            head = row["waiver"].split(":", 1)[0] if ":" in row["waiver"] else row["waiver"]
            kind, *options = head.split() or [""]
            unmatched = [name for option in options if option.startswith("unmatched=")
                         for name in option[len("unmatched="):].split(",") if name]
            known = all(option.startswith("unmatched=") for option in options)
            if (kind not in ("-", "waived", "eqy", "miter") or not known
                    or (options and kind != "eqy")):
                sys.exit(f"run: {path}:{number}: waiver must be -, 'waived: reason', "
                         "'eqy [unmatched=NAME,...]: reason' or 'miter: reason'")
            row["waived"] = kind == "waived"
            row["prove"] = kind if kind in ("eqy", "miter") else None
            row["unmatched"] = unmatched
            rows.append(row)
    return rows


def copy_project(destination):
    """Copy the project tree without its build folder, git data and editors' temporary files."""
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for name in sorted(os.listdir(ROOT)):
        if name in LEFT_OUT:
            continue
        source = os.path.join(ROOT, name)
        target = os.path.join(destination, name)
        if os.path.isdir(source):
            try:
                shutil.copytree(source, target, symlinks=True, ignore=TEMPORARY)
            except shutil.Error as error:
                # A file that vanished while it was copied was an editor's temporary file
                lost = [entry for entry in error.args[0] if not os.path.exists(entry[0])]
                if len(lost) != len(error.args[0]):
                    raise
        else:
            shutil.copy2(source, target)


def plant(copy, row):
    """Apply the one-line change in the copy; return None or the reason it can't be applied."""
    path = os.path.join(copy, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        moved = [str(number) for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
        where = f"the text is now on line {', '.join(moved)}" if moved else "the text is gone"
        return f"{row['file']}:{row['line']} no longer holds the old text, {where}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def clean_environment():
    """Keep the caller's make options and variables out of the make run in the copy."""
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "TEST", "SEED", "BUILD"):
        environment.pop(name, None)
    return environment


def run_make(copy, test, seed, timeout, log_path):
    """Run one test in a copy; return the exit code, or None on a wall-clock time-out."""
    command = ["make", "test", f"TEST={test}", f"SEED={seed}"]
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   env=clean_environment(), start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nrun: wall-clock limit of {timeout} s reached\n")
            return None


def verdict(copy, code):
    """Sort a finished run into passed, killed, build error or error."""
    if code == 0:
        return "passed", "test passed"
    generator_logs = glob.glob(os.path.join(copy, "build", "test", "*", "*", "gen.log"))
    sim_logs = glob.glob(os.path.join(copy, "build", "test", "*", "*", "sim.log"))
    runtime = []
    compile_errors = []
    for path in sim_logs:
        with open(path, errors="replace") as log:
            for line in log:
                if RUNTIME_FAILURE.match(line):
                    runtime.append(line.strip())
                elif COMPILE_ERROR.match(line):
                    compile_errors.append(line.strip())
    if runtime:
        return "killed", runtime[0][:160]
    if compile_errors:
        return "build error", compile_errors[0][:160]
    if not sim_logs and generator_logs:
        return "error", "stimulus generator failed"
    return "error", f"make exited {code} without a test failure in the simulator log"


def run_baseline(tests, seed, timeout, build):
    """Run each named test once on an unchanged copy, so that a failing test kills nothing."""

    def one(test):
        copy = os.path.join(build, "baseline", test)
        copy_project(copy)
        start = time.monotonic()
        code = run_make(copy, test, seed, timeout, os.path.join(copy, "baseline.log"))
        seconds = time.monotonic() - start
        status = "time-out" if code is None else ("passed" if code == 0 else "failed")
        say(f"baseline  {test:24} {status} ({seconds:.0f} s)")
        return test, status

    with concurrent.futures.ThreadPoolExecutor(max_workers=MAX_JOBS) as pool:
        return dict(pool.map(one, tests))


def file_list(root):
    """Absolute paths of the RTL file list."""
    paths = []
    with open(os.path.join(root, "rtl", "oph.f")) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line and not line.startswith("-"):
                paths.append(os.path.join(root, line))
    return paths


def prove(copy, row, timeout):
    """Prove the mutated module equal to the product's with eqy; return status and detail."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(copy, row["file"])) as handle:
        lanes = "-G NUM_LANES=2 " if re.search(r"parameter\s+int\s+NUM_LANES", handle.read()) else ""
    work = os.path.join(copy, "eqy")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    sections = []
    for name, root in (("gold", ROOT), ("gate", copy)):
        sections.append(f"[{name}]\n"
                        f"read_slang -DSYNTHESIS {' '.join(file_list(root))} --top {module} {lanes}\n"
                        f"prep -top {module}\nmemory_map\n")
    # Leave the named nets out of the matching, so that a register whose reset value the fault
    # changes is proved through the logic that reads it instead of being cut there
    if row["unmatched"]:
        sections.append("[match *]\n" + "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n"
                                                  for name in row["unmatched"]))
    sections.append("[partition *]\nmerge *\n")
    sections.append("[strategy sat]\nuse sat\ndepth 2\n")
    config = os.path.join(work, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections))
    log_path = os.path.join(work, "eqy.log")
    with open(log_path, "w") as log:
        process = subprocess.Popen(["eqy", "-f", "mutant.eqy"], cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "survived", f"eqy found no answer within {timeout} s"
    if code == 0:
        return "equivalent", f"eqy proved {module} equal to the product, see {log_path}"
    return "survived", f"eqy exited {code}, see {log_path}"


def prove_miter(copy, row, timeout):
    """Prove the faulty unit equal to the product's under its input protocol with a miter."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    unit = module[len("oph_"):] if module.startswith("oph_") else module
    config = os.path.join(copy, "dv", "mutants", f"oph_miter_{unit}.sby")
    if not os.path.isfile(config):
        return "survived", f"no miter for {module}, dv/mutants/oph_miter_{unit}.sby is missing"
    work = os.path.join(copy, "miter")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copy2(config, work)

    # Rename the product's module and the faulty one, so that the miter holds both
    header = re.compile(rf"^module\s+{module}\b", re.MULTILINE)
    for name, root in (("gold", ROOT), ("gate", copy)):
        with open(os.path.join(root, row["file"])) as handle:
            text, count = header.subn(f"module {module}_{name}", handle.read())
        if count != 1:
            return "survived", f"{row['file']} does not declare {module} exactly once"
        with open(os.path.join(work, f"{module}_{name}.sv"), "w") as handle:
            handle.write(text)

    log_path = os.path.join(work, "miter.log")
    command = ["sby", "-f", "--sequential", os.path.basename(config)]
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "survived", f"the miter found no answer within {timeout} s"
    if code == 0:
        return "protocol equivalent", (f"the miter proved {module} equal to the product under "
                                       f"its input protocol, see {log_path}")
    return "survived", f"the miter exited {code}, see {log_path}"


def run_mutant(row, seed, timeout, build):
    copy = os.path.join(build, row["id"])
    start = time.monotonic()
    copy_project(copy)
    reason = plant(copy, row)
    if reason:
        return "line gone", reason, 0.0
    code = run_make(copy, row["test"], seed, timeout, os.path.join(copy, "mutant.log"))
    seconds = time.monotonic() - start
    if code is None:
        return "time-out", f"no result within {timeout} s", seconds
    status, detail = verdict(copy, code)
    if status == "passed":
        status = "survived"
        if row["prove"] == "eqy":
            status, detail = prove(copy, row, timeout)
            seconds = time.monotonic() - start
        elif row["prove"] == "miter":
            status, detail = prove_miter(copy, row, timeout)
            seconds = time.monotonic() - start
    return status, detail, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the check that every named test passes without a fault")
    args = parser.parse_args()

    rows = read_table(args.table)
    waivers = [row for row in rows if row["waived"]]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run: {len(waivers)} waived rows, at most {MAX_WAIVERS} are allowed")
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
        missing = wanted - {row["id"] for row in rows}
        if missing:
            sys.exit(f"run: no rows {' '.join(sorted(missing))} in {args.table}")
    args.build = os.path.abspath(args.build)
    jobs = max(1, min(args.jobs, MAX_JOBS))
    os.makedirs(args.build, exist_ok=True)
    say(f"run: {len(rows)} mutants from {os.path.relpath(args.table, ROOT)}, "
        f"{jobs} at a time, seed {args.seed}, limit {args.timeout} s each")

    # Check that each named test is registered and passes on the product
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        registered = {line.split()[0] for line in handle if line.split() and line[0] != "#"}
    tests = sorted({row["test"] for row in rows} & registered)
    baseline = {test: "not run" for test in tests}
    if not args.no_baseline:
        baseline = run_baseline(tests, args.seed, args.timeout, args.build)
    for test in sorted({row["test"] for row in rows} - registered):
        say(f"baseline  {test:24} not in dv/tests.list")
        baseline[test] = "unregistered"

    # Run the mutants
    results = {}

    def one(row):
        if baseline[row["test"]] not in ("passed", "not run"):
            state = baseline[row["test"]]
            detail = (f"{row['test']} is not in dv/tests.list" if state == "unregistered"
                      else f"{row['test']} {state} without a fault")
            outcome = ("no baseline", detail, 0.0)
        else:
            say(f"start     {row['id']} {row['file']}:{row['line']} -> {row['test']}")
            outcome = run_mutant(row, args.seed, args.timeout, args.build)
        status, detail, seconds = outcome
        waived = " (waived)" if row["waived"] and status == "survived" else ""
        say(f"{row['id']:4} {status + waived:19} {row['test']:24} {seconds:4.0f} s  "
            f"{row['file']}:{row['line']}  {detail}")
        return row["id"], outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for mutant, outcome in pool.map(one, rows):
            results[mutant] = outcome

    # Record and summarise
    with open(os.path.join(args.build, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tclass\ttest\tstatus\tseconds\tdetail\n")
        for row in rows:
            status, detail, seconds = results[row["id"]]
            handle.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t{status}\t"
                         f"{seconds:.0f}\t{detail}\n")

    counts = {}
    for row in rows:
        status = results[row["id"]][0]
        if status == "survived" and row["waived"]:
            status = "survived, waived"
        counts[status] = counts.get(status, 0) + 1
    say("run: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))

    failures = []
    for row in rows:
        status = results[row["id"]][0]
        if (status in ("killed", "equivalent", "protocol equivalent")
                or (status == "survived" and row["waived"])):
            continue
        failures.append(f"{row['id']} {status}")
    if failures:
        say("run: FAIL, not killed and not waived: " + ", ".join(failures))
        return 1
    say(f"run: PASS, {counts.get('killed', 0)} killed, {counts.get('equivalent', 0)} proved "
        f"equivalent, {counts.get('protocol equivalent', 0)} proved equivalent under the "
        f"protocol, {counts.get('survived, waived', 0)} waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
