#!/usr/bin/env python3
# Second sensor channel reference model

import argparse
import bisect
import collections
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import oph_model as model  # noqa: E402

# Record buffer and record layout
CH2_ENTRIES = 32
CH2_BEATS = 2
CH2_FEATURES = CH2_BEATS * 8
CH2_INVALID_MASK = (1 << CH2_FEATURES) - 1
AXIS_W = 24
AXIS_MASK = (1 << AXIS_W) - 1

# Registers
CH2_CTRL = 0xB00
CH2_TOL_X = 0xB04
CH2_TOL_Y = 0xB08
CH2_AGE = 0xB0C
CH2_STATUS = 0xB10
REGISTERS = {"CH2_CTRL": CH2_CTRL, "CH2_TOL_X": CH2_TOL_X, "CH2_TOL_Y": CH2_TOL_Y,
             "CH2_AGE": CH2_AGE, "CH2_STATUS": CH2_STATUS}
CTRL_ENABLE = 0x1
CTRL_BEAT_SHIFT = 8
CTRL_BEAT_MASK = 0x7
CTRL_MASK = CTRL_ENABLE | CTRL_BEAT_MASK << CTRL_BEAT_SHIFT
BEAT_MAX = model.BEATS_PER_EVENT - CH2_BEATS
AGE_MASK = 0xFFFF
AGE_RESET = AGE_MASK
STATUS_ENTRIES_MASK = 0x3F

# Counters and interrupt cause
COUNTER_BASE = 0x080
COUNT_CLEAR = 0x060
COUNTER_MAX = 0xFFFFFFFF
COUNTER_WRAPS = ("matched",)
COUNTER_INDEX = {"matched": 18, "missed": 19, "expired": 20, "discarded": 21, "dropped": 22,
                 "framing": 23}
COUNTER_NAMES = ("matched", "missed", "expired", "discarded", "dropped", "framing")
IRQ_STATUS = 0x040
IRQ_CH2 = 1 << 13
COUNT_DELAY = 2

# Record ends, in the order of the specification's table
END_DROPPED = 0
END_FRAMING = 1
END_MATCHED = 2
END_DISCARDED = 3
END_EXPIRED = 4
END_NAMES = ("dropped", "framing", "matched", "discarded", "expired")

# Event outcomes as the ingest model gives them
OUTCOME_CODES = {name: code for code, name in enumerate(model.OUTCOME_NAMES)}

# Cycles of a match after the first beat F
COMPARE_DELAY = 2
HOLD_FIRST = 1
HOLD_LAST = 3
END_EARLIEST = 4


def progress(message):
    print(f"oph_pair: {message}", file=sys.stderr, flush=True)


def counter_address(name):
    return COUNTER_BASE + 4 * COUNTER_INDEX[name]


def register_address(name):
    if isinstance(name, int):
        return name
    text = str(name).upper()
    if text in REGISTERS:
        return REGISTERS[text]
    return int(text, 0)


class Registers:
    """CH2_CTRL, CH2_TOL_X, CH2_TOL_Y and CH2_AGE as they stand after reset."""

    def __init__(self):
        self.ctrl = 0
        self.tol_x = 0
        self.tol_y = 0
        self.age = AGE_RESET

    def copy(self):
        other = Registers()
        other.ctrl, other.tol_x, other.tol_y, other.age = (self.ctrl, self.tol_x, self.tol_y,
                                                           self.age)
        return other

    @property
    def enable(self):
        return bool(self.ctrl & CTRL_ENABLE)

    @property
    def beat(self):
        return self.ctrl >> CTRL_BEAT_SHIFT & CTRL_BEAT_MASK

    @staticmethod
    def merge(old, data, strobe):
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return (old & ~mask | data & mask) & 0xFFFFFFFF

    def write(self, address, data, strobe=0xF):
        """One register write as the block takes it; other addresses are left alone."""
        address = register_address(address) & ~0x3
        if address == CH2_CTRL:
            value = self.merge(self.ctrl, data, strobe) & CTRL_MASK
            if (value >> CTRL_BEAT_SHIFT & CTRL_BEAT_MASK) > BEAT_MAX:
                value = value & ~(CTRL_BEAT_MASK << CTRL_BEAT_SHIFT) | BEAT_MAX << CTRL_BEAT_SHIFT
            self.ctrl = value
        elif address == CH2_TOL_X:
            self.tol_x = self.merge(self.tol_x, data, strobe) & AXIS_MASK
        elif address == CH2_TOL_Y:
            self.tol_y = self.merge(self.tol_y, data, strobe) & AXIS_MASK
        elif address == CH2_AGE:
            self.age = self.merge(self.age, data, strobe) & AGE_MASK

    def read(self, address):
        address = register_address(address) & ~0x3
        return {CH2_CTRL: self.ctrl, CH2_TOL_X: self.tol_x, CH2_TOL_Y: self.tol_y,
                CH2_AGE: self.age}.get(address, 0)


# Inputs of the model

MainEvent = collections.namedtuple("MainEvent", ("first", "decide", "outcome", "coord"))
MainEvent.__doc__ = """One main-stream event: first and deciding beat cycles (decide None while
the event is open), its outcome code and its 48-bit coordinate."""

Record = collections.namedtuple("Record", ("beats", "coord", "features", "invalid"))
Record.__doc__ = """One framed unit of the ch2 stream: the cycle of every beat, TLAST on the
last one, the coordinate of its first beat, 16 features and their invalid flags."""

Write = collections.namedtuple("Write", ("cycle", "address", "data", "strobe"))
Write.__doc__ = """A CH2_* register write whose BVALID rises in the cycle given."""


def make_write(cycle, register, data, strobe=0xF):
    return Write(int(cycle), register_address(register), int(data) & 0xFFFFFFFF, int(strobe) & 0xF)


def coord_xy(coord):
    coord = int(coord) & model.COORD_MASK
    return coord & AXIS_MASK, coord >> AXIS_W & AXIS_MASK


def make_coord(x, y):
    return (int(y) & AXIS_MASK) << AXIS_W | (int(x) & AXIS_MASK)


def in_window(event_coord, record_coord, tol_x, tol_y):
    ex, ey = coord_xy(event_coord)
    rx, ry = coord_xy(record_coord)
    return abs(ex - rx) <= tol_x and abs(ey - ry) <= tol_y


class _Held:
    """A record that holds an entry."""

    def __init__(self, index, first):
        self.index = index
        self.first = first
        self.last = None
        self.selected = False
        self.due = False
        self.end = None


def pair(events, records, writes=(), registers=None, end_cycle=None):
    """Cycle model of the record buffer and the match.

    events are MainEvent tuples in stream order, records Record tuples in stream order and
    writes Write tuples, each in the cycle its BVALID rises. registers is the Registers state
    before the first cycle (reset values when None) and is left as it stands at the end. The
    model runs to end_cycle, or until every input has been taken and every record has ended
    or waits with nothing left to end it.

    Returns a dict: "events", one dict per event with ran (the match ran), enable, beat,
    tol_x, tol_y, record (the index of the selected record or -1), matched and missed;
    "records", one dict per record with first, last, entry, end (a code of END_NAMES or
    None), end_cycle and event (the event that selected it or -1); "counts", the cycle of
    every counter increment by name; "cause", the cycles that set the CH2 cause; "entries",
    the number of records holding an entry in each cycle from "start"; and "registers".
    """
    registers = Registers() if registers is None else registers
    events = [MainEvent(int(e.first), None if e.decide is None else int(e.decide), int(e.outcome),
                        int(e.coord) & model.COORD_MASK) for e in events]
    records = [Record([int(c) for c in r.beats], int(r.coord) & model.COORD_MASK,
                      [int(f) for f in r.features], int(r.invalid) & CH2_INVALID_MASK)
               for r in records]
    writes = sorted(writes, key=lambda w: w.cycle)

    # Beats of the ch2 stream, one per cycle at most
    beat_at = {}
    for index, record in enumerate(records):
        if not record.beats:
            raise ValueError(f"record {index} has no beats")
        for k, cycle in enumerate(record.beats):
            if cycle in beat_at:
                raise ValueError(f"two ch2 beats in cycle {cycle}")
            if k and cycle <= record.beats[k - 1]:
                raise ValueError(f"record {index} beat {k} is not after the one before")
            beat_at[cycle] = (index, k)
    first_at = {}
    for index, event in enumerate(events):
        if event.first in first_at:
            raise ValueError(f"two main-stream events start in cycle {event.first}")
        if event.decide is not None and event.decide < event.first:
            raise ValueError(f"event {index} is decided before its first beat")
        first_at[event.first] = index
    writes_at = collections.defaultdict(list)
    for write in writes:
        writes_at[write.cycle].append(write)

    cycles = list(beat_at) + list(first_at) + [w.cycle for w in writes]
    event_info = [{"ran": False, "enable": False, "beat": 0, "tol_x": 0, "tol_y": 0,
                   "record": -1, "matched": False, "missed": False} for _ in events]
    record_info = [{"first": r.beats[0], "last": None, "entry": False, "end": None,
                    "end_cycle": None, "event": -1} for r in records]
    counts = {name: [] for name in COUNTER_NAMES}
    cause = []
    if not cycles:
        return {"events": event_info, "records": record_info, "counts": counts, "cause": cause,
                "entries": [], "start": 0, "registers": registers}
    start = min(cycles)
    last_input = max(max(cycles), max((e.decide or 0) for e in events) if events else 0)
    limit = end_cycle if end_cycle is not None else last_input + AGE_MASK + 16

    inputs = sorted(set(cycles))
    held = []
    arriving = {}
    hold_until = -1
    compares = {}
    ends_at = collections.defaultdict(list)
    missed_at = collections.defaultdict(list)
    entries = []

    def finish(entry, kind, cycle):
        entry.end = cycle
        info = record_info[entry.index]
        info["end"] = kind
        info["end_cycle"] = cycle
        counts[END_NAMES[kind]].append(cycle)
        if kind in (END_DROPPED, END_FRAMING):
            cause.append(cycle)

    cycle = start
    while cycle <= limit:
        # Register writes in effect from their BVALID cycle
        for write in writes_at.get(cycle, ()):
            registers.write(write.address, write.data, write.strobe)
        enable = registers.enable

        # Records arriving: ENABLE low in a cycle after the first beat drops them
        if not enable:
            for index in sorted(arriving):
                entry = arriving.pop(index)
                finish(entry, END_DROPPED, cycle)

        # Beat on the ch2 stream
        if cycle in beat_at:
            index, k = beat_at[cycle]
            record = records[index]
            tlast = k == len(record.beats) - 1
            if k == 0:
                if not enable or len(held) >= CH2_ENTRIES:
                    finish(_Held(index, cycle), END_DROPPED, cycle)
                else:
                    entry = _Held(index, cycle)
                    held.append(entry)
                    record_info[index]["entry"] = True
                    if tlast:
                        finish(entry, END_FRAMING, cycle)
                    else:
                        arriving[index] = entry
            elif index in arriving:
                entry = arriving.pop(index)
                if tlast and k == CH2_BEATS - 1:
                    entry.last = cycle
                    record_info[index]["last"] = cycle
                else:
                    finish(entry, END_FRAMING, cycle)

        # Match of an event whose first beat is in this cycle, with its settings of this cycle
        if cycle in first_at:
            index = first_at[cycle]
            event = events[index]
            info = event_info[index]
            info["enable"] = enable
            if event.outcome != model.OUTCOME_OVERRUN and enable:
                info["ran"] = True
                info["beat"] = registers.beat
                info["tol_x"] = registers.tol_x
                info["tol_y"] = registers.tol_y
                hold_until = cycle + HOLD_LAST
                compares[cycle + COMPARE_DELAY] = index
                if event.outcome == model.OUTCOME_ACCEPTED and event.decide is not None:
                    missed_at[event.decide].append(index)

        # Compare at F + 2 against records whose last beat is by F + 1
        if cycle in compares:
            index = compares.pop(cycle)
            event = events[index]
            info = event_info[index]
            candidates = [entry for entry in held
                          if entry.last is not None and entry.last <= cycle - 1
                          and entry.end is None and not entry.selected
                          and in_window(event.coord, records[entry.index].coord, info["tol_x"],
                                        info["tol_y"])]
            if candidates:
                chosen = min(candidates, key=lambda entry: entry.first)
                chosen.selected = True
                info["record"] = chosen.index
                record_info[chosen.index]["event"] = index
                if event.decide is not None:
                    first = cycle - COMPARE_DELAY
                    kind = END_MATCHED if event.outcome == model.OUTCOME_ACCEPTED \
                        else END_DISCARDED
                    ends_at[max(first + END_EARLIEST, event.decide + 1)].append((chosen, kind))
                    info["matched"] = kind == END_MATCHED

        # Selected records end with their event
        for entry, kind in ends_at.pop(cycle, ()):
            finish(entry, kind, cycle)

        # Events that found no record
        for index in missed_at.pop(cycle, ()):
            if event_info[index]["record"] < 0:
                event_info[index]["missed"] = True
                counts["missed"].append(cycle)

        # Expiry, held in the three cycles after a match's first beat
        held_now = hold_until - HOLD_LAST + HOLD_FIRST <= cycle <= hold_until
        for entry in held:
            if entry.last is None or entry.end is not None or entry.selected:
                continue
            if cycle > entry.last and (cycle - entry.last - 1 >= registers.age or not enable):
                entry.due = True
            if entry.due and not held_now:
                finish(entry, END_EXPIRED, cycle)

        # Entries held in this cycle, freed for the next one
        entries.append(len(held))
        held = [entry for entry in held if entry.end is None]

        # Stop once nothing is left to happen but records selected by open events
        quiet = not compares and not ends_at and not missed_at and not arriving
        if end_cycle is None and cycle >= last_input and quiet \
                and all(entry.selected for entry in held):
            break

        # Skip cycles in which nothing can happen
        if quiet and not held and cycle > hold_until:
            k = bisect.bisect_right(inputs, cycle)
            if k == len(inputs):
                break
            skip = min(inputs[k], limit + 1) - cycle - 1
            entries.extend([0] * skip)
            cycle += skip
        cycle += 1

    return {"events": event_info, "records": record_info, "counts": counts, "cause": cause,
            "entries": entries, "start": start, "registers": registers}


# Results

def counters_at(result, cycle):
    """Counters 18 to 23 as software reads them in a cycle, by name."""
    return {name: sum(1 for c in result["counts"][name] if c + COUNT_DELAY <= cycle)
            for name in COUNTER_NAMES}


def counter_step(name, value, count=1):
    """A counter after count increments in one cycle: CH2_MATCHED wraps, the others
    saturate."""
    if name in COUNTER_WRAPS:
        return (value + count) & COUNTER_MAX
    return min(value + count, COUNTER_MAX)


def clear_cycles(writes, name):
    """BVALID cycles of the COUNT_CLEAR writes that clear one counter."""
    bit = 1 << COUNTER_INDEX[name]
    return sorted({w.cycle for w in writes
                   if register_address(w.address) & ~0x3 == COUNT_CLEAR
                   and Registers.merge(0, w.data, w.strobe) & bit})


def counter_value(result, name, cycle, start=0, since=None, writes=()):
    """A counter as a read sees it in a cycle, from the value start that it held in cycle
    since, with the COUNT_CLEAR writes among writes. An increment shows COUNT_DELAY cycles
    after the cycle in which it happens, and one that shows in the BVALID cycle of a clear
    is kept, so the counter reads 1 afterwards."""
    low = float("-inf") if since is None else since
    steps = collections.Counter(c + COUNT_DELAY for c in result["counts"][name]
                                if low < c + COUNT_DELAY <= cycle)
    clears = {c for c in clear_cycles(writes, name) if low < c <= cycle}
    value = start
    for t in sorted(set(steps) | clears):
        if t in clears:
            value = 0
        if t in steps:
            value = counter_step(name, value, steps[t])
    return value


def final_counters(result):
    return {name: len(result["counts"][name]) for name in COUNTER_NAMES}


def cause_at(result, cycle):
    return any(c + COUNT_DELAY <= cycle for c in result["cause"])


def entries_read(result, handshake):
    """CH2_STATUS.ENTRIES of a read whose address handshake is in the cycle given."""
    index = handshake - result["start"]
    entries = result["entries"]
    if index < 0:
        return 0
    return entries[index] if index < len(entries) else 0


def last_change(result):
    """The last cycle in which a counter or the cause changes, or None."""
    cycles = [c for name in COUNTER_NAMES for c in result["counts"][name]] + result["cause"]
    return max(cycles) + COUNT_DELAY if cycles else None


def check_totals(result):
    """Every record ended once, and accepted events whose match ran are matched plus missed."""
    ended = sum(1 for r in result["records"] if r["end"] is not None)
    totals = final_counters(result)
    by_end = sum(totals[END_NAMES[k]] for k in range(len(END_NAMES)))
    if by_end != ended:
        raise AssertionError(f"{ended} records ended, the counters hold {by_end}")
    ran_accepted = sum(1 for e in result["events"] if e["matched"] or e["missed"])
    if ran_accepted != totals["matched"] + totals["missed"]:
        raise AssertionError("matched and missed do not add up to the accepted events")
    return totals


def merge(events, records, result):
    """Events with the features of their selected records, or those features invalid."""
    merged = np.array(events, dtype=model.EVENT_DTYPE, copy=True)
    for index, info in enumerate(result["events"]):
        if not info["ran"]:
            continue
        low = 8 * info["beat"]
        bits = np.uint64(CH2_INVALID_MASK) << np.uint64(low)
        invalid = int(merged["invalid"][index]) & ~int(bits)
        if info["record"] >= 0:
            record = records[info["record"]]
            merged["feature"][index, low:low + CH2_FEATURES] = np.asarray(record.features,
                                                                          dtype=np.int16)
            invalid |= (int(record.invalid) & CH2_INVALID_MASK) << low
        else:
            invalid |= int(bits)
        merged["invalid"][index] = np.uint64(invalid)
    return merged


def matched_flags(result):
    """MATCHED of every event: set when accepted with a selected record."""
    return np.array([int(info["matched"]) for info in result["events"]], dtype=np.uint8)


# Record file

def _hex_features(features):
    value = 0
    for j, f in enumerate(features):
        value |= (int(f) & 0xFFFF) << (16 * j)
    return f"{value:0{4 * CH2_FEATURES}x}"


def _read_features(text):
    value = int(text, 16)
    return [model._signed(value >> (16 * j) & 0xFFFF, 16) for j in range(CH2_FEATURES)]


def write_record_file(path, events=(), records=(), writes=()):
    with open(path, "w") as handle:
        handle.write("# event FIRST DECIDE OUTCOME\n")
        for event in events:
            decide = -1 if event.decide is None else event.decide
            handle.write(f"event {event.first} {decide} {model.OUTCOME_NAMES[event.outcome]}\n")
        handle.write("# record CYCLES COORD INVALID FEATURES\n")
        for record in records:
            cycles = ",".join(str(c) for c in record.beats)
            handle.write(f"record {cycles} {record.coord:012x} {record.invalid:04x} "
                         f"{_hex_features(record.features)}\n")
        handle.write("# write CYCLE REGISTER VALUE STROBE\n")
        names = {address: name for name, address in REGISTERS.items()}
        for write in writes:
            name = names.get(write.address, f"0x{write.address:03x}")
            handle.write(f"write {write.cycle} {name} 0x{write.data:08x} {write.strobe:x}\n")


def read_record_file(path):
    """Events, records and writes of a ch2 record file."""
    events = []
    records = []
    writes = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            kind = words[0]
            try:
                if kind == "event" and len(words) == 4:
                    outcome = OUTCOME_CODES[words[3]] if words[3] in OUTCOME_CODES \
                        else int(words[3])
                    decide = int(words[2])
                    events.append(MainEvent(int(words[1]), None if decide < 0 else decide,
                                            outcome, 0))
                elif kind == "record" and len(words) == 5:
                    beats = [int(c) for c in words[1].split(",")]
                    if len(words[4]) != 4 * CH2_FEATURES:
                        raise ValueError(f"{4 * CH2_FEATURES} feature digits expected")
                    records.append(Record(beats, int(words[2], 16), _read_features(words[4]),
                                          int(words[3], 16)))
                elif kind == "write" and len(words) in (4, 5):
                    strobe = int(words[4], 16) if len(words) == 5 else 0xF
                    writes.append(make_write(int(words[1]), words[2], int(words[3], 0), strobe))
                else:
                    raise ValueError(f"unknown line '{line.strip()}'")
            except (KeyError, ValueError) as error:
                raise ValueError(f"{path}:{number}: {error}") from None
    return events, records, writes


def with_coords(main_events, events):
    """The MainEvent tuples with the coordinates of an event array."""
    return [e._replace(coord=int(c)) for e, c in zip(main_events, events["coord"])]


def draw_records(seed, events, lead=40, spacing=model.EVENT_SLOT_CYCLES, beat=3, tol_x=4, tol_y=4,
                 missing=0.1, invalid_fraction=0.05):
    """Main events at one per spacing cycles, all accepted, and a record for each one that
    leads it by lead cycles, within the window, except a fraction that is missing."""
    rng = np.random.default_rng(seed)
    count = len(events)
    first = lead + 8
    main = [MainEvent(first + spacing * i, first + spacing * i + model.BEATS_PER_EVENT - 1,
                      model.OUTCOME_ACCEPTED, int(events["coord"][i])) for i in range(count)]
    records = []
    for i, event in enumerate(main):
        if rng.random() < missing:
            continue
        x, y = coord_xy(event.coord)
        x = int(np.clip(x + rng.integers(-tol_x, tol_x + 1), 0, AXIS_MASK))
        y = int(np.clip(y + rng.integers(-tol_y, tol_y + 1), 0, AXIS_MASK))
        last = event.first - lead
        features = rng.integers(model.FEATURE_MIN, model.FEATURE_MAX + 1, CH2_FEATURES)
        flags = rng.random(CH2_FEATURES) < invalid_fraction
        invalid = sum(1 << j for j in range(CH2_FEATURES) if flags[j])
        records.append(Record([last - 1, last], make_coord(x, y), [int(f) for f in features],
                              invalid))
    writes = [make_write(0, CH2_TOL_X, tol_x), make_write(1, CH2_TOL_Y, tol_y),
              make_write(2, CH2_AGE, max(lead, 1)),
              make_write(3, CH2_CTRL, CTRL_ENABLE | beat << CTRL_BEAT_SHIFT)]
    return main, records, writes


# Command line

def _command_merge(args):
    events = model.read_events(args.events)
    main, records, writes = read_record_file(args.records)
    if len(main) != len(events):
        raise ValueError(f"{args.records} times {len(main)} events, {args.events} holds "
                         f"{len(events)}")
    progress(f"pairing {len(events)} events with {len(records)} records and {len(writes)} "
             f"register writes")
    start = time.monotonic()
    result = pair(with_coords(main, events), records, writes)
    totals = check_totals(result)
    merged = merge(events, records, result)
    model.write_events(args.out, merged)
    if args.summary:
        with open(args.summary, "w") as handle:
            for index, info in enumerate(result["events"]):
                handle.write(f"{index} {int(info['ran'])} {info['record']} "
                             f"{int(info['matched'])}\n")
    progress(f"wrote {args.out} in {time.monotonic() - start:.1f} s")
    print("counters " + " ".join(f"{name} {totals[name]}" for name in COUNTER_NAMES))
    return 0


def _command_draw(args):
    events = model.read_events(args.events)
    progress(f"drawing records for {len(events)} events, seed {args.seed}, lead {args.lead}")
    main, records, writes = draw_records(args.seed, events, args.lead, beat=args.beat,
                                         tol_x=args.tol_x, tol_y=args.tol_y,
                                         missing=args.missing)
    write_record_file(args.out, main, records, writes)
    progress(f"wrote {args.out}: {len(records)} records")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="oph_pair.py",
                                     description="Ophiuroid-BDT second channel model")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("merge", help="merge a ch2 record file into an event file")
    command.add_argument("--events", required=True)
    command.add_argument("--records", required=True)
    command.add_argument("--out", required=True, help="merged event file")
    command.add_argument("--summary", help="one line per event: index, ran, record, matched")
    command.set_defaults(run=_command_merge)

    command = commands.add_parser("draw", help="draw a ch2 record file for an event file")
    command.add_argument("--events", required=True)
    command.add_argument("--seed", type=int, required=True)
    command.add_argument("--out", required=True)
    command.add_argument("--lead", type=int, default=40)
    command.add_argument("--beat", type=int, default=3, choices=range(BEAT_MAX + 1))
    command.add_argument("--tol-x", type=int, default=4)
    command.add_argument("--tol-y", type=int, default=4)
    command.add_argument("--missing", type=float, default=0.1)
    command.set_defaults(run=_command_draw)

    args = parser.parse_args(argv)
    try:
        return args.run(args)
    except (ValueError, OSError, KeyError) as error:
        progress(f"error: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
