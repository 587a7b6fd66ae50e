#!/usr/bin/env python3
"""Run every mutant of dv/mutants/mutants.tsv against its test, each in a copy of the project."""

import argparse
import concurrent.futures
import glob
import json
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
MAX_JOBS = 8
LEFT_OUT = {"build", ".git"}
TEMPORARY = shutil.ignore_patterns(".*.tmp", ".*.swp", "*~")

sys.path.insert(0, os.path.join(ROOT, "tools"))
from run_tests import read_registry, read_times  # noqa: E402

COMPILE_ERROR = re.compile(r"^\S+:\d+: error:")
# The unit benches start their own messages with the cycle in brackets
RUNTIME_FAILURE = re.compile(r"^(\[\d+\] )?(ERROR[: ]|FATAL:|TEST FAILED)")

print_lock = threading.Lock()
running = set()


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
    # Each copy runs once, so it keeps no compiled designs for later runs
    command = ["make", "test", f"TEST={test}", f"SEED={seed}", "TEST_CACHE="]
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   env=clean_environment(), start_new_session=True)
        running.add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nrun: wall-clock limit of {timeout} s reached\n")
            return None
        finally:
            running.discard(process)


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


def run_baseline(tests, seed, timeout, build, jobs):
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

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        return dict(pool.map(one, tests))


def read_baseline(path, tests, seed, lanes):
    """Results of the named tests from a test run of the same tree, by name, lanes and seed."""
    found = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 4 and words[0] in tests and words[1:3] == [lanes.get(words[0]), str(seed)]:
                found[words[0]] = {"PASS": "passed", "FAIL": "failed"}.get(words[3], "failed")
    return found


def file_list(root):
    """Absolute paths of the RTL file list."""
    paths = []
    with open(os.path.join(root, "rtl", "oph.f")) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line and not line.startswith("-"):
                paths.append(os.path.join(root, line))
    return paths


# Flip-flop cells of a flattened netlist before technology mapping
FLIP_FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
              "$dffsre", "$aldff", "$aldffe", "$ff"}
SOURCE_RANGE = re.compile(r"^(.*):(\d+)\.\d+(?:-(\d+)\.\d+)?$")
ASSIGNED_NAME = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)\s*(?:\[[^=]*\])?\s*<?=[^=]")


def run_logged(command, cwd, log_path, deadline):
    """Run a command into its log until the deadline; return the exit code, or None on time-out."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        running.add(process)
        try:
            return process.wait(timeout=max(1.0, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        finally:
            running.discard(process)


def elaborate(work, name, root, module, lanes, deadline):
    """Write the module of one design as a flat netlist in JSON; return it, or None on failure."""
    parameters = f" -G NUM_LANES={lanes}" if lanes else ""
    with open(os.path.join(work, f"{name}.ys"), "w") as handle:
        handle.write(f"read_slang --no-implicit-memories -DSYNTHESIS {' '.join(file_list(root))} "
                     f"--top {module}{parameters}\n"
                     f"hierarchy -top {module}\nproc\nflatten\nwrite_json {name}.json\n")
    code = run_logged(["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"], work,
                      os.path.join(work, f"{name}.out"), deadline)
    if code != 0:
        return None
    with open(os.path.join(work, f"{name}.json")) as handle:
        return handle.read()


def changed_cells(netlist, path, line):
    """Cells whose source range covers the changed line."""
    name = os.path.basename(path)
    cells = set()
    for cell_name, cell in netlist["cells"].items():
        for source in cell.get("attributes", {}).get("src", "").split("|"):
            match = SOURCE_RANGE.match(source)
            if (match and os.path.basename(match.group(1)) == name
                    and int(match.group(2)) <= line <= int(match.group(3) or match.group(2))):
                cells.add(cell_name)
                break
    return cells


def assigned_bits(netlist, text):
    """Bits of the signal that the changed line assigns, for a line that only connects nets."""
    match = ASSIGNED_NAME.match(text)
    if not match:
        return set()

    # A member of a packed struct is part of the struct's net
    name = match.group(1)
    if name not in netlist["netnames"]:
        name = name.split(".")[0]
    if name not in netlist["netnames"]:
        return set()
    return {bit for bit in netlist["netnames"][name]["bits"] if isinstance(bit, int)}


def fanout_cone(netlist, start, start_bits=()):
    """Cells and signal bits reached forward from the start cells and bits, through registers."""
    readers = {}
    for cell_name, cell in netlist["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port, "inout") != "output":
                for bit in bits:
                    readers.setdefault(bit, []).append(cell_name)
    cells = set(start)
    bits = set(start_bits)
    pending = list(start)
    for bit in start_bits:
        for reader in readers.get(bit, ()):
            if reader not in cells:
                cells.add(reader)
                pending.append(reader)
    while pending:
        cell = netlist["cells"][pending.pop()]
        directions = cell.get("port_directions", {})
        for port, port_bits in cell["connections"].items():
            if directions.get(port, "inout") == "input":
                continue
            for bit in port_bits:
                if isinstance(bit, int) and bit not in bits:
                    bits.add(bit)
                    for reader in readers.get(bit, ()):
                        if reader not in cells:
                            cells.add(reader)
                            pending.append(reader)
    return cells, bits


def register_names(netlist):
    """Name each flip-flop by the named signal that its output drives, the same in both designs."""
    owners = {}
    for net_name, net in sorted(netlist["netnames"].items()):
        if not net.get("hide_name"):
            for index, bit in enumerate(net["bits"]):
                owners.setdefault(bit, (net_name, index))
    names = {}
    for cell_name, cell in netlist["cells"].items():
        if cell["type"] not in FLIP_FLOPS:
            continue
        q = cell["connections"]["Q"]
        owner = {owners.get(bit, (None, 0))[0] for bit in q}
        if len(owner) == 1 and None not in owner:
            net_name = owner.pop()
            first = owners[q[0]][1]
            whole = len(netlist["netnames"][net_name]["bits"]) == len(q)
            names[cell_name] = net_name if whole else f"{net_name}[{first + len(q) - 1}:{first}]"
        else:
            names[cell_name] = cell_name
    return names


def live_logic(netlist):
    """Cells and bits that an output port depends on, through registers too."""
    drivers = {}
    for cell_name, cell in netlist["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port, "inout") != "input":
                for bit in bits:
                    drivers.setdefault(bit, []).append(cell_name)
    bits = {bit for entry in netlist["ports"].values() if entry["direction"] == "output"
            for bit in entry["bits"]}
    cells = set()
    pending = list(bits)
    while pending:
        for cell_name in drivers.get(pending.pop(), ()):
            if cell_name in cells:
                continue
            cells.add(cell_name)
            cell = netlist["cells"][cell_name]
            directions = cell.get("port_directions", {})
            for port, port_bits in cell["connections"].items():
                if directions.get(port, "inout") != "output":
                    for bit in port_bits:
                        if bit not in bits:
                            bits.add(bit)
                            pending.append(bit)
    return cells, bits


def cut_to_cone(designs, module, path, line, texts, unmatched):
    """Keep the fan-out cone of the changed line in both designs and cut the rest away.

    A register outside the cone in both designs never sees the change, so it holds the same
    value in both, and its output becomes an input port shared by name. An output port outside
    the cone is the same function in both designs and is left out, and so is the logic that
    only it needed. Registers that drive a net left unmatched stay, because the proof must
    follow their value. A line that only connects nets has no cell, and its cone starts at the
    bits of the signal that it assigns. Return the count of changed cells and of registers kept,
    or None when neither design has a cell or an assigned signal on the changed line.
    """
    netlists = {name: json.loads(text)["modules"][module] for name, text in designs.items()}
    names = {name: register_names(netlist) for name, netlist in netlists.items()}
    changed = {}
    start_bits = {}
    for name, netlist in netlists.items():
        changed[name] = changed_cells(netlist, path, line)
        start_bits[name] = assigned_bits(netlist, texts[name])
    if not any(changed[name] or start_bits[name] for name in netlists):
        return None
    kept_registers = set()
    kept_outputs = set()
    for name, netlist in netlists.items():
        cells, bits = fanout_cone(netlist, changed[name], start_bits[name])
        kept_registers |= {names[name][cell] for cell in cells if cell in names[name]}
        kept_outputs |= {port for port, entry in netlist["ports"].items()
                         if entry["direction"] == "output" and bits & set(entry["bits"])}
        for net_name in unmatched:
            net_bits = set(netlist["netnames"].get(net_name, {}).get("bits", ()))
            kept_registers |= {register for cell, register in names[name].items()
                               if set(netlist["cells"][cell]["connections"]["Q"]) & net_bits}

    # Cut the registers outside the cone into inputs and drop the outputs outside it
    live = {}
    kept_inputs = set()
    for name, netlist in netlists.items():
        for cell, register in names[name].items():
            if register not in kept_registers:
                q = netlist["cells"].pop(cell)["connections"]["Q"]
                netlist["ports"][f"{register}.q"] = {"direction": "input", "bits": q}
        for port in [port for port, entry in netlist["ports"].items()
                     if entry["direction"] == "output" and port not in kept_outputs]:
            del netlist["ports"][port]
        live[name] = live_logic(netlist)
        kept_inputs |= {port for port, entry in netlist["ports"].items()
                        if entry["direction"] == "input" and live[name][1] & set(entry["bits"])}

    # Remove what no kept output depends on, so that eqy matches only the cone's nets
    for name, netlist in netlists.items():
        cells, bits = live[name]
        netlist["cells"] = {cell: entry for cell, entry in netlist["cells"].items()
                            if cell in cells}
        netlist["ports"] = {port: entry for port, entry in netlist["ports"].items()
                            if entry["direction"] == "output" or port in kept_inputs}
        netlist["netnames"] = {net: entry for net, entry in netlist["netnames"].items()
                               if bits & set(entry["bits"])}
        designs[name] = json.dumps({"modules": {module: netlist}})
    return max(len(cells) for cells in changed.values()), len(kept_registers)


def prove(copy, row, timeout):
    """Prove the mutated module equal to the product's with eqy; return status and detail.

    The proof covers the fan-out cone of the changed line, which is where the two designs can
    differ, at NUM_LANES = 2 where the module has it. A row whose line leaves neither a cell nor
    an assigned signal after elaboration is proved on the whole module.
    """
    deadline = time.monotonic() + timeout
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(copy, row["file"])) as handle:
        lanes = 2 if re.search(r"parameter\s+int\s+NUM_LANES", handle.read()) else None
    work = os.path.join(copy, "eqy")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # Elaborate both designs and cut them down to the cone of the changed line
    designs = {}
    for name, root in (("gold", ROOT), ("gate", copy)):
        designs[name] = elaborate(work, name, root, module, lanes, deadline)
        if designs[name] is None:
            if time.monotonic() >= deadline:
                return "survived", f"eqy found no answer within {timeout} s"
            return "survived", f"the {name} design did not elaborate, see {work}/{name}.log"
    cut = cut_to_cone(designs, module, row["file"], row["line"],
                      {"gold": row["old"], "gate": row["new"]}, row["unmatched"])
    sections = []
    for name in ("gold", "gate"):
        netlist = f"{name}_cone.json" if cut else f"{name}.json"
        if cut:
            with open(os.path.join(work, netlist), "w") as handle:
                handle.write(designs[name])
        sections.append(f"[{name}]\nread_json {netlist}\nprep -top {module}\nmemory_map\n")
    scope = (f"the cone of {cut[0]} changed cells and {cut[1]} registers of {module}" if cut
             else f"the whole of {module}") + (f" at NUM_LANES={lanes}" if lanes else "")
    say(f"prove     {row['id']} on {scope}")

    # Leave the named nets out of the matching, so that a register whose reset value the fault
    # changes is proved through the logic that reads it instead of being cut there
    if row["unmatched"]:
        sections.append("[match *]\n" + "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n"
                                                  for name in row["unmatched"]))
    # Prove with the SMT engine, because the SAT strategy's induction called a real fault
    # equivalent in this setup: an output inverted after its pipeline register.
    sections.append("[partition *]\nmerge *\n")
    sections.append("[strategy sby]\nuse sby\nengine smtbmc yices\ndepth 2\n")
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        handle.write("\n".join(sections))
    log_path = os.path.join(work, "eqy.log")
    code = run_logged(["eqy", "-f", "mutant.eqy"], work, log_path, deadline)
    if code is None:
        return "survived", f"eqy found no answer within {timeout} s"
    if code == 0:
        return "equivalent", f"eqy proved {module} equal to the product on {scope}, see {log_path}"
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
        running.add(process)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "survived", f"the miter found no answer within {timeout} s"
        finally:
            running.discard(process)
    if code == 0:
        return "protocol equivalent", (f"the miter proved {module} equal to the product under "
                                       f"its input protocol, see {log_path}")
    return "survived", f"the miter exited {code}, see {log_path}"


def stop(number, frame):
    """Stop every run in its own process group, which a signal to this one misses."""
    for process in list(running):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    say(f"run: FAIL, stopped by signal {number}")
    os._exit(1)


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
    parser.add_argument("--baseline-results",
                        help="results file of a test run of the same tree, whose passes and failures "
                             "of the named tests stand for their baseline runs")
    parser.add_argument("--times", action="append", default=[],
                        help="seconds per test of an earlier run, for longest-first order; the "
                             "first file that exists is read")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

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
    registry = read_registry(os.path.join(ROOT, "dv", "tests.list"))
    lanes = {test["name"]: test["lanes"] for test in registry}
    registered = set(lanes)
    tests = sorted({row["test"] for row in rows} & registered)
    baseline = {test: "not run" for test in tests}
    if not args.no_baseline:
        known = {}
        if args.baseline_results:
            if not os.path.isfile(args.baseline_results):
                sys.exit(f"run: no results file {args.baseline_results}")
            known = read_baseline(args.baseline_results, tests, args.seed, lanes)
            for test in sorted(known):
                say(f"baseline  {test:24} {known[test]} in {args.baseline_results}")
        baseline = run_baseline([test for test in tests if test not in known], args.seed,
                                args.timeout, args.build, jobs)
        baseline.update(known)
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

    # Start the mutants of the longest tests first, so that the short ones fill the end
    times = read_times(args.times)
    ordered = sorted(rows, key=lambda row: -times.get(row["test"], 0.0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for mutant, outcome in pool.map(one, ordered):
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
