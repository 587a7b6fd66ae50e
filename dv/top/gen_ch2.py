#!/usr/bin/env python3
# Second sensor channel test inputs

import os

import numpy as np

import oph_model as model
import oph_pair as pair

# Setups before a piece, as oph_tb_ch2.svh reads them
SETUP_NONE = 0
SETUP_LOAD = 1

# Planned accesses: a write's BVALID comes this many cycles after its handshake, and writes of
# one piece are at least this far apart
WRITE_LATENCY = 2
WRITE_SPACING = 6
READ_SPACING = 6
RESET_CYCLES = 12
LOAD_LEAD = 80

# Registers outside the second channel that the plans write
CTRL = 0x010
CTRL_HOLD = 0x1

# Model cycles between pieces, and cycles after a piece's last activity before its checks
PIECE_GAP = 20000
PIECE_TAIL = 24

EVENT_BEATS = model.BEATS_PER_EVENT
SPACING = model.EVENT_SLOT_CYCLES

# Longest lead with one record and one event per slot. A record of a burst at one per 2
# cycles arrives 6 cycles ahead of the sustained rate, and in the model the lead the buffer
# holds drops by as much. The specification gives 8 cycles per such record, which the
# tests hold to as well.
ENTRY_BOUND = 246
BURST_STEP = SPACING - pair.CH2_BEATS
SPEC_BURST_STEP = 8

# Counters: the clear register, the limit and CH2_AGE of the counter test
COUNT_CLEAR = pair.COUNT_CLEAR
COUNTER_MAX = pair.COUNTER_MAX
COUNTER_AGE = 40

# Sites: coordinates far enough apart that no window of a test reaches a neighbour
SITE_X0 = 40000
SITE_Y0 = 900000
SITE_STEP_X = 1021
SITE_STEP_Y = 517


def site(k, dx=0, dy=0):
    return pair.make_coord(SITE_X0 + SITE_STEP_X * k + dx, SITE_Y0 + SITE_STEP_Y * k + dy)


def ctrl_value(enable, beat):
    return (pair.CTRL_ENABLE if enable else 0) | (beat & pair.CTRL_BEAT_MASK) << \
        pair.CTRL_BEAT_SHIFT


def beat_cycles(at, beats, pauses):
    """Cycles of a unit's beats from its first beat, with idle cycles before some beats."""
    pauses = pauses or {}
    cycles = []
    cycle = at
    for b in range(beats):
        if b:
            cycle += 1 + pauses.get(b, 0)
        cycles.append(cycle)
    return cycles


class Piece:
    def __init__(self, index, setup, first_cycle):
        self.index = index
        self.setup = setup
        self.first_cycle = first_cycle
        self.main = []
        self.records = []
        self.parts = 1
        self.writes = []
        self.reads = []
        self.reset_at = None
        self.offset = None
        self.length = 0
        self.epoch = 0
        self.deposits = {}


class Plan:
    """Pieces of a second-channel test, each played from a planned cycle, and the model's
    view of them: outcomes from the ingest, pairs and counters from the record buffer."""

    def __init__(self, g, inputs, ens):
        self.g = g
        self.inputs = inputs
        self.ens = ens
        self.rng = inputs.rng
        self.lanes = inputs.lanes
        self.pieces = []
        self.units = []
        self.records = []
        self.pool = None
        self.pool_used = 0
        self.record_pool = None
        self.record_pool_used = 0
        self.epoch = 0
        self.merged = None
        self.matched = None
        self.count_checks = []
        self.end_checks = []

    # Pieces
    def piece(self, setup=SETUP_NONE, first_cycle=False):
        piece = Piece(len(self.pieces), setup, first_cycle)
        piece.epoch = self.epoch
        self.pieces.append(piece)
        return piece

    @property
    def current(self):
        return self.pieces[-1]

    def draw_events(self, count):
        if self.pool is None or self.pool_used + count > len(self.pool):
            self.pool = self.inputs.events(max(4096, count), self.ens)
            self.pool_used = 0
        part = self.pool[self.pool_used:self.pool_used + count].copy()
        self.pool_used += count
        return part

    def draw_record_data(self, beat):
        """Features and flags of a record: two beats of a random event, so that some sit on
        thresholds of the features they replace."""
        if self.record_pool is None or self.record_pool_used >= len(self.record_pool):
            self.record_pool = self.inputs.events(4096, self.ens)
            self.record_pool_used = 0
        source = self.record_pool[self.record_pool_used]
        self.record_pool_used += 1
        low = 8 * beat
        features = [int(f) for f in source["feature"][low:low + pair.CH2_FEATURES]]
        invalid = int(source["invalid"]) >> low & pair.CH2_INVALID_MASK
        return features, invalid

    # Traffic
    def event(self, at, coord, beats=EVENT_BEATS, pauses=None, tlast=True):
        """A main-stream unit whose first beat is in cycle at of the piece. TLAST is on its
        last beat, so beats other than 8 give a framing error."""
        piece = self.current
        data = self.draw_events(1)
        data["coord"] = np.uint64(coord)
        cycles = beat_cycles(at, beats, pauses)
        unit = {"piece": piece.index, "cycles": cycles, "event": data, "outcome": None,
                "index": len(self.units), "tlast": tlast}
        if piece.main and cycles[0] <= piece.main[-1]["cycles"][-1]:
            raise SystemExit(f"gen: event at {at} overlaps the one before in piece {piece.index}")
        piece.main.append(unit)
        self.units.append(unit)
        return unit["index"]

    def record(self, at, coord, beats=pair.CH2_BEATS, pauses=None, beat=0, data=None):
        piece = self.current
        features, invalid = data if data is not None else self.draw_record_data(beat)
        cycles = beat_cycles(at, beats, pauses)
        entry = {"piece": piece.index, "cycles": cycles, "coord": int(coord),
                 "features": features, "invalid": invalid, "index": len(self.records),
                 "part": piece.parts - 1}
        if piece.records and cycles[0] <= piece.records[-1]["cycles"][-1]:
            raise SystemExit(f"gen: record at {at} overlaps the one before in piece {piece.index}")
        piece.records.append(entry)
        self.records.append(entry)
        return entry["index"]

    def follow(self):
        """Put the next records of the piece in a ch2 segment of their own, played as a
        request that follows the one before at once."""
        piece = self.current
        if not piece.records or piece.records[-1]["part"] != piece.parts - 1:
            raise SystemExit("gen: a ch2 segment with no records")
        piece.parts += 1

    def write(self, at, register, value, strobe=0xF, slack=0, close=False):
        """A register write whose BVALID rises in cycle at of the piece, or up to slack
        cycles later for a write whose exact cycle the outcome must not depend on. A close
        write follows the one before with no idle cycle on the bus."""
        piece = self.current
        address = pair.register_address(register)
        piece.writes.append({"at": int(at), "address": address, "data": int(value) & 0xFFFFFFFF,
                             "strobe": int(strobe), "load": 0, "slack": int(slack),
                             "close": bool(close)})

    def load(self, at):
        """A direct load of image 0 whose LOAD_CTRL write's BVALID rises in cycle at."""
        self.current.writes.append({"at": int(at), "address": 0x028, "data": 1, "strobe": 0xF,
                                    "load": 1, "slack": 0, "close": False})

    def read(self, at, address, mask=0xFFFFFFFF):
        """A read whose address handshake is in cycle at, checked against the model."""
        self.current.reads.append({"at": int(at), "address": pair.register_address(address),
                                   "mask": int(mask), "value": None})

    def reset(self, at):
        self.current.reset_at = int(at)
        self.epoch += 1

    def deposit(self, values):
        """Counter values that the bench deposits before the piece, by name."""
        for name, value in values.items():
            if name not in pair.COUNTER_NAMES or not 0 <= value <= COUNTER_MAX:
                raise SystemExit(f"gen: no deposit of {value} in counter {name}")
        self.current.deposits.update(values)

    def clear(self, at, names, slack=0):
        """A COUNT_CLEAR write of some CH2 counters whose BVALID rises in cycle at."""
        value = 0
        for name in names:
            value |= 1 << pair.COUNTER_INDEX[name]
        self.write(at, COUNT_CLEAR, value, slack=slack)

    def expect_count(self, name, shows):
        """The model must count one increment of a counter that shows in cycle shows of the
        piece, and no other within 3 cycles of it."""
        self.count_checks.append((self.current.index, name, int(shows)))

    def expect_end(self, record, end):
        """The model must end a record as the specification says."""
        self.end_checks.append((record, end))

    def setup_registers(self, at, tol_x, tol_y, age, enable=True, beat=0):
        """The four registers at planned cycles; returns the cycle after the last write."""
        for k, (register, value) in enumerate((("CH2_TOL_X", tol_x), ("CH2_TOL_Y", tol_y),
                                               ("CH2_AGE", age),
                                               ("CH2_CTRL", ctrl_value(enable, beat)))):
            self.write(at + k * WRITE_SPACING, register, value)
        return at + 4 * WRITE_SPACING

    # Model
    def finish(self):
        """Outcomes, pairs, merged events and the expected reads of every piece."""
        self.check_spacing()
        offset = 0
        for piece in self.pieces:
            piece.offset = offset
            span = self.span(piece)
            offset += span + PIECE_GAP

        # Each epoch between resets is one model timeline
        self.results = []
        for epoch in range(self.epoch + 1):
            pieces = [p for p in self.pieces if p.epoch == epoch]
            self.run_epoch(epoch, pieces)
        self.merged = model.make_events(len(self.units))
        self.matched = np.zeros(len(self.units), dtype=np.uint8)
        for unit in self.units:
            self.merged[unit["index"]] = unit["merged"]
            self.matched[unit["index"]] = unit["matched"]
        return self.merged

    def check_spacing(self):
        for piece in self.pieces:
            writes = sorted(piece.writes, key=lambda w: w["at"])
            for before, after in zip(writes, writes[1:]):
                need = LOAD_LEAD if after["load"] else WRITE_SPACING
                if after["close"]:
                    need = WRITE_LATENCY + 1
                if after["at"] - before["at"] < need + before["slack"]:
                    raise SystemExit(f"gen: writes at {before['at']} and {after['at']} of piece "
                                     f"{piece.index} are too close")
            piece.writes = writes
            reads = sorted(piece.reads, key=lambda r: r["at"])
            for before, after in zip(reads, reads[1:]):
                if after["at"] - before["at"] < READ_SPACING:
                    raise SystemExit(f"gen: reads at {before['at']} and {after['at']} of piece "
                                     f"{piece.index} are too close")
            piece.reads = reads
            if piece.first_cycle and piece.setup != SETUP_NONE:
                raise SystemExit("gen: a piece in the first cycle after reset has no setup")

    def span(self, piece):
        cycles = [0]
        cycles += [u["cycles"][-1] for u in piece.main]
        cycles += [r["cycles"][-1] for r in piece.records]
        cycles += [w["at"] for w in piece.writes]
        cycles += [r["at"] for r in piece.reads]
        if piece.reset_at is not None:
            cycles.append(piece.reset_at)
        return max(cycles) + 4096

    def run_epoch(self, epoch, pieces):
        state = model.IngestState.loaded((0,)) if epoch == 0 else model.IngestState()
        beats = []
        owner = []
        ops = []
        writes = []
        loose = []
        main_units = []
        ch2_units = []
        reset_cycle = None
        for piece in pieces:
            base = piece.offset
            if piece.setup == SETUP_LOAD:
                ops.append(model.op_load_start(base - PIECE_GAP // 2))
                ops.append(model.op_load_end(base - PIECE_GAP // 4))
            for unit in piece.main:
                main_units.append(unit)
                for k, c in enumerate(unit["cycles"]):
                    beats.append((base + c, k == len(unit["cycles"]) - 1 and unit["tlast"]))
                    owner.append(unit)
            for record in piece.records:
                ch2_units.append(record)
            for w in piece.writes:
                if w["load"]:
                    ops.append(model.op_load_start(base + w["at"]))
                    ops.append(model.op_load_end(base + PIECE_GAP // 2))
                elif w["address"] == CTRL:
                    ops.append(model.op_hold(base + w["at"], w["data"] & CTRL_HOLD))
                else:
                    writes.append(pair.make_write(base + w["at"], w["address"], w["data"],
                                                  w["strobe"]))
                    loose.append(w["slack"])
            if piece.reset_at is not None:
                reset_cycle = base + piece.reset_at

        # Inputs cut by the reset. The stream sources see the reset between beats, so both
        # must be playing then, with no longer pause than the reset lasts.
        if reset_cycle is not None:
            for cycles in ([c for c, _ in beats], [self.pieces[r["piece"]].offset + c
                                                   for r in ch2_units for c in r["cycles"]]):
                before = [c for c in cycles if c < reset_cycle]
                after = [c for c in cycles if c >= reset_cycle]
                if not before or not after or after[0] - before[-1] > RESET_CYCLES - 2:
                    raise SystemExit("gen: a stream is not playing through the reset")
            keep = [k for k, (c, _) in enumerate(beats) if c < reset_cycle]
            beats = [beats[k] for k in keep]
            owner = [owner[k] for k in keep]
            if any(w.cycle >= reset_cycle - 1 for w in writes):
                raise SystemExit("gen: a register write meets the reset")

        result = model.ingest(beats, ops, state)
        for unit in main_units:
            unit["outcome"] = None
            unit["decide"] = None
            unit["played"] = unit["cycles"][0] + self.pieces[unit["piece"]].offset < (
                reset_cycle if reset_cycle is not None else float("inf"))
        for event in result["events"]:
            unit = owner[event["first_beat"]]
            unit["outcome"] = event["outcome"]
            unit["decide"] = event["decide"]
            unit["first"] = event["first"]
        for unit in main_units:
            if unit["played"] and unit["outcome"] is not None and unit["decide"] is None:
                raise SystemExit("gen: an event with an outcome has no deciding beat")

        # Record buffer and match over the epoch
        main = []
        for unit in main_units:
            if not unit["played"]:
                continue
            outcome = unit["outcome"] if unit["outcome"] is not None else model.OUTCOME_REJECTED
            main.append(pair.MainEvent(self.pieces[unit["piece"]].offset + unit["cycles"][0],
                                       unit["decide"], outcome, int(unit["event"]["coord"][0])))
        played = [u for u in main_units if u["played"]]
        records = [pair.Record([self.pieces[r["piece"]].offset + c for c in r["cycles"]],
                               r["coord"], r["features"], r["invalid"]) for r in ch2_units]
        end = reset_cycle - 1 if reset_cycle is not None else None
        outcome = pair.pair(main, records, writes, end_cycle=end)
        self.results.append({"epoch": epoch, "result": outcome, "writes": writes,
                             "records": records, "reset": reset_cycle})
        if reset_cycle is None:
            pair.check_totals(outcome)

        # Merged features and MATCHED of every unit
        events = np.concatenate([u["event"] for u in played]) if played else model.make_events(0)
        merged = pair.merge(events, records, outcome) if played else events
        for k, unit in enumerate(played):
            unit["merged"] = merged[k]
            unit["matched"] = int(outcome["events"][k]["matched"])
            unit["pair"] = outcome["events"][k]
        for unit in main_units:
            if not unit["played"]:
                unit["merged"] = unit["event"][0]
                unit["matched"] = 0
                unit["pair"] = None
        for k, r in enumerate(ch2_units):
            info = outcome["records"][k]
            r["end"] = info["end"]
            r["end_cycle"] = info["end_cycle"]
            r["played"] = reset_cycle is None or r["cycles"][0] + self.pieces[r["piece"]].offset \
                < reset_cycle

        # Pieces end once every record and counter has settled. Counters start from zero at
        # reset, from a deposit, or from where the piece before left them.
        values = {name: 0 for name in pair.COUNTER_NAMES}
        since = None
        for piece in pieces:
            base = piece.offset
            last = [0] + [u["cycles"][-1] for u in piece.main] + \
                [r["cycles"][-1] for r in piece.records] + [w["at"] for w in piece.writes] + \
                [r["at"] for r in piece.reads]
            last += [u["decide"] - base for u in piece.main if u.get("decide") is not None]
            for r in piece.records:
                if r["end_cycle"] is not None:
                    last.append(r["end_cycle"] - base + pair.COUNT_DELAY)
                elif piece.reset_at is None:
                    raise SystemExit(f"gen: record {r['index']} of piece {piece.index} never ends")
            piece.length = max(last) + PIECE_TAIL
            if piece.reset_at is not None:
                piece.length = piece.reset_at
            start = dict(values)
            start.update(piece.deposits)

            def counters(cycle, start=start, since=since):
                return {name: pair.counter_value(outcome, name, cycle, start[name], since, writes)
                        for name in pair.COUNTER_NAMES}

            piece.expect = counters(base + piece.length)
            values = piece.expect
            since = base + piece.length
            piece.cause = int(pair.cause_at(outcome, base + piece.length))
            piece.entries = pair.entries_read(outcome, base + piece.length)
            if piece.reset_at is None and piece.entries:
                raise SystemExit(f"gen: piece {piece.index} ends with records held")
            later = [c for name in pair.COUNTER_NAMES for c in outcome["counts"][name]
                     if base + piece.length - pair.COUNT_DELAY < c < base + PIECE_GAP // 2]
            if later and piece.reset_at is None:
                raise SystemExit(f"gen: counters of piece {piece.index} move after its end")
            piece.registers = registers_at(writes, base + piece.length)
            for read in piece.reads:
                read["value"] = read_value(outcome, writes, base + read["at"], read["address"],
                                           counters)

        # Increments and record ends that the plan is built around
        epoch_records = {r["index"]: k for k, r in enumerate(ch2_units)}
        for piece_index, name, shows in self.count_checks:
            piece = self.pieces[piece_index]
            if piece.epoch != epoch:
                continue
            cycle = piece.offset + shows
            near = [c + pair.COUNT_DELAY for c in outcome["counts"][name]
                    if abs(c + pair.COUNT_DELAY - cycle) <= 3]
            if near != [cycle]:
                seen = [c - piece.offset for c in near]
                raise SystemExit(f"gen: piece {piece_index} plans a {name} increment showing in "
                                 f"cycle {shows}, the model shows {seen}")
        for record, end in self.end_checks:
            if record in epoch_records:
                got = outcome["records"][epoch_records[record]]["end"]
                if got != end:
                    seen = "never" if got is None else pair.END_NAMES[got]
                    raise SystemExit(f"gen: record {record} ends {seen} in the model, the plan "
                                     f"needs {pair.END_NAMES[end]}")

        # Writes with slack: the pairs and record ends must not depend on their cycle
        for k, write in enumerate(writes):
            if not loose[k]:
                continue
            for shift in range(1, loose[k] + 1):
                moved = list(writes)
                moved[k] = write._replace(cycle=write.cycle + shift)
                other = pair.pair(main, records, moved, end_cycle=end)
                if signature(other) != signature(outcome):
                    raise SystemExit(f"gen: the write at model cycle {write.cycle} decides "
                                     f"pairs {shift} cycles later")

    # Output
    def write_files(self):
        inputs = self.inputs
        g = self.g
        stream = inputs.stream
        outcomes = []
        for unit in self.units:
            piece = self.pieces[unit["piece"]]
            gaps = []
            for k, c in enumerate(unit["cycles"]):
                if k == 0:
                    before = [u for u in piece.main if u["index"] < unit["index"]]
                    gaps.append(c - before[-1]["cycles"][-1] - 1 if before else 0)
                else:
                    gaps.append(c - unit["cycles"][k - 1] - 1)
            tlast_at = len(gaps) - 1 if unit["tlast"] else -1
            stream.add(unit["piece"], unit["event"], gaps, len(gaps), tlast_at=tlast_at,
                       state=g.LIVE)
            if not unit["played"] or unit["outcome"] is None:
                outcomes.append(g.DYNAMIC)
            else:
                outcomes.append(unit["outcome"])
        stream.fixed_outcomes = outcomes

        segment = 0
        for piece in self.pieces:
            piece.segments = list(range(segment, segment + piece.parts))
            segment += piece.parts if piece.records else 0

        m = inputs.manifest
        m["ch2_pieces"] = len(self.pieces)
        m["ch2_write_latency"] = WRITE_LATENCY
        m["ch2_reset_cycles"] = RESET_CYCLES
        m["ch2_records"] = len(self.records)
        for piece in self.pieces:
            key = f"ch2_piece_{piece.index}"
            m[f"{key}_setup"] = piece.setup
            m[f"{key}_first_cycle"] = int(piece.first_cycle)
            m[f"{key}_main"] = int(bool(piece.main))
            m[f"{key}_main_at"] = piece.main[0]["cycles"][0] if piece.main else -1
            m[f"{key}_rec"] = int(bool(piece.records))
            m[f"{key}_rec_at"] = piece.records[0]["cycles"][0] if piece.records else -1
            m[f"{key}_rec_segments"] = piece.parts if piece.records else 0
            for part in range(piece.parts if piece.records else 0):
                m[f"{key}_rec_segment_{part}"] = piece.segments[part]
            m[f"{key}_length"] = piece.length
            m[f"{key}_reset_at"] = -1 if piece.reset_at is None else piece.reset_at
            m[f"{key}_writes"] = len(piece.writes)
            for j, w in enumerate(piece.writes):
                for name in ("at", "address", "data", "strobe", "load", "slack"):
                    m[f"{key}_write_{j}_{name}"] = w[name]
            m[f"{key}_reads"] = len(piece.reads)
            for j, r in enumerate(piece.reads):
                for name in ("at", "address", "mask", "value"):
                    m[f"{key}_read_{j}_{name}"] = r[name]
            m[f"{key}_check"] = int(piece.reset_at is None)
            m[f"{key}_deposits"] = len(piece.deposits)
            for j, name in enumerate(sorted(piece.deposits, key=pair.COUNTER_NAMES.index)):
                m[f"{key}_deposit_{j}_index"] = pair.COUNTER_INDEX[name]
                m[f"{key}_deposit_{j}_value"] = piece.deposits[name]
            for name in pair.COUNTER_NAMES:
                m[f"{key}_count_{name}"] = piece.expect[name]
            m[f"{key}_cause"] = piece.cause
            for name, value in piece.registers.items():
                m[f"{key}_reg_{name}"] = value
        return outcomes

    def summary(self):
        for entry in self.results:
            result = entry["result"]
            totals = pair.final_counters(result)
            ran = sum(1 for e in result["events"] if e["ran"])
            self.g.progress(f"ch2 epoch {entry['epoch']}: {len(result['events'])} events, {ran} "
                            f"matches run, {len(entry['records'])} records, " +
                            ", ".join(f"{name} {totals[name]}" for name in pair.COUNTER_NAMES))


def signature(result):
    events = [(e["ran"], e["record"], e["matched"], e["beat"]) for e in result["events"]]
    records = [(r["end"], r["end_cycle"]) for r in result["records"]]
    return events, records


def registers_at(writes, cycle):
    registers = pair.Registers()
    for w in writes:
        if w.cycle <= cycle:
            registers.write(w.address, w.data, w.strobe)
    return {"ctrl": registers.ctrl, "tol_x": registers.tol_x, "tol_y": registers.tol_y,
            "age": registers.age}


def read_value(result, writes, handshake, address, counters):
    """The value of a read whose address handshake is in the cycle given. Counters are
    not read within 2 cycles of their clear, whose cycle of effect on a read is not set."""
    cycle = handshake + 1
    if address == pair.CH2_STATUS:
        return pair.entries_read(result, handshake)
    if address == pair.IRQ_STATUS:
        return pair.IRQ_CH2 if pair.cause_at(result, cycle) else 0
    for name in pair.COUNTER_NAMES:
        if address == pair.counter_address(name):
            if any(abs(c - cycle) <= 2 for c in pair.clear_cycles(writes, name)):
                raise SystemExit(f"gen: a read of the {name} counter at model cycle {handshake} "
                                 "meets its clear")
            return counters(cycle)[name]
    names = {pair.CH2_CTRL: "ctrl", pair.CH2_TOL_X: "tol_x", pair.CH2_TOL_Y: "tol_y",
             pair.CH2_AGE: "age"}
    if address in names:
        return registers_at(writes, cycle)[names[address]]
    raise SystemExit(f"gen: no model of a read of 0x{address:03x}")


def ch2_line(segment, outcome, record, rng):
    """One line of the ch2 stream in the event line format, junk past the two beats."""
    beats = len(record["cycles"])
    gaps = record["gaps"]
    features = rng.integers(0, 1 << 16, model.NUM_FEATURES)
    features[:pair.CH2_FEATURES] = [f & 0xFFFF for f in record["features"]]
    value = 0
    for j in range(model.NUM_FEATURES - 1, -1, -1):
        value = value << 16 | int(features[j])
    invalid = int(rng.integers(0, 1 << 48)) << pair.CH2_FEATURES | record["invalid"]
    region = int(rng.integers(0, model.NUM_REGIONS))
    return (f"{segment} {outcome} {beats} {1 << (beats - 1):x} {' '.join(str(g) for g in gaps)} "
            f"{region} {record['coord']:012x} {invalid:016x} "
            f"{value:0{4 * model.NUM_FEATURES}x}\n")


def use_plan(g, inputs, plan, config):
    """Pair the plan, then write the expected decisions of the merged events and the ch2
    files when the generator writes its own."""
    merged = plan.finish()
    plan.summary()
    if config is None:
        config = inputs.tuned_config(plan.ens, merged)
    image = inputs.add_ensemble_image(plan.ens)
    config_index = inputs.add_config(config)
    inputs.add_variant(image, config_index)
    plan.write_files()
    original = inputs.write

    def write():
        original()
        write_ch2_files(g, inputs, plan)

    inputs.write = write
    return merged


def write_ch2_files(g, inputs, plan):
    out = inputs.out

    # Decisions of the merged events with MATCHED, over the generator's own
    for v, (image, config, bank) in enumerate(inputs.variants):
        ens = inputs.images[image]["ens"]
        decisions = model.expect(ens, plan.merged, inputs.configs[config], inputs.lanes, bank=bank)
        decisions["matched"] = plan.matched
        with open(os.path.join(out, f"expect_{v}.txt"), "w") as handle:
            for d in decisions:
                handle.write(f"{int(d['class'])} {int(d['score'])} {int(d['code'])} "
                             f"{int(d['pass'])} {int(d['bank'])} "
                             + " ".join(str(int(s)) for s in d["scores"])
                             + f" {int(d['limited'])} {int(d['matched'])}\n")
        g.progress(f"ch2: variant {v} decided on merged features, "
                   f"{int(plan.matched.sum())} events matched")

    # Second channel stream, in segments of one piece each
    rng = np.random.default_rng(inputs.seed + 77)
    with open(os.path.join(out, "ch2.txt"), "w") as handle:
        for piece in plan.pieces:
            previous = None
            for record in piece.records:
                cycles = record["cycles"]
                gaps = [0 if previous is None else cycles[0] - previous - 1]
                gaps += [cycles[k] - cycles[k - 1] - 1 for k in range(1, len(cycles))]
                record["gaps"] = gaps
                end = record["end"]
                segment = piece.segments[record["part"]]
                handle.write(ch2_line(segment, -1 if end is None else end, record, rng))
                previous = cycles[-1]

    # Planned first beats of every unit, for the bench to check
    with open(os.path.join(out, "ch2_units.txt"), "w") as handle:
        for unit in plan.units:
            at = unit["cycles"][0] if unit["played"] else -1
            handle.write(f"0 {unit['index']} {unit['piece']} {at}\n")
        for record in plan.records:
            at = record["cycles"][0] if record["played"] else -1
            handle.write(f"1 {record['index']} {record['piece']} {at}\n")

    # The pairing as a record file beside the raw events, for the model's command line
    if plan.epoch == 0:
        entry = plan.results[0]
        main = [pair.MainEvent(plan.pieces[u["piece"]].offset + u["cycles"][0], u["decide"],
                               u["outcome"] if u["outcome"] is not None
                               else model.OUTCOME_REJECTED, int(u["event"]["coord"][0]))
                for u in plan.units]
        pair.write_record_file(os.path.join(out, "ch2_records.txt"), main, entry["records"],
                               entry["writes"])
        model.write_events(os.path.join(out, "events.bin"),
                           np.concatenate([u["event"] for u in plan.units]))
        model.save_ensemble(plan.ens, os.path.join(out, "ensemble.json"))
    g.progress(f"ch2: {len(plan.records)} records in {len(plan.pieces)} pieces")


# ---------------------------------------------------------------------------
# Full rate with every event matched


def lead_records(plan, first, count, lead, site_of, tol_x, tol_y, beat, spacing=SPACING,
                 skip=()):
    """Events from cycle first, one per spacing cycles, each led by its record by lead
    cycles from the record's last beat, inside the window."""
    rng = plan.rng
    events = []
    for k in range(count):
        f = first + spacing * k
        if k not in skip:
            dx = int(rng.integers(-tol_x, tol_x + 1))
            dy = int(rng.integers(-tol_y, tol_y + 1))
            plan.record(f - lead - 1, site_of(k, dx, dy), beat=beat)
        events.append((f, site_of(k)))
    for f, coord in events:
        plan.event(f, coord)
    return first + spacing * count


def test_full_rate(g, inputs, count):
    rng = inputs.rng
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    plan = Plan(g, inputs, ens)
    lead = int(rng.integers(160, 247))
    beat = int(rng.integers(0, pair.BEAT_MAX + 1))
    tol_x, tol_y = 6, 3
    plan.piece()
    start = plan.setup_registers(8, tol_x, tol_y, lead + 8, beat=beat)
    first = start + lead + 8
    lead_records(plan, first, count, lead, site, tol_x, tol_y, beat)
    inputs.manifest["ch2_lead"] = lead
    inputs.manifest["ch2_expect_all_matched"] = 1
    g.progress(f"ch2_full_rate: {count} events, lead {lead}, BEAT {beat}")
    use_plan(g, inputs, plan, None)
    totals = pair.final_counters(plan.results[0]["result"])
    if totals["matched"] != count or sum(totals.values()) != count:
        raise SystemExit(f"gen: the model does not match every event at full rate: {totals}")


# ---------------------------------------------------------------------------
# Entry bound and bursts beyond the sustained rate


def burst_records(plan, first, count, lead, site_of, beat, burst_at, extra):
    """Events one per slot from cycle first, each led by its record by lead cycles, except
    the records of the extra events after event burst_at, which follow its record at one
    per 2 cycles."""
    events = []
    for k in range(count):
        f = first + SPACING * k
        start = f - lead - 1
        if burst_at < k <= burst_at + extra:
            start = first + SPACING * burst_at - lead - 1 + pair.CH2_BEATS * (k - burst_at)
        plan.record(start, site_of(k), beat=beat)
        events.append((f, site_of(k)))
    for f, coord in events:
        plan.event(f, coord)
    return first + SPACING * count


def bound_pieces(plan, beat):
    """Pieces at the entry bound and one cycle past it, steady and with bursts; returns the
    piece of each with its lead, its extra records and whether it is past the bound."""
    bounds = []

    # Full rate at the bound and one cycle past it
    for lead in (ENTRY_BOUND, ENTRY_BOUND + 1):
        piece = plan.piece()
        at = plan.setup_registers(8, 2, 2, lead + 20, beat=beat)
        lead_records(plan, at + lead + 8, 100, lead, lambda n, dx=0, dy=0: site(600 + n, dx, dy),
                     2, 2, beat)
        bounds.append((piece.index, lead, 0, lead > ENTRY_BOUND))

    # Bursts of extra records at one per 2 cycles, at the lead the specification promises, at
    # the model's bound and one cycle past it
    for extra in (1, 4):
        bound = ENTRY_BOUND - BURST_STEP * extra
        for lead in (ENTRY_BOUND - SPEC_BURST_STEP * extra, bound, bound + 1):
            piece = plan.piece()
            at = plan.setup_registers(8, 2, 2, lead + SPACING * extra + 20, beat=beat)
            burst_records(plan, at + lead + SPACING * (extra + 1), 80, lead,
                          lambda n: site(700 + n), beat, 40, extra)
            bounds.append((piece.index, lead, extra, lead > bound))
    return bounds


def check_bounds(plan, bounds):
    """Every event matched with no drop within the bound, and past it a dropped record whose
    event finds none."""
    for index, lead, extra, over in bounds:
        units = [u for u in plan.units if u["piece"] == index]
        records = [r for r in plan.records if r["piece"] == index]
        drops = sum(1 for r in records if r["end"] == pair.END_DROPPED)
        matched = sum(u["matched"] for u in units)
        plan.g.progress(f"ch2 bound: lead {lead}, {extra} extra, {drops} dropped, {matched} of "
                        f"{len(units)} matched")
        if over and (drops == 0 or matched != len(units) - drops):
            raise SystemExit(f"gen: lead {lead} with {extra} extra records drops none")
        if not over and (drops or matched != len(units)):
            raise SystemExit(f"gen: lead {lead} with {extra} extra records drops {drops}, "
                             f"matches {matched} of {len(units)}")


# ---------------------------------------------------------------------------
# Window and match timing


def window_cases(plan, at, beat):
    """Missing, late, duplicated, out-of-window and axis-end cases at sites of their own."""
    tol = 4
    k = 0

    def next_site():
        nonlocal k
        k += 1
        return k

    # A record for every event but one, and an event with none
    s = next_site()
    plan.record(at, site(s), beat=beat)
    plan.event(at + 30, site(s))
    plan.event(at + 60, site(next_site()))
    at += 100

    # Last beat at F - 1, F, F + 1 and F + 2
    for late in (-1, 0, 1, 2):
        s = next_site()
        plan.event(at + 10, site(s))
        plan.record(at + 10 + late - 1, site(s), beat=beat)
        at += 60

    # Duplicates: the oldest is taken, the next one by a later event at the same site
    s = next_site()
    plan.record(at, site(s, 2, 0), beat=beat)
    plan.record(at + 4, site(s), beat=beat)
    plan.record(at + 8, site(s, -1, 1), beat=beat)
    plan.event(at + 30, site(s))
    plan.event(at + 60, site(s))
    at += 100

    # A record paused until F + 2 is no candidate, and is taken by the next event there
    s = next_site()
    plan.record(at + 4, site(s), pauses={1: 40}, beat=beat)
    plan.event(at + 43, site(s))
    plan.event(at + 83, site(s))
    at += 120

    # Two events within the window of one record, the second a slot after the first and
    # later, and an event out of the window before one within it
    for gap in (SPACING, 30):
        s = next_site()
        plan.record(at, site(s, 1, 0), beat=beat)
        plan.event(at + 30, site(s))
        plan.event(at + 30 + gap, site(s, 3, -2))
        at += 100
    s = next_site()
    plan.record(at, site(s), beat=beat)
    plan.event(at + 30, site(s, tol + 1, 0))
    plan.event(at + 30 + SPACING, site(s, -tol, 0))
    at += 100

    # Oldest by first beat after entries are freed and taken again out of order
    target = next_site()
    fill = [next_site() for _ in range(3)]
    for j, s in enumerate(fill):
        plan.record(at + 4 * j, site(s), beat=beat)
    plan.record(at + 12, site(target, 1, 0), beat=beat)
    plan.event(at + 30, site(fill[0]))
    plan.event(at + 40, site(fill[1]))
    plan.record(at + 60, site(target, -1, 1), beat=beat)
    plan.record(at + 64, site(target, 2, -2), beat=beat)
    plan.event(at + 90, site(target))
    plan.event(at + 100, site(target))
    plan.event(at + 110, site(fill[2]))
    plan.event(at + 120, site(target))
    at += 160

    # Window edges in X and Y: at the tolerance and one past, both sides
    for dx, dy in ((tol, 0), (-tol, 0), (tol + 1, 0), (-tol - 1, 0), (0, tol), (0, -tol),
                   (0, tol + 1), (0, -tol - 1), (tol, tol), (tol + 1, tol), (tol, -tol - 1)):
        s = next_site()
        plan.record(at, site(s, dx, dy), beat=beat)
        plan.event(at + 20, site(s))
        at += 40

    # No wrap at the ends of X and Y
    for event_x, record_x in ((1, pair.AXIS_MASK), (pair.AXIS_MASK - 1, pair.AXIS_MASK),
                              (pair.AXIS_MASK, 2), (0, tol)):
        plan.record(at, pair.make_coord(record_x, 77), beat=beat)
        plan.event(at + 20, pair.make_coord(event_x, 77))
        at += 40
    for event_y, record_y in ((2, pair.AXIS_MASK), (pair.AXIS_MASK, pair.AXIS_MASK - tol)):
        plan.record(at, pair.make_coord(5, record_y), beat=beat)
        plan.event(at + 20, pair.make_coord(5, event_y))
        at += 40

    # Both axes at 0 and at the top, each case at a coordinate of its own
    top = pair.AXIS_MASK
    for (event_x, event_y), (record_x, record_y) in (
            ((0, 0), (0, 0)), ((top, top), (top, top)), ((0, top), (tol, top - tol)),
            ((top, 0), (top - tol - 1, 0)), ((20000, 0), (20000, top)),
            ((30000, top), (30000, 0)), ((40000, 0), (40000, tol)),
            ((50000, 1), (50000, top - 2)), ((0, 60000), (top - 2, 60000))):
        plan.record(at, pair.make_coord(record_x, record_y), beat=beat)
        plan.event(at + 20, pair.make_coord(event_x, event_y))
        at += 40
    return at


def window_pieces(plan, beat):
    plan.piece()
    at = plan.setup_registers(8, 4, 4, 300, beat=beat)
    at = window_cases(plan, at + 20, beat)
    plan.write(at + 400, "CH2_CTRL", ctrl_value(False, beat))

    # A window of 0: the same coordinate only
    plan.piece()
    at = plan.setup_registers(8, 0, 0, 300, beat=beat) + 20
    for j, (dx, dy) in enumerate(((0, 0), (1, 0), (0, 1), (-1, 0), (0, -1), (1, 1))):
        plan.record(at, site(900 + j, dx, dy), beat=beat)
        plan.event(at + 20, site(900 + j))
        at += 40
    plan.write(at + 400, "CH2_CTRL", ctrl_value(False, beat))

    # The full axis in both: any two coordinates match
    plan.piece()
    top = pair.AXIS_MASK
    at = plan.setup_registers(8, top, top, 300, beat=beat) + 20
    for (event_x, event_y), (record_x, record_y) in (((0, 0), (top, top)), ((top, 0), (0, top)),
                                                     ((12345, 678), (12345, 678)),
                                                     ((top, top), (0, 0))):
        plan.record(at, pair.make_coord(record_x, record_y), beat=beat)
        plan.event(at + 20, pair.make_coord(event_x, event_y))
        at += 40
    plan.write(at + 40, "CH2_CTRL", ctrl_value(False, beat))


# ---------------------------------------------------------------------------
# Outcomes: short events, overruns, rejections, framing, expiry and freed entries


def outcome_cases(plan, at, beat):
    """Rejected and framing-error events that discard their records, and the DR32 pair."""
    k = 100

    # Short, long and one-beat events
    for beats in (3, 1, 10, 7, 9):
        k += 1
        plan.record(at, site(k), beat=beat)
        plan.event(at + 20, site(k), beats=beats)
        at += 50

    # A runt every 8 cycles, each with its record
    runts = 40
    for j in range(runts):
        plan.record(at + 8 * j, site(200 + j), beat=beat)
    for j in range(runts):
        plan.event(at + 8 * j + 20, site(200 + j), beats=1)
    at += 8 * runts + 60

    # Overruns run no match: a runt, then an event fewer than 8 cycles after it in the window
    # of a record, which the next event takes. At 8 cycles the second event takes it.
    for gap in (1, 3, 7, 8):
        k += 1
        plan.record(at, site(k), beat=beat)
        plan.event(at + 20, site(k + 50), beats=1)
        plan.event(at + 20 + gap, site(k))
        plan.event(at + 60, site(k))
        at += 100

    # HOLD from each cycle of an event's pipeline to after its eighth beat
    for offset in range(-1, 10):
        k += 1
        plan.record(at, site(k), beat=beat)
        f = at + 30
        plan.event(f, site(k))
        plan.write(f + offset, CTRL, CTRL_HOLD)
        plan.write(f + 20, CTRL, 0)
        at += 60

    # Framing errors on records: TLAST on the first beat, none on the second, and a long
    # record; a paused record is none
    for beats, pauses in ((1, None), (3, None), (5, {2: 3}), (2, {1: 4})):
        k += 1
        plan.record(at, site(k), beats=beats, pauses=pauses, beat=beat)
        plan.event(at + 20, site(k))
        at += 50

    # A at X = 100 with a framing error, B at X = 103 in a window of 4: B takes its own record
    a = pair.make_coord(100, 4242)
    b = pair.make_coord(103, 4242)
    plan.record(at, a, beat=beat)
    plan.record(at + 4, b, beat=beat)
    plan.event(at + 20, a, beats=4)
    plan.event(at + 40, b)
    at += 80

    # The same with B right after A, and A a runt, without TLAST on its eighth beat, or
    # rejected under HOLD
    for j, (beats, hold) in enumerate(((4, False), (1, False), (10, False), (8, True))):
        y = 4300 + 50 * j
        a = pair.make_coord(100, y)
        b = pair.make_coord(103, y)
        plan.record(at, a, beat=beat)
        plan.record(at + 4, b, beat=beat)
        first = at + 20
        plan.event(first, a, beats=beats)
        if hold:
            plan.write(first + 2, CTRL, CTRL_HOLD)
            plan.write(first + EVENT_BEATS, CTRL, 0)
            plan.event(first + EVENT_BEATS + 2, b)
        else:
            plan.event(first + max(beats, SPACING), b)
        at += 80
    return at


def outcome_pieces(plan, beat):
    plan.piece()
    at = plan.setup_registers(8, 4, 4, 300, beat=beat)
    at = outcome_cases(plan, at + 20, beat)
    plan.write(at + 400, "CH2_CTRL", ctrl_value(False, beat))

    # A full buffer: a burst of 34 records at one per 2 cycles drops two, and records
    # arrive into the entries that events free
    plan.piece()
    at = plan.setup_registers(8, 4, 4, 3000, beat=beat)
    burst = 34
    first = len(plan.records)
    for j in range(burst):
        plan.record(at + 2 * j, site(300 + j), beat=beat)
    for j in range(pair.CH2_ENTRIES, burst):
        plan.expect_end(first + j, pair.END_DROPPED)
    plan.read(at + 2 * burst + 10, pair.CH2_STATUS)
    plan.read(at + 2 * burst + 18, pair.counter_address("dropped"))

    # A stretched event frees its record's entry at D + 1: a record starting then is
    # dropped and one starting 2 cycles later takes the entry
    f = at + 2 * burst + 40
    plan.event(f, site(300), pauses={3: 20, 6: 17})
    end = f + 7 + 37 + 1
    plan.expect_end(plan.record(end, site(400), beat=beat), pair.END_DROPPED)
    plan.expect_end(plan.record(end + 2, site(401), beat=beat), pair.END_MATCHED)

    # An event frees an entry at F + 8: a record starting in the next cycle takes it and
    # the one after is dropped
    freed = end + 40 + SPACING
    plan.event(end + 40, site(401))
    plan.expect_end(plan.record(freed + 1, site(402), beat=beat), pair.END_MATCHED)
    plan.expect_end(plan.record(freed + 3, site(403), beat=beat), pair.END_DROPPED)
    plan.event(end + 60, site(301))
    plan.event(end + 80, site(402))
    plan.read(end + 100, pair.CH2_STATUS)
    plan.write(end + 200, "CH2_CTRL", ctrl_value(False, beat))

    # Leads at, one below and one above CH2_AGE, events stretched by pauses
    plan.piece()
    age = 120
    at = plan.setup_registers(8, 4, 4, age, beat=beat)
    at += 300
    for j, lead in enumerate((age - 1, age, age + 1, age, age + 1, age - 1)):
        f = at + 200 * j + lead + 2
        plan.record(f - lead - 1, site(500 + j), beat=beat)

        # A record elsewhere due to expire in F + 3, inside the match's hold, and the expired
        # count read where the hold shows
        due = f - age + 2
        if due - 1 > f - lead:
            plan.record(due - 1, site(510 + j), beat=beat)
            plan.read(f + 4, pair.counter_address("expired"))
        pauses = {2: 9, 5: 30} if j % 2 else {7: 50}
        plan.event(f, site(500 + j), pauses=pauses)
    plan.write(at + 1800, "CH2_CTRL", ctrl_value(False, beat))

    # Direct loads under both streams, their requests from the cycle before an event's first
    # beat through every cycle of its match pipeline
    for k, offset in enumerate(range(-1, 10)):
        plan.piece()
        at = plan.setup_registers(8, 4, 4, 64, beat=beat)
        first = at + 80
        count = 60
        for j in range(count):
            plan.record(first - 20 + 10 * j, site(700 + 100 * k + j), beat=beat)
        for j in range(count):
            plan.event(first + 10 * j + 2, site(700 + 100 * k + j))
        plan.load(first + 10 * 20 + 2 + offset)
        for j in range(30):
            plan.record(first - 20 + 10 * count + 12 * j, site(760 + 100 * k + j), beat=beat)

    # Traffic after the loads
    plan.piece()
    at = plan.setup_registers(8, 4, 4, 200, beat=beat)
    lead_records(plan, at + 60, 40, 50, lambda n, dx=0, dy=0: site(2200 + n, dx, dy), 4, 4, beat,
                 spacing=12, skip=(5, 17))


def edge_plan(g, inputs, parts):
    rng = inputs.rng
    ens = inputs.ensemble()
    plan = Plan(g, inputs, ens)
    beat = int(rng.integers(0, pair.BEAT_MAX + 1))
    bounds = []
    if "window" in parts:
        window_pieces(plan, beat)
    if "outcomes" in parts:
        outcome_pieces(plan, beat)
    if "bound" in parts:
        bounds = bound_pieces(plan, beat)
    use_plan(g, inputs, plan, None)
    check_bounds(plan, bounds)


# ---------------------------------------------------------------------------
# CH2_CTRL, the window and CH2_AGE written around events and records


def test_ctrl(g, inputs):
    rng = inputs.rng
    ens = inputs.ensemble()
    plan = Plan(g, inputs, ens)
    beat = 5

    # ENABLE cleared at every cycle of an event and its match, with a bystander record
    plan.piece()
    at = plan.setup_registers(8, 3, 3, 1000, beat=beat)
    at += 40
    for offset in range(-3, 12):
        s = 10 + offset
        plan.record(at, site(s), beat=beat)
        plan.record(at + 6, site(s + 300), beat=beat)
        f = at + 30
        plan.event(f, site(s), pauses={4: 3} if offset % 2 else None)
        plan.write(f + offset, "CH2_CTRL", ctrl_value(False, beat))
        plan.write(f + 30, "CH2_CTRL", ctrl_value(True, beat))
        at += 80

    # BEAT changed at every cycle of an event, from 6 to 0 and back
    for offset in range(-3, 10):
        s = 40 + offset
        old, new = (6, 0) if offset % 2 else (0, 6)
        plan.write(at, "CH2_CTRL", ctrl_value(True, old))
        plan.record(at + 10, site(s), beat=old)
        f = at + 40
        plan.event(f, site(s))
        plan.write(f + offset, "CH2_CTRL", ctrl_value(True, new))
        at += 80

    # ENABLE set at every cycle around an event's first beat, its record arriving in the
    # cycle after the write
    for offset in range(-3, 10):
        s = 160 + offset
        plan.write(at, "CH2_CTRL", ctrl_value(False, beat))
        f = at + 40
        plan.write(f + offset, "CH2_CTRL", ctrl_value(True, beat))
        plan.record(f + offset + 1, site(s), beat=beat)
        plan.event(f, site(s))
        at += 80
    plan.write(at, "CH2_CTRL", ctrl_value(False, beat))
    at += 20

    # ENABLE cleared at every cycle of an arriving record, beats 5 cycles apart, and an event
    # after the enable returns
    plan.piece()
    at = plan.setup_registers(8, 3, 3, 1000, beat=beat)
    at += 40
    for offset in range(-2, 9):
        s = 60 + offset
        plan.record(at + 10, site(s), pauses={1: 4}, beat=beat)
        plan.write(at + 10 + offset, "CH2_CTRL", ctrl_value(False, beat))
        plan.write(at + 40, "CH2_CTRL", ctrl_value(True, beat))
        plan.read(at + 30, pair.counter_address("dropped"))
        plan.read(at + 50, pair.counter_address("expired"))
        plan.event(at + 60, site(s))
        at += 100

    # The window written at every cycle of an event: 2 to 10 with the record 6 away
    for offset in range(-3, 10):
        s = 80 + offset
        plan.write(at, "CH2_TOL_X", 2)
        plan.record(at + 10, site(s, 6, 0), beat=beat)
        f = at + 40
        plan.event(f, site(s))
        plan.write(f + offset, "CH2_TOL_X", 10)
        at += 80
    for offset in range(-3, 10):
        s = 95 + offset
        plan.write(at, "CH2_TOL_Y", 3)
        plan.record(at + 10, site(s, 0, -5), beat=beat)
        f = at + 40
        plan.event(f, site(s))
        plan.write(f + offset, "CH2_TOL_Y", 0x1005)
        at += 80

    # The window written at every cycle of an arriving record, beats 5 cycles apart
    for offset in range(-2, 9):
        s = 180 + offset
        plan.write(at, "CH2_TOL_X", 2)
        plan.record(at + 10, site(s, 6, 0), pauses={1: 4}, beat=beat)
        plan.write(at + 10 + offset, "CH2_TOL_X", 10)
        plan.event(at + 40, site(s))
        at += 70
    for offset in range(-2, 9):
        s = 195 + offset
        plan.write(at, "CH2_TOL_Y", 3)
        plan.record(at + 10, site(s, 0, -5), pauses={1: 4}, beat=beat)
        plan.write(at + 10 + offset, "CH2_TOL_Y", 5)
        plan.event(at + 40, site(s))
        at += 70
    plan.write(at, "CH2_TOL_Y", 3)
    plan.write(at + 10, "CH2_TOL_X", 3)
    at += 30

    # BEAT changed between events, 7 stored as 6, and byte strobes
    for j, value in enumerate((0, 1, 2, 3, 4, 5, 6, 7, 3)):
        s = 100 + j
        plan.write(at, "CH2_CTRL", ctrl_value(True, value))
        plan.record(at + 10, site(s), beat=min(value, pair.BEAT_MAX))
        plan.event(at + 40, site(s))
        at += 70
    plan.write(at, "CH2_CTRL", 0xFFFF_FE00 | ctrl_value(True, 2) & 0xFF, strobe=0x1)
    plan.write(at + 10, "CH2_CTRL", ctrl_value(False, 4), strobe=0x2)
    plan.record(at + 20, site(120), beat=4)
    plan.event(at + 50, site(120))
    at += 90
    plan.write(at, "CH2_CTRL", ctrl_value(False, beat))
    at += 20

    # CH2_AGE written while records wait: lowered below some ages, then raised
    plan.piece()
    at = plan.setup_registers(8, 3, 3, 400, beat=beat)
    at += 40
    for j in range(8):
        plan.record(at + 20 * j, site(130 + j), beat=beat)
    lower = at + 20 * 8 + 60
    plan.write(lower, "CH2_AGE", 100)
    plan.read(lower + 1, pair.counter_address("expired"))
    plan.read(lower + 8, pair.counter_address("expired"))
    plan.write(lower + 10, "CH2_AGE", 2000)
    for j in range(8):
        plan.event(lower + 60 + 12 * j, site(130 + j))
    at = lower + 200
    plan.record(at, site(140), beat=beat)
    plan.write(at + 40, "CH2_AGE", 0)
    plan.read(at + 41, pair.counter_address("expired"))
    plan.write(at + 60, "CH2_AGE", 50)
    plan.record(at + 70, site(141), beat=beat)
    plan.event(at + 120, site(141))
    at += 160

    # CH2_AGE lowered at every cycle of an event: its record is taken when the write comes
    # after F, and a bystander expires at the write or after the match's hold
    for offset in range(-3, 10):
        s = 210 + offset
        plan.write(at, "CH2_AGE", 1000)
        plan.record(at + 6, site(s), beat=beat)
        plan.record(at + 10, site(s + 300), beat=beat)
        f = at + 40
        plan.event(f, site(s), pauses={5: 2} if offset % 3 == 0 else None)
        plan.write(f + offset, "CH2_AGE", 20)
        at += 80

    # CH2_AGE written at every cycle of an arriving record, beats 5 cycles apart: lowered to 3
    # the record expires before its event, raised from 3 before its fourth cycle it waits
    for lower in (True, False):
        for offset in range(-2, 11):
            s = 230 + offset + (0 if lower else 20)
            plan.write(at, "CH2_AGE", 1000 if lower else 3)
            plan.record(at + 10, site(s), pauses={1: 4}, beat=beat)
            plan.write(at + 10 + offset, "CH2_AGE", 3 if lower else 1000)
            plan.event(at + 40, site(s))
            at += 70
    plan.write(at + 20, "CH2_CTRL", ctrl_value(False, beat))

    # ENABLE cleared and set again under full-rate traffic on both streams
    plan.piece()
    lead = 60
    at = plan.setup_registers(8, 3, 3, lead + 8, beat=beat)
    first = at + lead + 8
    count = 150
    lead_records(plan, first, count, lead, lambda n, dx=0, dy=0: site(1000 + n, dx, dy), 3, 3,
                 beat)
    for off, on in ((30, 34), (80, 95)):
        plan.write(first + SPACING * off + int(rng.integers(0, SPACING)), "CH2_CTRL",
                   ctrl_value(False, beat))
        plan.write(first + SPACING * on + int(rng.integers(0, SPACING)), "CH2_CTRL",
                   ctrl_value(True, beat))
    plan.write(first + SPACING * count + 40, "CH2_CTRL", ctrl_value(False, beat))
    use_plan(g, inputs, plan, None)


# ---------------------------------------------------------------------------
# Records and writes with no gap between them


def test_back_to_back(g, inputs):
    rng = inputs.rng
    ens = inputs.ensemble()
    plan = Plan(g, inputs, ens)
    beat = int(rng.integers(0, pair.BEAT_MAX + 1))
    plan.piece()
    at = plan.setup_registers(8, 2, 2, 500, beat=beat)
    at += 40

    # Pairs and bursts of records, each starting in the cycle after the one before ends
    for size in (2, 2, 3, 8, 16):
        first = len(plan.records)
        for j in range(size):
            plan.record(at + 2 * j, site(first + j), beat=beat)
        for j in range(size):
            plan.event(at + 2 * size + 10 + 8 * j, site(first + j))
        at += 2 * size + 10 + 8 * size + 40

    # Segments of the ch2 stream played as requests with no gap between them, the first
    # beat of each in the cycle after the last beat of the one before
    for size in (1, 3, 2):
        first = len(plan.records)
        for j in range(size):
            plan.record(at + 2 * j, site(first + j), beat=beat)
        plan.follow()
        at += 2 * size
    first = len(plan.records)
    plan.record(at, site(first), beat=beat)
    for j in range(7):
        plan.event(at + 20 + 8 * j, site(first - 6 + j))
    at += 100

    # A record right after a framing record, and a dropped record followed at once
    plan.record(at, site(60), beats=1, beat=beat)
    plan.record(at + 1, site(61), beat=beat)
    plan.event(at + 20, site(61))
    at += 60
    plan.record(at, site(62), beats=3, beat=beat)
    plan.record(at + 3, site(63), beat=beat)
    plan.event(at + 20, site(63))
    at += 60

    # Two CH2_CTRL writes with no idle cycle between them on the bus, around a record
    gap = WRITE_LATENCY + 1
    plan.record(at + 10, site(64), beat=beat)
    plan.write(at + 10, "CH2_CTRL", ctrl_value(False, beat))
    plan.write(at + 10 + gap, "CH2_CTRL", ctrl_value(True, beat), slack=4, close=True)
    plan.record(at + 30, site(65), beat=beat)
    plan.event(at + 50, site(65))
    plan.write(at + 50, "CH2_TOL_X", 0)
    plan.write(at + 50 + gap, "CH2_TOL_X", 2, slack=4, close=True)
    at += 100
    plan.write(at, "CH2_CTRL", ctrl_value(False, beat))
    use_plan(g, inputs, plan, None)


# ---------------------------------------------------------------------------
# Reset under both streams, then transfers in the first cycle after it


def test_reset(g, inputs):
    rng = inputs.rng
    ens = inputs.ensemble()
    plan = Plan(g, inputs, ens)
    beat = int(rng.integers(0, pair.BEAT_MAX + 1))
    lead = 100

    # Full rate on both streams, cut by a reset
    plan.piece()
    at = plan.setup_registers(8, 3, 3, 200, beat=beat)
    count = 120
    first = at + lead + 8
    lead_records(plan, first, count, lead, site, 3, 3, beat)
    reset_at = first + SPACING * (count // 2) + int(rng.integers(0, SPACING))
    plan.reset(reset_at)
    held = [k for k in range(count)
            if first + SPACING * k - lead - 1 < reset_at < first + SPACING * k]

    # A beat on each stream, a write and a read in the first cycle after reset
    plan.piece(first_cycle=True)
    plan.event(0, site(500))
    plan.record(0, site(500), beat=beat)
    plan.write(WRITE_LATENCY, "CH2_TOL_X", 3, slack=4)
    plan.read(0, pair.CH2_AGE)
    plan.read(8, pair.CH2_CTRL)
    plan.read(14, pair.CH2_STATUS)
    plan.read(20, pair.counter_address("dropped"))

    # The model loaded again, events at the sites of the records that the reset emptied out
    # of the buffer, then full rate with the channel
    plan.piece(setup=SETUP_LOAD)
    at = plan.setup_registers(8, 3, 3, 200, beat=beat)
    for j, k in enumerate(held):
        plan.event(at + 20 + SPACING * j, site(k))
    at += 20 + SPACING * len(held)
    lead_records(plan, at + lead + 8, 80, lead, lambda n, dx=0, dy=0: site(600 + n, dx, dy), 3,
                 3, beat)
    use_plan(g, inputs, plan, None)
    missed = [u for u in plan.units if u["piece"] == 2][:len(held)]
    if len(held) < 4 or any(u["matched"] or not u["pair"]["missed"] for u in missed):
        raise SystemExit(f"gen: {len(held)} records held at the reset, not all their events "
                         "missed after it")
    g.progress(f"ch2_reset: {len(held)} records held at the reset, their events missed after it")


# ---------------------------------------------------------------------------
# CH2 counters deposited near their limit, taken past it and cleared around an increment


def count_once(plan, at, name, k, beat):
    """Traffic at site k that increments one counter once; returns the cycle of the piece in
    which the increment shows and the cycle after the traffic."""
    if name == "matched":
        plan.record(at, site(k), beat=beat)
        plan.event(at + 20, site(k))
        return at + 20 + SPACING + pair.COUNT_DELAY, at + 50
    if name == "missed":
        plan.event(at, site(k))
        return at + EVENT_BEATS - 1 + pair.COUNT_DELAY, at + 30
    if name == "discarded":
        plan.record(at, site(k), beat=beat)
        plan.event(at + 20, site(k), beats=4)
        return at + 20 + pair.END_EARLIEST + pair.COUNT_DELAY, at + 50
    if name == "framing":
        plan.record(at, site(k), beats=1, beat=beat)
        return at + pair.COUNT_DELAY, at + 20
    if name == "dropped":
        plan.write(at, "CH2_CTRL", ctrl_value(False, beat))
        plan.record(at + 10, site(k), beat=beat)
        plan.write(at + 24, "CH2_CTRL", ctrl_value(True, beat))
        return at + 10 + pair.COUNT_DELAY, at + 40
    plan.record(at, site(k), beat=beat)
    return at + 1 + 1 + COUNTER_AGE + pair.COUNT_DELAY, at + COUNTER_AGE + 30


def counter_limit_piece(plan, beat):
    """Every counter read at its deposit and after each increment past its limit, with
    several expiries in one cycle."""
    plan.piece()
    deposits = {name: COUNTER_MAX - 1 for name in pair.COUNTER_NAMES}
    deposits["expired"] = COUNTER_MAX - 3
    plan.deposit(deposits)
    at = plan.setup_registers(8, 2, 2, COUNTER_AGE, beat=beat)
    for j, name in enumerate(pair.COUNTER_NAMES):
        plan.read(at + READ_SPACING * j, pair.counter_address(name))
    at += READ_SPACING * len(pair.COUNTER_NAMES) + 10
    k = 0
    for name in pair.COUNTER_NAMES:
        steps = 3
        if name == "expired":
            steps = 1
        for _ in range(steps):
            k += 1
            shows, at = count_once(plan, at, name, k, beat)
            plan.expect_count(name, shows)
            plan.read(shows + 3, pair.counter_address(name))
            at = max(at, shows + 10)

    # Five expiries in one cycle, when ENABLE is cleared, take expired past its limit
    burst = 5
    for j in range(burst):
        plan.record(at + pair.CH2_BEATS * j, site(100 + j), beat=beat)
    disable = at + 20
    plan.write(disable, "CH2_CTRL", ctrl_value(False, beat))
    plan.read(disable + 3, pair.counter_address("expired"))
    plan.write(disable + 10, "CH2_CTRL", ctrl_value(True, beat))
    at = disable + 30
    k += 1
    shows, at = count_once(plan, at, "expired", k, beat)
    plan.expect_count("expired", shows)
    plan.read(shows + 3, pair.counter_address("expired"))
    plan.write(at + 20, "CH2_CTRL", ctrl_value(False, beat))
    return disable


def counter_clear_piece(plan, beat, offset):
    """Every counter at its limit, cleared offset cycles from the cycle in which an
    increment shows."""
    plan.piece()
    plan.deposit({name: COUNTER_MAX for name in pair.COUNTER_NAMES})
    at = plan.setup_registers(8, 2, 2, COUNTER_AGE, beat=beat) + 20
    for j, name in enumerate(pair.COUNTER_NAMES):
        shows, at = count_once(plan, at, name, 200 + j, beat)
        plan.expect_count(name, shows)
        plan.clear(shows + offset, [name])
        plan.read(shows + 8, pair.counter_address(name))
        at = max(at, shows + 20)
    plan.write(at + 20, "CH2_CTRL", ctrl_value(False, beat))


def test_counters(g, inputs):
    rng = inputs.rng
    ens = inputs.ensemble()
    plan = Plan(g, inputs, ens)
    beat = int(rng.integers(0, pair.BEAT_MAX + 1))
    disable = counter_limit_piece(plan, beat)
    for offset in (-1, 0, 1):
        counter_clear_piece(plan, beat, offset)

    # Every CH2 counter cleared at once, then counting from zero
    plan.piece()
    at = plan.setup_registers(8, 2, 2, COUNTER_AGE, beat=beat)
    plan.clear(at, pair.COUNTER_NAMES)
    at += 20
    for j, name in enumerate(pair.COUNTER_NAMES):
        shows, at = count_once(plan, at, name, 300 + j, beat)
        plan.read(shows + 3, pair.counter_address(name))
    plan.write(at + 20, "CH2_CTRL", ctrl_value(False, beat))
    use_plan(g, inputs, plan, None)

    # The values the specification gives, which the model must agree with
    limit = plan.pieces[0]
    if pair.counter_value(plan.results[0]["result"], "expired", limit.offset + disable + 4,
                          COUNTER_MAX - 3, limit.offset) != COUNTER_MAX:
        raise SystemExit("gen: five expiries from 0xFFFFFFFD do not stop at the limit")
    for piece in plan.pieces:
        g.progress(f"ch2_counters: piece {piece.index} deposits "
                   + ", ".join(f"{name} 0x{value:08x}" for name, value in piece.deposits.items())
                   + " ends " + ", ".join(f"{name} 0x{value:08x}"
                                          for name, value in piece.expect.items()))
    ends = plan.pieces[0].expect
    want = {name: COUNTER_MAX for name in pair.COUNTER_NAMES}
    want["matched"] = 1
    if ends != want:
        raise SystemExit(f"gen: the counters end the limit piece at {ends}, not {want}")
    for piece, offset in zip(plan.pieces[1:4], (-1, 0, 1)):
        value = 1 if offset <= 0 else 0
        if piece.expect != {name: value for name in pair.COUNTER_NAMES}:
            raise SystemExit(f"gen: a clear {offset} cycles from the increment leaves "
                             f"{piece.expect}, not {value}")
    if plan.pieces[4].expect != {name: 1 for name in pair.COUNTER_NAMES}:
        raise SystemExit(f"gen: counting from a clear gives {plan.pieces[4].expect}")


def tests(g):
    """Tests to add to the generator's table, given the generator module."""
    return {
        "ch2_full_rate": lambda inputs: test_full_rate(g, inputs, 2000),
        "ch2_bound": lambda inputs: edge_plan(g, inputs, ("bound",)),
        "ch2_window": lambda inputs: edge_plan(g, inputs, ("window",)),
        "ch2_outcomes": lambda inputs: edge_plan(g, inputs, ("outcomes",)),
        "ch2_edges": lambda inputs: edge_plan(g, inputs, ("window", "outcomes", "bound")),
        "ch2_ctrl": lambda inputs: test_ctrl(g, inputs),
        "ch2_back_to_back": lambda inputs: test_back_to_back(g, inputs),
        "ch2_reset": lambda inputs: test_reset(g, inputs),
        "ch2_counters": lambda inputs: test_counters(g, inputs),
    }
