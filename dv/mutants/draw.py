#!/usr/bin/env python3
"""Draw the one-line RTL faults of the mutation run into dv/mutants/mutants.tsv."""

import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

sys.path.insert(0, os.path.join(ROOT, "tools"))
from run_tests import read_registry as read_tests  # noqa: E402

TABLE = os.path.join("dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]

# Files drawn from, each with the unit it belongs to
FILES = [
    ("rtl/oph_ingest.sv", "ingest"),
    ("rtl/oph_inflight.sv", "inflight"),
    ("rtl/oph_fbuf.sv", "fbuf"),
    ("rtl/oph_lane.sv", "lane"),
    ("rtl/oph_leaf.sv", "leaf"),
    ("rtl/oph_reduce.sv", "reduce"),
    ("rtl/oph_scrub.sv", "scrub"),
    ("rtl/oph_engine.sv", "engine"),
    ("rtl/oph_readback.sv", "engine"),
    ("rtl/oph_collect.sv", "engine"),
    ("rtl/oph_signature.sv", "engine"),
    ("rtl/oph_distribute.sv", "engine"),
    ("rtl/oph_lowest.sv", "engine"),
    ("rtl/oph_any.sv", "engine"),
    ("rtl/oph_merge.sv", "merge"),
    ("rtl/oph_fifo.sv", "merge"),
    ("rtl/oph_decide.sv", "decide"),
    ("rtl/oph_limit.sv", "limit"),
    ("rtl/oph_pair.sv", "pair"),
    ("rtl/oph_rec.sv", "rec"),
    ("rtl/oph_hist.sv", "hist"),
    ("rtl/oph_hist_bin.sv", "hist"),
    ("rtl/oph_slice_reg.sv", "slice"),
    ("rtl/oph_slice_mux.sv", "slice"),
    ("rtl/oph_load.sv", "load"),
    ("rtl/oph_load_image.sv", "load"),
    ("rtl/oph_crc32.sv", "load"),
    ("rtl/oph_csr.sv", "csr"),
    ("rtl/oph_csr_bus.sv", "csr"),
    ("rtl/oph_csr_control.sv", "csr"),
    ("rtl/oph_csr_counter.sv", "csr"),
    ("rtl/oph_csr_counters.sv", "csr"),
    ("rtl/oph_csr_decision.sv", "csr"),
    ("rtl/oph_csr_log.sv", "csr"),
    ("rtl/oph_csr_logs.sv", "csr"),
    ("rtl/oph_csr_scrub.sv", "csr"),
    ("rtl/oph_csr_limit.sv", "csr"),
    ("rtl/oph_csr_ch2.sv", "csr"),
]
UNITS = []
for _, unit_name in FILES:
    if unit_name not in UNITS:
        UNITS.append(unit_name)

# Default test of each unit, then tests picked by a word on the line
UNIT_TESTS = {
    "ingest": "outcomes",
    "inflight": "swap_write_hold",
    "fbuf": "engine_random",
    "lane": "engine_random",
    "leaf": "engine_random",
    "reduce": "engine_random",
    "scrub": "scrub_random",
    "engine": "engine_random",
    "merge": "smoke",
    "decide": "smoke",
    "limit": "limit_unit_random",
    "pair": "pair_unit_random",
    "rec": "rec_backpressure",
    "load": "load_good_2",
    "csr": "smoke",
    "hist": "hist_unit_rate",
    "slice": "engine_random",
}
ENGINE_UNITS = {"fbuf", "lane", "leaf", "reduce", "engine"}
KEYWORD_TESTS = [
    (ENGINE_UNITS, r"readback|signature|mismatch|drain|sequencing|clear_read|clear_write"
     r"|LAST_LEAF|LAST_BIAS|LAST_LEVEL|level_done", "engine_readback"),
    (ENGINE_UNITS, r"scrub|writeback|flush|release|claim|sweep|inject", "engine_scrub"),
    (ENGINE_UNITS, r"ecc|syndrome|correct|_ue\b|_ce\b|\bue_|\bce_|flags|error|report",
     "engine_ecc"),
    (ENGINE_UNITS, r"SCORE_MAX|SCORE_MIN", "engine_saturate"),
    (ENGINE_UNITS, r"bank", "engine_banks"),
    (ENGINE_UNITS, r"region|bias", "engine_regions"),
    ({"ingest"}, r"fence|auto|refuse_|grant|unfence|return", "fence_limits"),
    ({"ingest"}, r"half|gap|pointer|since_last|engine", "fence_offsets"),
    ({"ingest"}, r"copy", "fence_load"),
    ({"inflight"}, r"engine", "fence_limits"),
    ({"load"}, r"copy|fenced|readback_failed|rb_", "load_readback_fenced"),
    ({"csr"}, r"fence|copy|rb_fail|readback_failed", "fence_limits"),
    ({"csr"}, r"hist", "hist_control"),
    ({"hist"}, r"clear|sweep|clearing", "hist_unit_sweep"),
    ({"hist"}, r"saturat|refuse|full|events", "hist_unit_saturate"),
    ({"hist"}, r"hold|pending|stops", "hist_unit_hold"),
    ({"hist"}, r"read|page|grant", "hist_unit_read_race"),
    ({"hist"}, r"strobe|shift|base|merged|write_", "hist_unit_settings"),
    ({"ingest"}, r"bank_ready", "swap_after_reset"),
    ({"ingest"}, r"refuse|behind|difference|seq_write|cancel|arm_ok|arm_r", "swap_registers"),
    ({"ingest"}, r"swap|seq|armed|bank", "swap_races"),
    ({"decide"}, r"bank", "swap_full_rate"),
    ({"decide"}, r"target|limit|map", "limit_writes"),
    ({"ingest"}, r"ch2|pair|mask|matched", "ch2_edges"),
    ({"csr"}, r"limit|period|burst|bucket", "limit_writes"),
    ({"csr"}, r"ch2|tol|age", "ch2_ctrl"),
    ({"scrub"}, r"inject|INJECT", "scrub_inject"),
    ({"scrub"}, r"claim|flush|release|quiet", "scrub_claim"),
    ({"scrub"}, r"finding|found|report|count_ce|count_ue|correct|history|syndrome",
     "scrub_findings"),
    ({"scrub"}, r"interval|wait", "scrub_interval"),
    ({"scrub"}, r"walk_busy", "scrub_walk"),
    ({"csr"}, r"bank_ue", "ecc_ue_bookkeeping"),
    ({"csr"}, r"inject|flip|where|bits_ok|lane_ok|address_ok|word_width", "ecc_inject_limits"),
    ({"csr"}, r"scrub|sweeps", "scrub_repair"),
    ({"csr"}, r"ecc|syndrome|\bue_|\bce_|_ue\b|_ce\b|correct", "ecc_walk"),
    ({"csr"}, r"start_ignored|load_error|load_code|load_done", "load_errors"),
    ({"csr"}, r"hold", "hold"),
    ({"csr"}, r"count|irq", "races"),
    ({"load"}, r"crc|trailer", "load_crc_error"),
    ({"load"}, r"resp|RESP", "load_read_error"),
    ({"load"}, r"geometry", "load_bad_geometry"),
    ({"load"}, r"header|magic|version", "load_bad_magic"),
    ({"load"}, r"readback_parity|LOAD_ERR_PARITY|readback_ecc|LOAD_ERR_ECC",
     "load_readback_parity"),
    ({"load"}, r"claim|release", "load_release_late"),
    ({"load"}, r"mismatch|LOAD_ERR_READBACK|code", "load_readback_mismatch"),
    ({"load"}, r"refuse|MISALIGNED", "load_misaligned"),
    ({"load"}, r"ignore", "load_start_busy"),
    ({"load"}, r"swap_armed", "load_start_armed"),
    ({"load"}, r"bank_busy|bank_wait", "load_shadow_wait"),
    ({"load"}, r"shadow|bank", "load_shadow_2"),
    ({"csr"}, r"swap_may_come|write_held|aw_bank|aw_decision", "swap_write_hold"),
    ({"csr"}, r"swap_refuse|swap_both|refused_clear", "swap_refused"),
    ({"csr"}, r"swap", "swap_registers"),
]

# Last words of a name that mark control logic
CONTROL_WORDS = {
    "valid", "ready", "fire", "commit", "state", "parse", "busy", "active", "pending",
    "sequencing", "enable", "en", "we", "start", "done", "first", "last", "accept",
    "reject", "rejected", "drop", "take", "push", "pop", "full", "empty", "count", "pointer",
    "reserved", "unread", "drain", "since", "outstanding", "requests", "rst", "clear",
    "hold", "closed", "irq", "idle", "next", "select", "level", "beat", "part", "slot",
    "load", "read", "write", "increment",
}

# Fault operators, in the order they are offered for a line
OPERATORS = [
    "== to !=", "!= to ==", "< to <=", "<= to <", "> to >=", ">= to >",
    "&& to ||", "|| to &&", "+ to -", "- to +", "1'b1 to 1'b0", "1'b0 to 1'b1",
    "drop !", "drop ~", "swap ?: arms", "bound - 1 to - 2", "invert bank",
]

SKIP_STARTS = ("input", "output", "inout", "localparam", "parameter", "typedef", "module",
               "import", "function", "endfunction", "for ", "for(", "`", "$")


def strip_comment(text, in_block):
    """Remove // and /* */ comments; return the code and whether a block comment stays open."""
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return "".join(out), True
            i = end + 2
            in_block = False
        elif text.startswith("//", i):
            break
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def bracket_mask(body):
    """For every character, True when it lies inside [] (a select)."""
    mask = []
    depth = 0
    for char in body:
        if char == "[":
            depth += 1
            mask.append(True)
        elif char == "]":
            mask.append(True)
            depth = max(0, depth - 1)
        else:
            mask.append(depth > 0)
    return mask


def find_assignment(code):
    """Index and length of the first top-level = or <= used as an assignment, or None."""
    depth = 0
    for i, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = code[i - 1] if i > 0 else ""
            after = code[i + 1] if i + 1 < len(code) else ""
            if after == "=":
                return None
            if before == "<":
                return i - 1, 2
            if before in "!>=":
                return None
            return i, 1
    return None


def split_line(code, continued):
    """Split a code line into its target name and the expression that may be mutated."""
    text = code.strip()
    if continued:
        return None, text, "continued"
    if re.match(r"(end\s+)?(else\s+)?if\s*\(", text):
        if re.search(r"begin\s*:\s*\w+\s*$", text):
            return None, "", "generate"
        return None, text, "condition"
    if text.startswith("case") or text.startswith("return"):
        return None, text, "condition"
    port = re.match(r"\.(\w+)\s*\((.*)\)\s*,?\s*$", text)
    if port:
        return port.group(1), port.group(2), "port"
    label = re.match(r"([\w, ]+|default)\s*:\s*(?!begin)(?=\S)", text)
    if label and not text.startswith("assign"):
        text = text[label.end():]
    if text.startswith("assign"):
        text = text[len("assign"):].strip()
    found = find_assignment(text)
    if found is None:
        return None, "", "other"
    index, length = found
    return text[:index].strip(), text[index + length:], "assignment"


def last_word(name):
    """Last underscore word of a target name, without i_, o_, _r and _nxt."""
    name = re.sub(r"\[[^\]]*\]", "", name).split(".")[-1]
    words = [word for word in name.lower().split("_") if word]
    while words and words[-1] in ("r", "nxt", "n"):
        words.pop()
    return words[-1] if words else ""


def base_name(name):
    return re.sub(r"\[.*", "", name).strip()


def bank_names(body):
    """Start of every name whose last word is bank, with the selects and members before it."""
    starts = []
    for match in re.finditer(r"[A-Za-z_]\w*", body):
        if match.start() > 0 and (body[match.start() - 1].isalnum() or body[match.start() - 1]
                                  in "_'$`"):
            continue
        if body[match.end():match.end() + 1] == "'" or last_word(match.group(0)) != "bank":
            continue
        # Leave out the key of an assignment pattern, which names a field and not a value
        if re.match(r"\s*:(?!:)", body[match.end():]) and re.search(r"(^|[{,])\s*$",
                                                                     body[:match.start()]):
            continue
        start = match.start()
        port = False
        while start > 0 and body[start - 1] == ".":
            if start < 2 or not (body[start - 2].isalnum() or body[start - 2] in "_]"):
                port = True
                break
            start -= 1
            if start > 0 and body[start - 1] == "]":
                depth = 0
                while start > 0:
                    start -= 1
                    depth += {"]": 1, "[": -1}.get(body[start], 0)
                    if depth == 0:
                        break
            while start > 0 and (body[start - 1].isalnum() or body[start - 1] == "_"):
                start -= 1
        if port or (start > 0 and body[start - 1] in "!~"):
            continue
        if start not in starts:
            starts.append(start)
    return starts


def offer(body, mask):
    """Every (operator, start, end, replacement) that applies to the expression."""
    offers = []

    def outside(start, end):
        return not any(mask[start:end])

    def add(operator, pattern, replacement):
        for match in re.finditer(pattern, body):
            if outside(match.start(), match.end()):
                offers.append((operator, match.start(), match.end(), replacement))

    add("== to !=", r"(?<![=!<>])==(?!=)", "!=")
    add("!= to ==", r"!=(?!=)", "==")
    add("< to <=", r"(?<![<])<(?![<=])", "<=")
    add("<= to <", r"(?<![<])<=", "<")
    add("> to >=", r"(?<![>\-=])>(?![>=])", ">=")
    add(">= to >", r"(?<![>])>=", ">")
    add("&& to ||", r"&&", "||")
    add("|| to &&", r"\|\|", "&&")
    add("+ to -", r"(?<=[\w)\]'] )\+(?=\s)", "-")
    add("- to +", r"(?<=[\w)\]'] )-(?=\s)", "+")
    add("1'b1 to 1'b0", r"(?<![\w'])1'b1(?!\w)", "1'b0")
    add("1'b0 to 1'b1", r"(?<![\w'])1'b0(?!\w)", "1'b1")
    add("drop !", r"!(?!=)", "")
    add("drop ~", r"~(?![\^&|])", "")

    # Swap the arms of a single top-level ?: that makes up the whole expression
    depth = 0
    marks = []
    for i, char in enumerate(body):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in "?:":
            marks.append((char, i))
    if [mark for mark, _ in marks] == ["?", ":"]:
        question, colon = marks[0][1], marks[1][1]
        tail = body.rstrip()
        end = len(tail) - 1 if tail.endswith(";") else len(tail)
        first = body[question + 1:colon].strip()
        second = body[colon + 1:end].strip()
        if first and second and first != second:
            offers.append(("swap ?: arms", question, end, f"? {second} : {first}"))

    add("bound - 1 to - 2", r"-\s*1\)", "- 2)")

    # Invert a bank name, also inside a select, on a line that offers nothing else
    if not offers:
        for start in bank_names(body):
            offers.append(("invert bank", start, start, "~"))
    order = {name: index for index, name in enumerate(OPERATORS)}
    offers.sort(key=lambda item: (order[item[0]], item[1]))
    return offers


def declared_one_bit(lines):
    """Names declared as a single logic bit (flags, enables, valids)."""
    names = set()
    for line in lines:
        match = re.match(r"\s*(?:(?:input|output)\s+)?logic\s+(\w+)\s*(?:\[[^\]]*\])?\s*[;,]?\s*$",
                         line)
        if match:
            names.add(match.group(1))
    return names


def branch_lines(lines, number):
    """Lines of the branch that the condition on line number guards."""
    indent = len(lines[number - 1]) - len(lines[number - 1].lstrip())
    branch = []
    for line in lines[number:]:
        if line.strip() and len(line) - len(line.lstrip()) <= indent:
            break
        branch.append(line.strip())
    return branch


def changed_lines(path, revision):
    """Line numbers of path that were added or changed since a git revision."""
    # A file that the revision does not hold is new in every line
    present = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"], cwd=ROOT,
                             capture_output=True, check=False)
    if present.returncode != 0:
        with open(os.path.join(ROOT, path)) as handle:
            return set(range(1, len(handle.read().split("\n")) + 1))
    result = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    numbers = set()
    for line in result.stdout.splitlines():
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk:
            start, length = int(hunk.group(1)), int(hunk.group(2) or "1")
            numbers.update(range(start, start + length))
    return numbers


def candidates(path, unit):
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    flags = declared_one_bit(lines)
    found = []
    in_block = False
    in_checks = False
    continued = False
    statement_target = None
    statement_class = None
    reset_indent = None
    skipping = False
    in_header = False
    for number, raw in enumerate(lines, 1):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        if stripped.startswith(("`ifndef SYNTHESIS", "`ifdef FORMAL")):
            in_checks = True
            continue
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if not stripped:
            continue

        # Skip lines of constants only, such as the continued condition of an elaboration check
        words = [word for word in re.findall(r"[A-Za-z_]\w*", stripped)
                 if word not in ("if", "else", "begin", "end", "assign", "return")]
        if words and all(word.upper() == word for word in words):
            continue

        # Skip the module header up to the end of its port list
        if stripped.startswith("module"):
            in_header = True
        if in_header:
            in_header = not re.match(r"\)\s*;", stripped)
            continue

        # Track the reset branch by its indentation
        indent = len(code) - len(code.lstrip())
        if reset_indent is not None and indent <= reset_indent and stripped.startswith("end"):
            reset_indent = None
        in_reset = reset_indent is not None
        if re.match(r"if\s*\(\s*!i_rst_n\b", stripped):
            reset_indent = indent

        was_continued = continued
        continued = not re.search(r"(;|\bbegin(\s*:\s*\w+)?|\bend\w*|:|\belse)\s*$", stripped)
        if not was_continued:
            skipping = stripped.startswith(SKIP_STARTS) or "$error" in stripped
        if skipping:
            continue

        target, body, kind = split_line(code, was_continued)
        if not was_continued:
            statement_target, statement_class = target, None
        if not body:
            continue
        mask = bracket_mask(body)
        offers = offer(body, mask)
        if not offers:
            continue

        # Control or data
        if was_continued and statement_class:
            line_class = statement_class
        elif in_reset:
            line_class = "control"
        elif statement_target:
            name = base_name(statement_target)
            one_bit = "." not in statement_target and name in flags
            root = re.sub(r"_(r|nxt)$", "", name)
            counter = re.search(rf"\b{re.escape(root)}(_r|_nxt)?\b\s*[+-]\s*(1'b1|\w*'\(1\)|1(?!\w))",
                                body)
            line_class = "control" if (last_word(statement_target) in CONTROL_WORDS or one_bit
                                       or counter) else "data"
        else:
            names = re.findall(r"\b[a-z]\w*\b", re.sub(r"'\w+", "", body))
            words = {word for name in names for word in name.split("_")}
            tests_flag = any(name in flags for name in names)
            line_class = "control" if (words & CONTROL_WORDS or tests_flag) else "data"
        if not was_continued:
            statement_class = line_class

        # Pick the fault from the offers by the line number
        operator, start, end, replacement = offers[number % len(offers)]
        prefix_length = code.index(body) if body in code else None
        if prefix_length is None:
            continue
        new_code = code[:prefix_length + start] + replacement + code[prefix_length + end:]
        old_text = raw.strip()
        new_text = (new_code + raw[len(code):]).strip() if raw.startswith(code) else None
        if new_text is None or new_text == old_text:
            continue
        context = old_text
        if kind == "condition" and stripped.endswith("begin"):
            context += " " + " ".join(branch_lines(lines, number))
        found.append({"unit": unit, "file": path, "line": number, "class": line_class,
                      "old": old_text, "new": new_text, "operator": operator,
                      "context": context})
    return found


def collect(changed_since=None, units=None):
    """Candidate lines of every file, only those changed since a revision when one is given,
    and only those of the named units when units are given."""
    pool = []
    for path, unit in FILES:
        if units and unit not in units:
            continue
        rows = candidates(path, unit)
        if changed_since:
            changed = changed_lines(path, changed_since)
            rows = [row for row in rows if row["line"] in changed]
        pool.extend(rows)
    return pool


def pick_test(unit, text, registry):
    test = UNIT_TESTS[unit]
    for units, pattern, keyword_test in KEYWORD_TESTS:
        if unit in units and re.search(pattern, text):
            test = keyword_test
            break
    if not registry.get(test):
        sys.exit(f"draw: test {test} of unit {unit} is not a CI test in dv/tests.list")
    return test


def read_registry():
    """Whether each registered test runs in CI, by name, from the test runner's reader."""
    return {test["name"]: test["ci"] for test in read_tests(os.path.join(ROOT, "dv", "tests.list"))}


def shuffle(rows, seed):
    """Order rows with shuf, fed a fixed random source so that the draw repeats."""
    keys = [f"{row['file']}:{row['line']}" for row in rows]
    result = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$1")', "shuf", seed],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    by_key = {key: row for key, row in zip(keys, rows)}
    return [by_key[key] for key in result.stdout.split()]


def spread(rows, count, existing=()):
    """Take rows in shuffled order, at most one per unit per round, counting rows already held."""
    picked = []
    held = list(existing)
    cap = 1
    while len(picked) < count and len(picked) < len(rows):
        for row in rows:
            if len(picked) == count:
                break
            if row in picked:
                continue
            if sum(1 for other in held + picked if other["unit"] == row["unit"]) < cap:
                picked.append(row)
        cap += 1
    return picked


def digest():
    hasher = hashlib.sha256()
    for path, _ in FILES:
        with open(os.path.join(ROOT, path), "rb") as handle:
            hasher.update(path.encode() + b"\0" + handle.read())
    return hasher.hexdigest()[:16]


def draw(seed, per_class, changed_since=None):
    registry = read_registry()
    pool = collect(changed_since)
    chosen = []
    counts = {}
    for line_class in ("control", "data"):
        rows = [row for row in pool if row["class"] == line_class]
        counts[line_class] = len(rows)
        chosen.extend(spread(shuffle(rows, seed), per_class))
    chosen.sort(key=lambda row: (UNITS.index(row["unit"]), row["file"], row["line"]))
    for number, row in enumerate(chosen, 1):
        row["id"] = f"M{number:02d}"
        row["test"] = pick_test(row["unit"], row["context"], registry)
        row["waiver"] = "-"
    return chosen, counts, pool


def render(chosen, counts, seed):
    lines = [
        "# Mutation table of Ophiuroid-BDT",
        "#",
        "# Every row is a deliberate test bug: a one-line fault that run.py plants only in a",
        "# copy of the project under build/mutants/, never in the product RTL. A test must fail",
        "# on each of them.",
        "#",
        f"# Drawn by dv/mutants/draw.py with shuf --random-source=<(yes {seed}), "
        f"{counts['control']} control",
        f"# and {counts['data']} data candidate lines, RTL digest {digest()}.",
        "# Rows are only added by later draws. A row leaves only if its line is gone or it does",
        "# not build. The waiver column holds -, 'waived: reason' for a survivor accepted without a",
        "# proof (at most two rows), or 'eqy: reason' for a fault that run.py proves equivalent.",
        "\t".join(COLUMNS),
    ]
    for row in chosen:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    return "\n".join(lines) + "\n"


def read_rows(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def add_rows(path, seed, per_class, changed_since=None, units=None):
    """Draw rows for the classes that have fallen short, without touching the rows held."""
    registry = read_registry()
    held = read_rows(path)
    taken = {(row["file"], row["old"]) for row in held}
    pool = collect(changed_since, units)
    added = []
    # Never reuse the id of a row that left, which a comment still names
    with open(path) as handle:
        used = [int(number) for number in re.findall(r"\bM(\d+)\b", handle.read())]
    next_id = max(used) + 1 if used else 1
    for line_class in ("control", "data"):
        have = [row for row in held if row["class"] == line_class]
        rows = [row for row in pool
                if row["class"] == line_class and (row["file"], row["old"]) not in taken]
        # Spread over the changed lines by the rows already on them
        spread_over = have
        if changed_since:
            spread_over = [row for row in have
                           if int(row["line"]) in changed_lines(row["file"], changed_since)]
        for row in spread(shuffle(rows, seed), per_class - len(have), spread_over):
            row["id"] = f"M{next_id:02d}"
            row["test"] = pick_test(row["unit"], row["context"], registry)
            row["waiver"] = "-"
            next_id += 1
            added.append(row)
    if added:
        scope = f", lines changed since {changed_since}" if changed_since else ""
        if units:
            scope += f", units {' '.join(units)}"
        with open(path, "a") as handle:
            handle.write(f"# Added by a later draw{scope}, RTL digest {digest()}\n")
            for row in added:
                handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    return added


def drawn_columns(text):
    """Rows without the test and waiver columns, which are kept up after the draw."""
    rows = []
    for line in text.splitlines():
        if line and not line.startswith("#"):
            rows.append(line.split("\t")[:COLUMNS.index("test")])
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="y", help="text repeated by yes as shuf's random source")
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--list", action="store_true", help="print every candidate line and stop")
    parser.add_argument("--force", action="store_true", help="overwrite an existing table")
    parser.add_argument("--add", action="store_true",
                        help="append rows for classes that have fewer rows than --per-class")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only lines added or changed since this git revision")
    parser.add_argument("--unit", action="append", default=[],
                        help="with --add, draw only from the lines of this unit; give it again "
                        "for more")
    parser.add_argument("--output", default=os.path.join(ROOT, TABLE))
    args = parser.parse_args()

    if args.add:
        added = add_rows(args.output, args.seed, args.per_class, args.changed_since, args.unit)
        for row in added:
            print(f"draw: added {row['id']} {row['class']:7} {row['file']}:{row['line']} "
                  f"-> {row['test']}")
        print(f"draw: {len(added)} rows added to {args.output}")
        return 0

    chosen, counts, pool = draw(args.seed, args.per_class, args.changed_since)
    if args.list:
        for row in pool:
            print(f"{row['class']:7} {row['unit']:6} {row['file']}:{row['line']}  "
                  f"{row['operator']:16} {row['old']}  =>  {row['new']}")
        print(f"draw: {counts['control']} control and {counts['data']} data candidates")
        return 0

    print(f"draw: {counts['control']} control and {counts['data']} data candidate lines")
    for row in chosen:
        print(f"draw: {row['id']} {row['class']:7} {row['file']}:{row['line']} -> {row['test']}")
    text = render(chosen, counts, args.seed)
    if os.path.exists(args.output) and not args.force:
        held = open(args.output).read()
        same = drawn_columns(held) == drawn_columns(text)
        print(f"draw: {args.output} exists and its drawn columns "
              f"{'match' if same else 'differ from'} this draw, left as it is")
        if not same and f"digest {digest()}" not in held:
            print(f"draw: the RTL digest is now {digest()}, so the RTL has changed since the "
                  "table was drawn")
        return 0 if same else 1
    with open(args.output, "w") as handle:
        handle.write(text)
    print(f"draw: wrote {len(chosen)} rows to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
