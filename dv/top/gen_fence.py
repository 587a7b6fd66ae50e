#!/usr/bin/env python3
# Engine fencing test inputs

import copy
import struct

import numpy as np

import oph_model as model

# Script steps, as oph_tb_fence.svh reads them
STEP_PLAY = 1
STEP_FENCE = 2
STEP_LOAD = 3
STEP_CHECK = 4
STEP_MARK = 5
STEP_INJECT = 6
STEP_ARM = 7
STEP_SCRUB = 8
STEP_CONFIG = 9
STEP_EARLY_END = 10
STEP_SCRUB_WATCH = 11
STEP_STROBE = 12

# Results of a fence request and of an arm
RESULT_NONE = 0
RESULT_GRANTED = 1
RESULT_REFUSED = 2
RESULTS = {"none": RESULT_NONE, "granted": RESULT_GRANTED, "refused": RESULT_REFUSED}

# FENCE_CTRL.AUTO and the two fence causes in IRQ_STATUS
AUTO = 0x100
CAUSE_FENCE = 1 << 10
CAUSE_FENCE_ERR = 1 << 11

# Injection states of ECC_INJECT_STATUS
INJECT_DONE = 2
INJECT_REFUSED = 3

# Load error codes that end a load before its readback
LOAD_HEADER = 1
LOAD_CRC = 4
LOAD_MISALIGNED = 7

# Planned FENCE_CTRL writes in a segment are this far apart at least
MIN_WRITE_SPACING = 6

# Model time between the steps of a script, in cycles
STEP_GAP = 400
LOAD_SPAN = 100

# Stored words that the script plants: the engine marker is a CE in the root of lane 0 slot 0,
# which every event reads, so the corrected bit of every record names the event's engine. The
# readback fault sits in the root of slot 1 of the last lane.
MARK_LANE = 0
MARK_ADDRESS = 0
MARK_BIT = 5
FAULT_ADDRESS = 1
NODE_DATA_BITS = 23
CHECK_BITS = 6


def fault_bits(kind):
    """Bits that a readback fault inverts: one check bit gives ECC, data bit 0 with its
    column's check bits gives another code word and READBACK."""
    if kind == model.LOAD_ECC:
        return [NODE_DATA_BITS + CHECK_BITS - 1]
    column = model.ecc_column(0, NODE_DATA_BITS)
    return [0] + [NODE_DATA_BITS + j for j in range(CHECK_BITS) if column >> j & 1]


class Unit:
    """One line of the event stream: an event's beats, or the rest of an event."""

    def __init__(self, event, gaps, tlast_at):
        self.event = event
        self.gaps = list(gaps)
        self.tlast_at = tlast_at


def whole(event, gap=0):
    return Unit(event, [gap] + [0] * 7, 7)


def paused(event, after_beat, pause, gap=0):
    gaps = [gap] + [0] * 7
    gaps[after_beat + 1] = pause
    return Unit(event, gaps, 7)


def framed(event, beats, gap=0):
    """An event of any length with TLAST on its last beat, a framing error unless 8."""
    return Unit(event, [gap] + [0] * (beats - 1), beats - 1)


def opening(event, beats, gap=0):
    """The first beats of an event, without TLAST."""
    return Unit(event, [gap] + [0] * (beats - 1), -1)


def spaced(events, spacing, gap_first=None):
    """Whole events whose first beats are spacing cycles apart."""
    units = [whole(e, spacing - 8) for e in events]
    if units and gap_first is not None:
        units[0].gaps[0] = gap_first
    return units


class Script:
    """Steps of one fencing test, with every expectation taken from the model's ingest."""

    def __init__(self, g, inputs, banks, events):
        self.g = g
        self.inputs = inputs
        self.lanes = inputs.lanes
        self.images = [image for image, _ in banks]
        self.configs = [config for _, config in banks]
        self.recipes = [(inputs.images[image]["ens"], inputs.configs[config])
                        for image, config in banks]
        self.pool = events
        self.used = 0
        self.state = model.IngestState()
        self.now = 0
        self.steps = []
        self.segment = 0
        self.epoch = 0
        self.units = []
        self.unit_info = []
        self.windows = []
        self.causes = 0
        # Plant the engine marker by ECC_INJECT rather than the backdoor, so that the test
        # also runs on a gate netlist, whose memories have no backdoor
        self.inject_markers = False

    # Events of the pool
    def take(self, count):
        part = self.pool[self.used:self.used + count]
        if len(part) != count:
            raise SystemExit("gen: event pool too small")
        self.used += count
        return self.inputs.split(part)

    def step(self, kind, **args):
        self.steps.append((kind, args))

    def at(self, span=STEP_GAP):
        cycle = self.now
        self.now += span
        return cycle

    # Planted words, by the window of units that see them
    def open_window(self, engine, bank, lane, memory, address, bits, kind):
        self.windows.append({"engine": engine, "bank": bank, "lane": lane, "memory": memory,
                             "address": address, "bits": list(bits), "kind": kind,
                             "first": len(self.units), "last": None, "epoch": self.epoch})

    def close_windows(self, test):
        for window in self.windows:
            if window["last"] is None and test(window):
                window["last"] = len(self.units)

    def open_words(self, engine=None, bank=None):
        return [w for w in self.windows if w["last"] is None
                and (engine is None or w["engine"] == engine)
                and (bank is None or w["bank"] == bank)]

    def flip(self, window, first_seq=0, last_seq=None):
        bits = window["bits"]
        return model.ErrorFlip(window["engine"], window["bank"], window["lane"], window["memory"],
                               window["address"], bits[0], bits[1] if len(bits) > 1 else None,
                               first_seq, last_seq)

    # Steps
    def mark(self, engine, bank, lane, memory, address, bits, inject=False, kind="mark"):
        """Invert stored bits of one word, through the backdoor or by ECC_INJECT. An
        injection into a copy that is not valid, or into a bank under load, is refused."""
        state = INJECT_DONE
        if inject and (not self.state.copy_valid[engine][bank] or self.state.load is not None):
            state = INJECT_REFUSED
        if state == INJECT_DONE:
            self.open_window(engine, bank, lane, memory, address, bits, kind)
        self.step(STEP_INJECT if inject else STEP_MARK, engine=engine, bank=bank, lane=lane,
                  memory=memory, address=address, first=bits[0],
                  second=bits[1] if len(bits) > 1 else -1, state=state)

    def marker(self, bank=None):
        """The engine 1 marker in a bank, the active one by default."""
        bank = self.state.active_bank if bank is None else bank
        if not any(w["kind"] == "marker" for w in self.open_words(1, bank)):
            inject = (self.inject_markers and self.state.copy_valid[1][bank]
                      and self.state.load is None)
            self.mark(1, bank, MARK_LANE, 0, MARK_ADDRESS, [MARK_BIT], inject=inject,
                      kind="marker")

    def run_ops(self, ops):
        result = model.ingest([], ops, self.state, end_cycle=self.now + STEP_GAP)
        self.now += STEP_GAP
        self.note_causes(result)
        return result

    def note_causes(self, result):
        for request in result["requests"]:
            if request["result"] == "refused":
                self.causes |= CAUSE_FENCE_ERR
            elif request["result"] == "granted" and request["source"] == "auto":
                self.causes |= CAUSE_FENCE

    def fence(self, value):
        result = self.run_ops([model.op_fence(self.at(), value & 3, value & AUTO)])
        requests = result["requests"]
        outcome = RESULTS[requests[0]["result"]] if requests else RESULT_NONE
        self.step(STEP_FENCE, value=value, result=outcome,
                  after=self.state.fenced | self.state.auto << 8)
        return outcome

    def check(self):
        state = self.state
        status = (state.bank_valid[state.active_bank] | state.hold << 2
                  | state.active_bank << 3 | state.bank_valid[0] << 4 | state.bank_valid[1] << 5)
        bank_ue = state.bank_ue_in_service(0) | state.bank_ue_in_service(1) << 1
        self.step(STEP_CHECK, fence_ctrl=state.fenced | state.auto << 8,
                  fence_status=state.fence_status(), copy_status=state.copy_status(),
                  causes=self.causes, status=status, bank_ue=bank_ue, armed=int(state.armed))
        state.refused = 0
        state.auto_fenced = 0
        self.causes = 0

    def load(self, image, background=False, fault=0, fault_kind=model.LOAD_ECC, during=None):
        """A load, with a readback fault planted in the engines of fault and a FENCE_CTRL
        write of during while it runs, when given."""
        bank = 1 - self.state.active_bank if background else self.state.active_bank
        if self.images[bank] != image:
            raise SystemExit(f"gen: bank {bank} holds image {self.images[bank]}, not {image}")
        start = self.at(LOAD_SPAN)
        ops = [model.op_load_start(start, background),
               model.op_load_end(start + LOAD_SPAN // 2, fault, fault_kind)]
        if during is not None:
            ops.append(model.op_fence(start + 10, during & 3, during & AUTO))
        result = self.run_ops(ops)
        during_result = RESULTS[result["requests"][0]["result"]] if result["requests"] \
            else RESULT_NONE
        end = result["loads"][-1]
        if end["kind"] != "end":
            raise SystemExit("gen: a load start in the script was ignored")
        self.close_windows(lambda w: w["bank"] == bank)
        bits = fault_bits(fault_kind)
        for engine in range(model.NUM_ENGINES):
            if fault >> engine & 1:
                self.open_window(engine, bank, self.lanes - 1, 0, FAULT_ADDRESS, bits, "fault")
        self.step(STEP_LOAD, image=image, background=int(background), fault=fault,
                  fault_kind=fault_kind, code=end["result"], rb_fail=fault, bank=bank,
                  during=-1 if during is None else during, during_result=during_result,
                  fault_lane=self.lanes - 1, fault_address=FAULT_ADDRESS,
                  fault_first=bits[0], fault_count=len(bits),
                  **{f"fault_bit_{k}": b for k, b in enumerate(bits)})
        return end["result"]

    def arm(self, seq):
        result = self.run_ops([model.op_arm(self.at(), seq)])
        armed = result["arms"][0]["result"] == "armed"
        self.step(STEP_ARM, seq=seq, result=int(armed))
        return armed

    def early_end(self, image, background=False, offset=0):
        """A load that ends before its readback: a misaligned start when offset is set, else
        a load of an image with a bad header or CRC. Either reports RB_FAIL 0."""
        bank = 1 - self.state.active_bank if background else self.state.active_bank
        if offset:
            code = LOAD_MISALIGNED
        else:
            code = self.inputs.images[image]["error"]
            if code not in (LOAD_HEADER, LOAD_CRC):
                raise SystemExit(f"gen: image {image} does not end its load before the readback")
            start = self.at(LOAD_SPAN)
            result = self.run_ops([model.op_load_start(start, background),
                                   model.op_load_end(start + LOAD_SPAN // 2, error=code)])
            if result["loads"][-1]["kind"] != "end":
                raise SystemExit("gen: a load start in the script was ignored")

            # A CRC error comes after every write, so the bank holds the new words
            if code == LOAD_CRC:
                self.close_windows(lambda w: w["bank"] == bank)
        self.step(STEP_EARLY_END, image=image, background=int(background), offset=offset,
                  code=code, bank=bank)
        return code

    def scrub_watch(self, frozen=0, quiet=True, log_ue=False):
        """A scrub run that also checks the copies of frozen (bit 2e+b for engine e, bank b)
        never move, and either no finding at all or a UE in the scrub log."""
        self.scrub()
        _, args = self.steps.pop()
        self.step(STEP_SCRUB_WATCH, frozen=frozen, quiet=int(quiet), log_ue=int(log_ue), **args)

    def config(self, config, bank):
        self.step(STEP_CONFIG, config=config, bank=bank)

    def scrub(self):
        """One scrub run of every valid copy: CEs are repaired, UEs reported, engine 0 first."""
        state = self.state
        copies = [(e, b) for e in range(model.NUM_ENGINES) for b in range(model.NUM_BANKS)
                  if state.copy_valid[e][b]]
        ops = []
        for engine, bank in copies:
            for window in self.open_words(engine, bank):
                if len(window["bits"]) == 2:
                    ops.append(model.op_scrub_ue(self.at(40), engine, bank))
        self.close_windows(lambda w: (w["engine"], w["bank"]) in copies and len(w["bits"]) == 1
                           and w["kind"] != "fault")
        self.run_ops(ops)
        self.step(STEP_SCRUB, copies=sum(1 << (2 * e + b) for e, b in copies))

    def next_seq(self):
        return self.state.next_seq

    # Traffic
    def play(self, units, writes=(), reads=(), reset_at=None, reset_units=(), wait=True):
        """One segment: units played from a planned first beat, writes of FENCE_CTRL and reads
        of FENCE_STATUS at planned cycles from it, and a reset when reset_at is given, after
        which reset_units start in the first cycle.
        """
        if self.state.refused or self.state.auto_fenced or self.causes:
            self.check()
        base = self.at(0) + STEP_GAP
        segment = self.segment
        first_unit = len(self.units)
        beats = []
        owner = []
        cycle = 0
        for k, unit in enumerate(units):
            for b, gap in enumerate(unit.gaps):
                if k or b:
                    cycle += 1 + gap
                beats.append((base + cycle, b == unit.tlast_at))
                owner.append(first_unit + k)
            self.add_unit(segment, unit)
        if reset_at is not None:
            beats = [beat for beat in beats if beat[0] < base + reset_at - 1]

        # UE report slots of every unit on every engine and bank with a planted double error
        slots = self.ue_table(first_unit, len(units))

        def ue_slots(first_beat, engine, bank):
            return slots.get((engine, bank), {}).get(owner[first_beat] - first_unit, [])

        ops = [model.op_fence(base + at, value & 3, value & AUTO) for at, value in writes]
        end = base + reset_at if reset_at is not None else None
        result = model.ingest(beats, ops, self.state, ue_slots=ue_slots, end_cycle=end)
        self.note_causes(result)
        for event in result["events"]:
            self.record(owner[event["first_beat"]], event)
        irq = [r["cycle"] + 3 - base for r in result["requests"]
               if r["result"] == "refused" or (r["result"] == "granted" and r["source"] == "auto")]
        expected_reads = [(at,) + fence_status_expect(self, result, base + at) for at in reads]
        args = {"segment": segment, "wait": int(wait), "writes": len(writes),
                "fenced_after": self.state.fenced,
                "reads": len(expected_reads), "irq_at": irq[0] if irq else -1,
                "reset_at": -1 if reset_at is None else reset_at}
        for j, (at, value) in enumerate(writes):
            args[f"write_{j}_at"] = at
            args[f"write_{j}_value"] = value
        for j, (at, mask, value) in enumerate(expected_reads):
            args[f"read_{j}_at"] = at
            args[f"read_{j}_mask"] = mask
            args[f"read_{j}_value"] = value
        self.segment += 1
        last = max(c for c, _ in beats) if beats else base
        self.now = last + STEP_GAP

        # Reset, then the units that start in the first cycle after it
        if reset_at is not None:
            self.state = model.IngestState()
            self.epoch += 1
            self.causes = 0
            for window in self.open_words():
                window["last"] = len(self.units)
                self.open_window(window["engine"], window["bank"], window["lane"],
                                 window["memory"], window["address"], window["bits"],
                                 window["kind"])
            args["reset_segment"] = self.segment
            self.segment += 1
            self.play_units(self.segment - 1, reset_units)
        self.step(STEP_PLAY, **args)
        return result

    def play_units(self, segment, units):
        """Units played with no planned register traffic, after the ones before."""
        first_unit = len(self.units)
        base = self.at(0) + STEP_GAP
        beats = []
        owner = []
        cycle = 0
        for k, unit in enumerate(units):
            for b, gap in enumerate(unit.gaps):
                if k or b:
                    cycle += 1 + gap
                beats.append((base + cycle, b == unit.tlast_at))
                owner.append(first_unit + k)
            self.add_unit(segment, unit)
        slots = self.ue_table(first_unit, len(units))

        def ue_slots(first_beat, engine, bank):
            return slots.get((engine, bank), {}).get(owner[first_beat] - first_unit, [])

        result = model.ingest(beats, [], self.state, ue_slots=ue_slots)
        self.note_causes(result)
        for event in result["events"]:
            self.record(owner[event["first_beat"]], event)
        self.now = (max(c for c, _ in beats) if beats else base) + STEP_GAP
        return result

    def add_unit(self, segment, unit):
        mask_at = unit.tlast_at
        self.inputs.stream.add(segment, unit.event, unit.gaps, len(unit.gaps),
                               tlast_at=mask_at, state=self.g.LIVE)
        self.units.append(unit)
        self.unit_info.append({"outcome": self.g.CONTINUED, "seq": -1, "engine": 0, "bank": 0,
                               "epoch": self.epoch, "event": None})

    def record(self, index, event):
        info = self.unit_info[index]
        info["event"] = event
        info["epoch"] = self.epoch

    def ue_table(self, first_unit, count):
        """Slots of the UE reports of each unit, for each engine and bank with a double error."""
        table = {}
        doubles = [w for w in self.windows if len(w["bits"]) == 2 and w["epoch"] == self.epoch
                   and w["first"] <= first_unit + count
                   and (w["last"] is None or w["last"] > first_unit)]
        if not doubles or count == 0:
            return table
        events = np.concatenate([u.event for u in self.units[first_unit:first_unit + count]])
        keys = sorted({(w["engine"], w["bank"]) for w in doubles})
        for engine, bank in keys:
            words = [w for w in self.open_words(engine, bank) if w["epoch"] == self.epoch]
            flips = [self.flip(w, max(0, w["first"] - first_unit),
                               None if w["last"] is None else w["last"] - first_unit - 1)
                     for w in words]
            flips = [f for f in flips if f.last_seq is None or f.last_seq >= f.first_seq]
            _, reports = model.expect_with_errors(
                self.recipes, events, flips, num_lanes=self.lanes,
                seqs=np.arange(count), engines=np.full(count, engine), banks=np.full(count, bank))
            found = {}
            for r in reports[reports["kind"] == model.REPORT_UE]:
                found.setdefault(int(r["event"]), []).append(int(r["slot"]))
            table[(engine, bank)] = found
        return table

    # Output
    def finish(self):
        inputs = self.inputs
        outcomes = []
        seqs = []
        engines = []
        banks = []
        epochs = []
        totals = {name: 0 for name in model.OUTCOME_NAMES}
        last_reset_unit = 0
        for index, info in enumerate(self.unit_info):
            event = info["event"]
            if event is None:
                outcomes.append(self.g.CONTINUED)
                seqs.append(-1)
                engines.append(0)
                banks.append(0)
            else:
                outcome = event["outcome"]
                outcomes.append(self.g.DYNAMIC if outcome is None else outcome)
                seqs.append(-1 if event["seq"] is None else event["seq"])
                engines.append(0 if event["engine"] is None else event["engine"])
                banks.append(0 if event["bank"] is None else event["bank"])
            epochs.append(info["epoch"])
        for index, info in enumerate(self.unit_info):
            if info["epoch"] == self.epoch:
                last_reset_unit = index
                break
        for index in range(last_reset_unit, len(self.unit_info)):
            event = self.unit_info[index]["event"]
            if event is not None and event["outcome"] is not None:
                totals[model.OUTCOME_NAMES[event["outcome"]]] += 1

        # Flips of each epoch over the sequence numbers of the units they cover
        epoch_flips = [[] for _ in range(self.epoch + 1)]
        for window in self.windows:
            last = len(self.units) if window["last"] is None else window["last"]
            covered = [seqs[i] for i in range(window["first"], last)
                       if seqs[i] >= 0 and epochs[i] == window["epoch"]]
            if covered:
                epoch_flips[window["epoch"]].append(self.flip(window, min(covered), max(covered)))
        inputs.stream.fixed_outcomes = outcomes
        inputs.error_plan = [f for flips in epoch_flips for f in flips]
        inputs.event_plan = {"seqs": seqs, "engines": engines, "banks": banks, "epochs": epochs,
                             "epoch_flips": epoch_flips, "images": self.images,
                             "configs": self.configs}

        # Script and the counts since the last reset
        m = inputs.manifest
        m["fence_script"] = 1
        m["steps"] = len(self.steps)
        for i, (kind, args) in enumerate(self.steps):
            m[f"step_{i}_kind"] = kind
            for key, value in args.items():
                m[f"step_{i}_{key}"] = int(value)
        for name, value in totals.items():
            m[f"fence_total_{name}"] = value
        self.g.progress(f"fence script: {len(self.steps)} steps, {len(self.units)} units, "
                        f"{self.epoch + 1} epochs, totals since the last reset {totals}")


def fence_status_expect(script, result, cycle):
    """Mask and value of a FENCE_STATUS read returning in a cycle of a segment. FENCED and
    HALF_RATE are checked where they held for the last 4 cycles, BUSY[e] is 1 from 4 to 40
    cycles after the deciding beat of an event of engine e and 0 from 2 cycles after the last
    trigger of the engine, and the sticky flags are left to the checks between segments."""
    fenced = model.fenced_at(result["fenced"], cycle)
    mask = 0
    value = 0
    if all(model.fenced_at(result["fenced"], cycle - k) == fenced for k in range(5)):
        mask |= 0x13
        value |= fenced | int(fenced != 0) << 4
    for engine in range(model.NUM_ENGINES):
        mine = [e for e in result["events"] if e["engine"] == engine
                and e["outcome"] == model.OUTCOME_ACCEPTED and e["decide"] <= cycle]
        busy = 1 << (2 + engine)
        if any(e["decide"] + 4 <= cycle <= e["decide"] + 40 for e in mine):
            mask |= busy
            value |= busy
        elif all(e["trigger"] + 2 <= cycle for e in mine):
            mask |= busy
    return mask, value


# ---------------------------------------------------------------------------
# Registers read at planned cycles, as oph_tb_fence.svh names them

REG_FENCE_STATUS = 0
REG_FENCE_CTRL = 1
REG_IRQ_STATUS = 2
REG_HIST_CTRL = 3
REG_HIST_STATUS = 4
REG_HIST_EVENTS = 5

FENCE_CTRL_MASK = 0x103
FENCE_STATUS_STATE = 0x13
FENCE_STATUS_MASK = 0x131F
HIST_CTRL_FIELDS = 0x33
HIST_CTRL_RESET = 0x30
HIST_CLEAR = 0x100
HIST_SWEEP_CYCLES = 256
# A register read returns the value of the cycle after its address handshake
READ_SAMPLE = 1


def strobe_step(script, register, value, strobe, reads, settle=16):
    """One write with its BVALID planned in cycle n, and reads that return the register's
    value of cycle n + offset. reads holds (register, offset, mask, value) tuples with
    offsets in increasing order. A read returns the value of the cycle after its address
    handshake, so each handshake is planned READ_SAMPLE cycles ahead of its offset."""
    args = {"register": register, "value": value, "strobe": strobe, "reads": len(reads),
            "settle": settle}
    for j, (reg, offset, mask, expect) in enumerate(reads):
        args[f"read_{j}_reg"] = reg
        args[f"read_{j}_at"] = offset - READ_SAMPLE
        args[f"read_{j}_mask"] = mask
        args[f"read_{j}_value"] = expect
    script.step(STEP_STROBE, **args)


def fence_view(register, cycle, before, after, fenced_log, auto_from, shown):
    """Mask and value of a fence register in a cycle around one request. before and after
    hold (auto, status, causes); FENCED follows fenced_log, AUTO changes from auto_from and
    FENCE_STATUS and the causes from shown. FENCE_STATUS.FENCED is left unchecked in the
    cycle after FENCED itself changed and before the status shows the outcome."""
    state = after if cycle >= shown else before
    if register == REG_FENCE_CTRL:
        auto = after[0] if cycle >= auto_from else before[0]
        return FENCE_CTRL_MASK, model.fenced_at(fenced_log, cycle) | auto << 8
    if register == REG_FENCE_STATUS:
        mask = FENCE_STATUS_MASK
        if cycle < shown and model.fenced_at(fenced_log, cycle) != before[1] & 3:
            mask &= ~FENCE_STATUS_STATE
        return mask, state[1]
    return CAUSE_FENCE | CAUSE_FENCE_ERR, state[2]


def fence_write(script, value, strobe, reads=()):
    """A FENCE_CTRL write with byte strobes: byte 0 carries the request and byte 1 AUTO.
    reads lists (register, offset) pairs, each read returning the value of cycle n + offset
    from the BVALID cycle n."""
    state = script.state
    before = (state.auto, state.fence_status(), script.causes)
    auto = value >> 8 & 1 if strobe & 0b10 else state.auto
    n = script.at()
    script.now += STEP_GAP
    if strobe & 0b01:
        result = model.ingest([], [model.op_fence(n, value & 3, auto)], state,
                              end_cycle=n + STEP_GAP)
        script.note_causes(result)
        requests = result["requests"]
        fenced_log = result["fenced"]
    else:
        state.auto = auto
        requests = []
        fenced_log = [(n, state.fenced)]
    after = (state.auto, state.fence_status(), script.causes)
    shown = requests[0]["cycle"] + 2 if requests else n + 3
    expected = []
    for register, offset in reads:
        mask, expect = fence_view(register, n + offset, before, after, fenced_log, n, shown)
        expected.append((register, offset, mask, expect))
    strobe_step(script, REG_FENCE_CTRL, value, strobe, expected)
    return requests[0]["result"] if requests else "none"


def auto_fence_round(script, read, engine=1):
    """A UE planted in one engine's active copy, read by an event of that engine, with AUTO
    set, and one fence register read at an offset from the UE report cycle r."""
    lanes = script.lanes
    if not script.state.auto:
        script.fence(AUTO)
    script.check()
    units = spaced(script.take(48), 8)
    events = [u.event for u in units]
    engines = preview(script, units)
    target = next(k for k in range(12, 40) if engines[k]["engine"] == engine)
    found = None
    for memory in (model.MEMORY_LEAF, 6, 5):
        found = private_word(script, events, target, list(range(0, target)), memory,
                             lanes=range(1, lanes) if lanes > 1 else None)
        if found is not None:
            break
    if found is None:
        raise SystemExit("gen: no word read first by the target event")
    lane, slot, address = found
    script.mark(engine, script.state.active_bank, lane, memory, address, ue_bits(memory),
                inject=True)

    # Report cycle of the UE, relative to the segment's first beat
    report = engines[target]["decide"] + slot + model.UE_REPORT_DELAY
    register, offset = read
    base = script.now + STEP_GAP
    before = (script.state.auto, script.state.fence_status(), script.causes)
    result = script.play(units, reads=[report + offset - READ_SAMPLE])
    kind, args = script.steps[-1]
    autos = [r for r in result["requests"] if r["source"] == "auto"]
    if kind != STEP_PLAY or not autos or autos[0]["result"] != "granted":
        raise SystemExit("gen: the planted UE did not fence its engine")
    if autos[0]["cycle"] != base + report + 1:
        raise SystemExit(f"gen: the model checks the automatic request in cycle "
                         f"{autos[0]['cycle'] - base}, not {report + 1}")
    after = (script.state.auto, script.state.fence_status(), script.causes)
    mask, expect = fence_view(register, base + report + offset, before, after,
                              result["fenced"], base, autos[0]["cycle"] + 2)
    if register == REG_FENCE_STATUS:
        # BUSY follows the traffic and is left out
        mask &= ~0xC
    args["read_0_reg"] = register
    args["read_0_mask"] = mask
    args["read_0_value"] = expect
    script.check()

    # Back in service after a reload of the bank
    script.load(script.images[script.state.active_bank])
    script.fence(AUTO)
    script.check()
    script.marker()
    return report


# ---------------------------------------------------------------------------
# reg_strobes: byte strobes of FENCE_CTRL and HIST_CTRL, fence outcomes read at planned cycles


def reg_strobes(g, inputs):
    script = one_model(g, inputs, 900)
    script.config(0, 0)
    script.load(0)
    script.marker()
    script.check()
    class_en = inputs.configs[script.configs[0]]["class_en"]
    if not all(class_en):
        raise SystemExit("gen: a region of the test's configuration has no class enabled")

    # HIST_CTRL: a clear with every bank, then counting; every accepted event is binned
    hist_ctrl = HIST_CTRL_RESET | 1
    strobe_step(script, REG_HIST_CTRL, hist_ctrl | HIST_CLEAR, 0b1111,
                [(REG_HIST_STATUS, HIST_SWEEP_CYCLES + 8, 0x3, 0),
                 (REG_HIST_CTRL, HIST_SWEEP_CYCLES + 16, ~0, hist_ctrl),
                 (REG_HIST_EVENTS, HIST_SWEEP_CYCLES + 24, ~0, 0)], settle=HIST_SWEEP_CYCLES + 32)
    counts = []
    for _ in range(2):
        result = script.play(spaced(script.take(40), 8))
        counts.append(result["totals"]["accepted"])
        if counts[-1] == 0:
            raise SystemExit("gen: no event of the histogram segment is accepted")

        # Byte 0 alone: ENABLE, MODE and BANKS change, the CLEAR bit of the data is ignored
        new_ctrl = 0x22 if len(counts) == 1 else 0x12
        strobe_step(script, REG_HIST_CTRL, HIST_CLEAR | new_ctrl, 0b0001,
                    [(REG_HIST_STATUS, 0, 0x3, 0), (REG_HIST_CTRL, 8, ~0, new_ctrl),
                     (REG_HIST_EVENTS, 16, ~0, counts[-1])])

        # Bytes 2 and 3 alone change nothing
        strobe_step(script, REG_HIST_CTRL, 0xFFFFFFFF, 0b1100,
                    [(REG_HIST_STATUS, 0, 0x3, 0), (REG_HIST_CTRL, 8, ~0, new_ctrl),
                     (REG_HIST_EVENTS, 16, ~0, counts[-1])])

        # Byte 1 alone: the clear starts with BVALID in cycle n and the other fields stay
        if len(counts) == 1:
            reads = [(REG_HIST_EVENTS, -1, ~0, counts[-1]), (REG_HIST_STATUS, 8, 0x3, 1),
                     (REG_HIST_CTRL, 16, ~0, new_ctrl),
                     (REG_HIST_STATUS, HIST_SWEEP_CYCLES - 1, 0x3, 1)]
            data = HIST_CLEAR | (~new_ctrl & HIST_CTRL_FIELDS)
        else:
            reads = [(REG_HIST_EVENTS, 0, ~0, 0), (REG_HIST_STATUS, 8, 0x3, 1),
                     (REG_HIST_CTRL, 16, ~0, new_ctrl),
                     (REG_HIST_STATUS, HIST_SWEEP_CYCLES, 0x3, 0)]
            data = HIST_CLEAR
        reads.append((REG_HIST_EVENTS, HIST_SWEEP_CYCLES + 8, ~0, 0))
        strobe_step(script, REG_HIST_CTRL, data, 0b0010, reads, settle=HIST_SWEEP_CYCLES + 16)

        # Byte 0 alone again to count the next segment
        strobe_step(script, REG_HIST_CTRL, hist_ctrl, 0b0001,
                    [(REG_HIST_STATUS, 0, 0x3, 0), (REG_HIST_CTRL, 8, ~0, hist_ctrl)])
    strobe_step(script, REG_HIST_CTRL, HIST_CTRL_RESET, 0b1111,
                [(REG_HIST_CTRL, 8, ~0, HIST_CTRL_RESET)])

    # FENCE_CTRL by byte: byte 1 holds AUTO, byte 0 the request
    plan = [
        (0x101, 0b0010, [(REG_FENCE_CTRL, -1), (REG_FENCE_STATUS, 8), (REG_IRQ_STATUS, 16)]),
        (0x003, 0b0010, [(REG_FENCE_CTRL, 0), (REG_FENCE_STATUS, 8), (REG_IRQ_STATUS, 16)]),
        (0x102, 0b0001, [(REG_FENCE_CTRL, 0), (REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
        (0x000, 0b1110, [(REG_FENCE_CTRL, 0), (REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
        (0x101, 0b0010, [(REG_FENCE_CTRL, 0), (REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
        (0x001, 0b0001, [(REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16), (REG_IRQ_STATUS, 24)]),
        (0x1FF, 0b1100, [(REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
        (0x000, 0b0001, [(REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
        (0x003, 0b0010, [(REG_FENCE_CTRL, 0), (REG_FENCE_STATUS, 8), (REG_IRQ_STATUS, 16)]),
        (0x102, 0b0011, [(REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
        (0x000, 0b0011, [(REG_FENCE_CTRL, 8), (REG_FENCE_STATUS, 16)]),
    ]
    for value, strobe, reads in plan:
        fence_write(script, value, strobe, reads)
        script.check()

    # Outcome of a granted fence, a refused request and AUTO, one planned read each, at the
    # cycle the specification gives and one before it
    trials = [
        (0x002, REG_FENCE_CTRL, 1), (0x002, REG_FENCE_CTRL, 2),
        (0x002, REG_FENCE_STATUS, 1), (0x002, REG_FENCE_STATUS, 2),
        (0x002, REG_FENCE_STATUS, 3),
        (0x003, REG_FENCE_CTRL, 2), (0x003, REG_FENCE_STATUS, 2), (0x003, REG_FENCE_STATUS, 3),
        (0x003, REG_IRQ_STATUS, 2), (0x003, REG_IRQ_STATUS, 3),
        (0x100, REG_FENCE_CTRL, -1), (0x100, REG_FENCE_CTRL, 0),
    ]
    for value, register, offset in trials:
        fence_write(script, value, 0b0011, [(register, offset)])
        script.check()
        if script.state.fenced or script.state.auto:
            fence_write(script, 0, 0b0011, [(REG_FENCE_CTRL, 8)])
            script.check()

    # Automatic fence of engine 1: FENCED from r + 2, FENCE_STATUS and the cause from r + 3
    reports = []
    for read in ((REG_FENCE_CTRL, 1), (REG_FENCE_CTRL, 2), (REG_FENCE_STATUS, 2),
                 (REG_FENCE_STATUS, 3)):
        reports.append(auto_fence_round(script, read))
    inputs.manifest["strobe_auto_rounds"] = len(reports)
    script.fence(0)
    script.check()
    script.play(spaced(script.take(40), 8))
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# Models and events


def one_model(g, inputs, count, full_depth=False):
    options = {"depth_min": 7, "depth_max": 7, "disabled_fraction": 0.0} if full_depth else {}
    ens = inputs.ensemble(**options)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(count, ens)
    config = inputs.add_config(inputs.tuned_config(ens, events[:4000]))
    return Script(g, inputs, [(image, config), (image, config)], events)


def two_models(g, inputs, count):
    ens_a = inputs.ensemble(depth_min=6)
    ens_b = inputs.ensemble(depth_min=6)
    image_a = inputs.add_ensemble_image(ens_a)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)
    events = g.mixed_events(inputs, count, (ens_a, ens_b))
    config_a = inputs.add_config(inputs.tuned_config(ens_a, events[:4000]))
    config_b = inputs.add_config(inputs.tuned_config(ens_b, events[:4000],
                                                     class_en=g.random_enables(inputs)))
    return Script(g, inputs, [(image_a, config_a), (image_b, config_b)], events)


def preview(script, units):
    """Engines and deciding beats of units played now with no planted errors and no writes."""
    state = copy.deepcopy(script.state)
    base = script.now + STEP_GAP
    beats = []
    owner = []
    cycle = 0
    for k, unit in enumerate(units):
        for b, gap in enumerate(unit.gaps):
            if k or b:
                cycle += 1 + gap
            beats.append((base + cycle, b == unit.tlast_at))
            owner.append(k)
    result = model.ingest(beats, [], state)
    found = [None] * len(units)
    for event in result["events"]:
        event = dict(event)
        for key in ("first", "last", "decide", "trigger"):
            if event[key] is not None:
                event[key] -= base
        found[owner[event["first_beat"]]] = event
    return found


def private_word(script, events, target, others, memory, slots=range(16), lanes=None):
    """A word of one memory read by the target event and by none of the others."""
    bank_model = script.recipes[0][0]
    reads = model.read_addresses(bank_model, np.concatenate(events), script.lanes)
    lanes = range(script.lanes) if lanes is None else lanes
    for slot in slots:
        for lane in lanes:
            if lane == MARK_LANE and slot == 0:
                continue
            address = int(reads[target, lane, slot, memory])
            if all(int(reads[o, lane, slot, memory]) != address for o in others):
                return lane, slot, address
    return None


def ue_bits(memory):
    """Two check bits: a UE that leaves the data as stored."""
    width = model.memory_word_width(memory)
    return [width - 1, width - 2]


# ---------------------------------------------------------------------------
# fence_full_rate: full rate, a fence, half rate at two source rates, an automatic fence


def fence_full_rate(g, inputs):
    lanes = inputs.lanes
    script = one_model(g, inputs, 1400, full_depth=True)
    script.config(0, 0)
    script.load(0)
    script.marker()
    script.check()

    # Full rate, engine 1 fenced mid-stream, the source at one event per 8 then 16 cycles,
    # then unfenced with the source back at full rate
    units = spaced(script.take(120), 8) + spaced(script.take(100), 8) \
        + spaced(script.take(100), 16) + spaced(script.take(100), 8)
    fence_at = 120 * 8 + 3
    unfence_at = 220 * 8 + 60 * 16 + 5
    script.play(units, writes=[(fence_at, 0b10), (unfence_at, 0)],
                reads=[fence_at - 20, fence_at + 40, fence_at + 200, unfence_at + 40])
    script.check()

    # A UE injected in engine 0's active bank, read by events in the middle of the next run
    script.fence(AUTO)
    units = spaced(script.take(300), 8)
    events = [u.event for u in units]
    engines = preview(script, units)
    target = next(k for k in range(140, 200) if engines[k]["engine"] == 0)
    found = None
    for memory in (model.MEMORY_LEAF, 6, 5):
        found = private_word(script, events, target, list(range(0, target)), memory,
                             lanes=range(1, lanes) if lanes > 1 else None)
        if found is not None:
            break
    if found is None:
        raise SystemExit("gen: no word read first by the target event")
    lane, slot, address = found
    script.mark(0, 0, lane, memory, address, ue_bits(memory), inject=True)
    inputs.manifest["auto_target"] = target
    result = script.play(units)
    fenced = [r for r in result["requests"] if r["result"] == "granted"]
    if not fenced or script.state.fenced != 0b01:
        raise SystemExit("gen: the injected UE did not fence engine 0")
    script.check()

    # Unfence refused with the UE, granted after a reload of the bank
    script.fence(AUTO)
    script.check()
    script.load(0)
    script.fence(AUTO)
    script.check()
    script.marker()
    script.play(spaced(script.take(200), 8) + spaced(script.take(100), 16))
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# fence_offsets: fence and unfence at every offset of an event slot, and the half-rate rule


def fence_offsets(g, inputs):
    script = one_model(g, inputs, 9000)
    script.inject_markers = True
    script.config(0, 0)
    script.load(0)
    script.marker()
    script.check()

    # Fence and unfence at every cycle of two event slots under full-rate traffic, each pair in
    # its own slot phase, including unfences while the fenced engine's event is still arriving
    holds = (5, 6, 7, 9, 12, 17)
    for engine in (1, 0):
        for offset in range(16):
            writes = []
            at = 24 + offset
            for hold in holds:
                writes.append((at, 1 << engine))
                writes.append((at + hold, 0))
                at += 64
            count = at // 8 + 4
            script.play(spaced(script.take(count), 8), writes=writes)
        script.check()

    # Random full-rate traffic with fences and unfences of either engine at random cycles
    rng = inputs.rng
    writes = []
    at = 20
    fenced = 0
    while at < 2400:
        value = 0 if fenced else 1 << int(rng.integers(0, 2))
        writes.append((at, value))
        fenced = value
        at += int(rng.integers(MIN_WRITE_SPACING, 60))
    if fenced:
        writes.append((at, 0))
    units = [whole(e, int(rng.choice([0, 0, 0, 1, 3, 8]))) for e in script.take(at // 8 + 8)]
    script.play(units, writes=writes)
    script.check()

    # Half rate with paused events: the next event at every offset around 9 cycles after the
    # last beat, for every pause position and a few pause lengths, with each engine fenced
    for engine in (1, 0):
        script.fence(1 << engine)
        for after_beat in range(7):
            units = []
            for pause in (1, 4, 21):
                for offset in range(1, 19):
                    first, second = script.take(2)
                    units.append(paused(first, after_beat, pause, gap=20))
                    units.append(whole(second, offset - 1))
            script.play(units)
        script.check()

        # After an overrun, after a short event and after a long one
        units = []
        for offset in range(1, 19):
            a, b, c = script.take(3)
            units += [whole(a, 20), framed(b, 1, 2), whole(c, offset - 1)]
        for beats in (1, 3, 7, 9, 12):
            for offset in range(5, 13):
                a, b = script.take(2)
                units += [framed(a, beats, 20),
                          whole(b, offset - 1)]
        script.play(units)
        script.fence(0)
        script.check()

    # The same pauses with both engines in service: only the 8-cycle rule applies
    for after_beat in (0, 3, 6):
        units = []
        for offset in range(1, 19):
            first, second = script.take(2)
            units.append(paused(first, after_beat, 6, gap=20))
            units.append(whole(second, offset - 1))
        script.play(units)

    # Random half-rate traffic with pauses, short and long events
    script.fence(0b10)
    units = []
    for event in script.take(500):
        kind = int(rng.integers(0, 10))
        gap = int(rng.integers(0, 14))
        if kind == 0:
            units.append(framed(event, int(rng.integers(1, 8)), gap))
        elif kind == 1:
            units.append(framed(event, int(rng.integers(9, 12)), gap))
        elif kind <= 4:
            units.append(paused(event, int(rng.integers(0, 7)), int(rng.integers(1, 12)), gap))
        else:
            units.append(whole(event, gap))
    script.play(units)
    script.fence(0)
    script.check()
    script.play(spaced(script.take(100), 8))
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# fence_load: readback faults, loads with an engine fenced, and an unverified copy (DR19)


def fence_load(g, inputs):
    script = two_models(g, inputs, 2000)
    script.config(0, 0)
    script.config(1, 1)

    # A direct load whose readback fails in engine 1 only: no bank valid, RB_FAIL names it
    script.load(0, fault=0b10, fault_kind=model.LOAD_ECC)
    script.check()
    script.play(spaced(script.take(10), 12))

    # Fence it and load again with the fault still there: the load succeeds at half rate
    script.fence(0b10)
    script.load(0, fault=0b10, fault_kind=model.LOAD_READBACK)
    script.check()
    script.marker()
    script.play(spaced(script.take(60), 8) + spaced(script.take(60), 16))

    # Unfence refused until a load with a clean readback
    script.fence(0)
    script.check()
    script.load(0)
    script.fence(0)
    script.check()
    script.marker()
    script.play(spaced(script.take(80), 8))

    # A fence during the readback decides the load by the engines in service at its end: engine
    # 1 fenced during a load whose readback fails in engine 1 succeeds, and an injection into
    # the copy left invalid is refused
    script.load(0, fault=0b10, fault_kind=model.LOAD_ECC, during=0b10)
    script.check()
    script.mark(1, 0, 1, 2, 3, [4], inject=True)
    script.load(0)
    script.fence(0)
    script.check()
    script.marker()

    # Engine 1 returned during a background load whose readback fails in engine 1: it fails
    script.load(1, background=True)
    script.fence(0b10)
    script.load(1, background=True, fault=0b10, fault_kind=model.LOAD_READBACK, during=0)
    script.check()
    script.load(1, background=True)
    script.check()

    # Engine 0's readback fails in a direct load with engine 0 in service
    script.load(0, fault=0b01, fault_kind=model.LOAD_READBACK)
    script.check()
    script.load(0)
    script.marker()

    # DR19: an event begins on engine 1 and pauses, engine 1 is fenced, a background load of
    # bank 1 reads back badly in engine 1 only, and a swap is armed for the next event
    units = spaced(script.take(21), 8)
    last = preview(script, units)[-1]
    if last["engine"] != 0:
        units = units[:-1]
    open_event = script.take(1)[0]
    units.append(opening(open_event, 4, gap=0))
    open_index = len(script.units) + len(units) - 1
    script.play(units, wait=False)
    script.fence(0b10)
    script.load(1, background=True, fault=0b10, fault_kind=model.LOAD_ECC)
    script.check()
    swap_seq = script.next_seq()
    script.arm(swap_seq)
    rest = Unit(open_event, [0, 0, 0, 0], 3)
    result = script.play([rest] + spaced(script.take(40), 16, gap_first=30))
    paused_event = script.unit_info[open_index]["event"]
    if paused_event["outcome"] != model.OUTCOME_REJECTED or paused_event["engine"] != 1:
        raise SystemExit("gen: the paused event of DR19 is not rejected on engine 1")
    if script.state.active_bank != 1:
        raise SystemExit("gen: the swap of DR19 did not happen")
    inputs.manifest["dr19_swap_seq"] = swap_seq
    script.check()

    # Repair engine 1's copy of bank 1 by a direct load, then return it
    script.load(1)
    script.fence(0)
    script.check()
    script.marker()
    script.play(spaced(script.take(60), 8))

    # Direct and background loads with either engine fenced, timed by the bench
    for engine in (0, 1):
        script.fence(1 << engine)
        script.load(1)
        script.load(0, background=True)
        script.check()
        script.fence(0)
        script.marker()
        script.play(spaced(script.take(30), 8))
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# fence_limits: refused requests, automatic fences that meet, banks in use, reset


def both_in_one_cycle(script, units):
    """Words that make engine 0's slot 10 of one event and engine 1's slot 2 of the next
    report in one cycle (DR20)."""
    events = [u.event for u in units]
    engines = preview(script, units)
    for target in range(20, len(units) - 20):
        if engines[target]["engine"] != 0 or engines[target + 1]["engine"] != 1:
            continue
        for memory in (6, model.MEMORY_LEAF, 5, 4):
            first = private_word(script, events, target, range(target), memory, slots=[10])
            second = private_word(script, events, target + 1, range(target + 1), memory,
                                  slots=[2])
            if first and second:
                return target, memory, first, second
    raise SystemExit("gen: no pair of events for two automatic fences in one cycle")


def auto_offset_case(script, offset, value=AUTO | 0b10):
    """A UE read by one event of engine 0 and a FENCE_CTRL write around its report: a fence
    of engine 1 with AUTO kept set, or AUTO set alone."""
    units = spaced(script.take(40), 8)
    events = [u.event for u in units]
    engines = preview(script, units)
    found = None
    for target in range(10, 30):
        if engines[target]["engine"] != 0:
            continue
        others = [k for k in range(len(units)) if k != target and engines[k]["engine"] == 0]
        for memory in (6, model.MEMORY_LEAF, 5):
            found = private_word(script, events, target, others, memory)
            if found:
                break
        if found:
            break
    else:
        raise SystemExit("gen: no private word for the offset case")
    lane, slot, address = found
    script.mark(0, script.state.active_bank, lane, memory, address, ue_bits(memory))
    report = engines[target]["decide"] + slot + model.UE_REPORT_DELAY
    write_at = report + offset
    result = script.play(units, writes=[(write_at, value)])
    return result


def fence_limits(g, inputs):
    lanes = inputs.lanes
    script = two_models(g, inputs, 4000)
    script.config(0, 0)
    script.config(1, 1)
    script.load(0)
    script.load(1, background=True)
    script.marker()
    script.marker(1)
    script.check()

    # Refused requests: both engines, both bits changed
    script.fence(0b11)
    script.check()
    script.fence(0b01)
    script.fence(0b10)
    script.check()
    script.fence(0)
    script.fence(0)
    script.check()

    # Unfence refused with an invalid copy, granted after a clean load
    script.fence(0b10)
    script.load(0, fault=0b10, fault_kind=model.LOAD_ECC)
    script.fence(0)
    script.check()
    script.load(0)
    script.fence(0)
    script.check()
    script.marker()

    # Unfence refused with BANK_UE: a UE read by engine 1's events while AUTO is off
    units = spaced(script.take(40), 8)
    events = [u.event for u in units]
    engines = preview(script, units)
    target = next(k for k in range(10, 30) if engines[k]["engine"] == 1)
    lane, slot, address = private_word(script, events, target, range(target), 6)
    script.mark(1, 0, lane, 6, address, ue_bits(6))
    script.play(units)
    script.check()
    script.fence(0b10)
    script.fence(0)
    script.check()
    script.load(0)
    script.fence(0)
    script.check()
    script.marker()

    # DR20: automatic fences of both engines reported in one cycle
    script.fence(AUTO)
    units = spaced(script.take(60), 8)
    target, memory, first, second = both_in_one_cycle(script, units)
    script.mark(0, 0, first[0], memory, first[2], ue_bits(memory))
    script.mark(1, 0, second[0], memory, second[2], ue_bits(memory))
    result = script.play(units)
    auto = [r for r in result["requests"] if r["source"] == "auto"]
    if len(auto) < 2 or auto[0]["cycle"] != auto[1]["cycle"]:
        raise SystemExit("gen: the two automatic fences do not meet")
    inputs.manifest["both_target"] = target
    script.check()
    script.load(0)
    script.fence(AUTO)
    script.check()
    script.marker()

    # DR20: a software fence of engine 1 at every offset around engine 0's automatic fence
    for offset in range(-4, 5):
        auto_offset_case(script, offset)
        script.check()
        script.load(0)
        script.fence(AUTO)
        script.check()
        script.marker()

    # AUTO written around the cycle of a UE report: the report fences once AUTO is in effect
    for offset in (-2, -1, 0, 1, 2):
        script.fence(0)
        auto_offset_case(script, offset, AUTO)
        script.check()
        script.load(0)
        script.fence(AUTO)
        script.check()
        script.marker()

    # DR21: a walk UE of the last old-bank event after a swap does not fence
    units = spaced(script.take(40), 8)
    events = [u.event for u in units]
    engines = preview(script, units)
    swap_index = 25
    seq = script.next_seq() + sum(1 for e in engines[:swap_index]
                                  if e["outcome"] == model.OUTCOME_ACCEPTED)
    old = swap_index - 1
    engine = engines[old]["engine"]
    others = [k for k in range(swap_index) if k != old and engines[k]["engine"] == engine]
    for memory in (6, model.MEMORY_LEAF, 5, 4, 3):
        found = private_word(script, events, old, others, memory, slots=range(15, -1, -1))
        if found:
            break
    else:
        raise SystemExit("gen: no private word for the last old-bank event")
    lane, slot, address = found
    script.mark(engine, 0, lane, memory, address, ue_bits(memory))
    script.arm(seq)
    script.play(units)
    if script.state.fenced or script.state.active_bank != 1:
        raise SystemExit("gen: the old-bank UE fenced, or no swap")
    script.check()

    # A scrub UE in the inactive bank that is not armed does not fence, and an arm to that bank
    # is refused while an engine in service has its BANK_UE set
    script.load(0, background=True)
    script.mark(0, 0, 0, 4, 9 + 16 * 3, ue_bits(4), inject=True)
    script.scrub()
    if script.state.fenced or not script.state.bank_ue[0][0]:
        raise SystemExit("gen: the scrub UE in the inactive bank fenced or was not seen")
    script.arm(script.next_seq() + 6)
    script.check()

    # DR21: a scrub UE in the armed bank fences
    script.load(0, background=True)
    script.arm(script.next_seq() + 6)
    script.mark(1, 0, lanes - 1, 3, 5, ue_bits(3), inject=True)
    script.scrub()
    if script.state.fenced != 0b10:
        raise SystemExit("gen: the scrub UE in the armed bank did not fence")
    script.check()
    script.play(spaced(script.take(30), 16))
    if script.state.active_bank != 0:
        raise SystemExit("gen: no swap at half rate")
    script.check()

    # An arm is taken when only the fenced engine has BANK_UE in the target bank, and the
    # fenced engine may not return
    script.mark(1, 1, lanes - 1, 4, 7 + 16 * 5, ue_bits(4), inject=True)
    script.scrub()
    script.arm(script.next_seq() + 4)
    script.fence(AUTO)
    script.check()

    # FENCE_STATUS.BUSY and HALF_RATE around single events of the engine in service, and a
    # reset during half-rate traffic with a register access in the first cycle after it
    single = script.take(1)
    trigger = 7 + model.LATENCY
    script.play([whole(single[0])], reads=[19, 30, trigger + 4])
    script.check()
    units = spaced(script.take(40), 16) + spaced(script.take(40), 8)
    script.play(units, reset_at=40 * 16 + 20 * 8 + 3, reset_units=spaced(script.take(5), 8))
    script.check()

    # After reset both engines serve again, engine 0 first
    script.config(0, 0)
    script.config(1, 1)
    script.load(0)
    script.marker()
    script.check()
    script.play(spaced(script.take(80), 8))
    script.check()
    script.finish()


def fence_same_cycle(g, inputs):
    """An automatic fence of engine 0 granted in the cycle of a software request that then
    reads as an unfence of engine 0, refused because of engine 0's BANK_UE in the other bank."""
    script = two_models(g, inputs, 4000)
    script.config(0, 0)
    script.config(1, 1)
    script.load(0)
    script.load(1, background=True)
    script.marker()
    script.marker(1)
    script.check()

    # Set engine 0's BANK_UE of the inactive bank 1 by a scrub UE, which does not fence
    script.fence(AUTO)
    script.mark(0, 1, 0, 4, 9 + 16 * 3, ue_bits(4), inject=True)
    script.scrub()
    if script.state.fenced or not script.state.bank_ue[0][1]:
        raise SystemExit("gen: the scrub UE in bank 1 fenced or was not seen")
    script.check()

    # Meet engine 0's automatic fence with a write of FENCE 0 and AUTO kept, checked in one cycle
    script.fence(AUTO)
    auto_offset_case(script, 0, AUTO)
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# fence_rb_fail: RB_FAIL after loads that end before their readback


def bad_images(inputs, ens):
    """An image with a bad magic and one with a flipped leaf byte and the old trailer."""
    lanes = inputs.lanes
    image, crc = inputs.patched_image(ens, 0, struct.pack("<I", 0x4F504843))
    bad_header = inputs.add_image(image, expected_error=LOAD_HEADER, crc=crc, ens=ens)
    offset = (model.image_beats(lanes) - 20) * model.BEAT_BYTES + 1
    original = model.pack(ens, lanes)
    image, crc = inputs.patched_image(ens, offset, bytes([original[offset] ^ 0x10]),
                                      fix_crc=False)
    bad_crc = inputs.add_image(image, expected_error=LOAD_CRC, crc=crc, ens=ens)
    return bad_header, bad_crc


def fence_rb_fail(g, inputs):
    script = one_model(g, inputs, 400)
    bad_header, bad_crc = bad_images(inputs, script.recipes[0][0])
    script.config(0, 0)
    script.load(0)
    script.marker()
    script.check()
    script.play(spaced(script.take(20), 8))

    # Engine 1's readback fails with both engines in service, then a load that ends before
    # its readback must not keep naming engine 1
    for early in ("misaligned", "header", "crc"):
        if script.load(0, fault=0b10, fault_kind=model.LOAD_ECC) == model.LOAD_OK:
            raise SystemExit("gen: the load with engine 1's readback fault succeeded")
        script.check()
        if early == "misaligned":
            script.early_end(0, offset=16)
        else:
            script.early_end(bad_header if early == "header" else bad_crc)
        script.check()

    # Recovery from a hard fault: with engine 1 fenced the load succeeds and RB_FAIL names
    # engine 1, and misaligned starts of both kinds then report 0
    script.fence(0b10)
    if script.load(0, fault=0b10, fault_kind=model.LOAD_READBACK) != model.LOAD_OK:
        raise SystemExit("gen: the load with engine 1 fenced failed")
    script.check()
    script.early_end(0, offset=16)
    script.check()
    script.early_end(0, background=True, offset=128)
    script.check()
    script.play(spaced(script.take(40), 16))

    # A fenced load that fails its CRC reports 0 as well, then a clean load and the unfence
    script.load(0, fault=0b10, fault_kind=model.LOAD_READBACK)
    script.early_end(bad_crc)
    script.check()
    script.load(0)
    script.fence(0)
    script.check()
    script.marker()
    script.play(spaced(script.take(60), 8))
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# fence_scrub_copy: a fenced engine's scrubber sweeps its valid copies only


def fence_scrub_copy(g, inputs):
    lanes = inputs.lanes
    script = one_model(g, inputs, 300)
    script.config(0, 0)
    script.load(0)
    script.marker()
    script.check()
    script.play(spaced(script.take(20), 8))

    # Engine 1 fenced with AUTO set, and a load whose readback fails in engine 1 alone: the
    # load succeeds and engine 1's copy of bank 0 stays invalid. A UE planted in that copy
    # must never be swept, counted, logged or marked in BANK_UE.
    script.fence(AUTO | 0b10)
    if script.load(0, fault=0b10, fault_kind=model.LOAD_ECC) != model.LOAD_OK:
        raise SystemExit("gen: the load with engine 1 fenced failed")
    script.check()
    script.mark(1, 0, lanes - 1, 4, 9 + 16 * 3, ue_bits(4))
    script.scrub_watch(frozen=0b1110, quiet=True)
    script.check()
    script.play(spaced(script.take(40), 16))
    script.check()

    # After a clean load engine 1's copy is valid again and its scrubber sweeps it while the
    # engine stays fenced: a UE injected there is found on every sweep, fences nothing more
    # and refuses nothing, sets engine 1's BANK_UE and reaches the scrub log
    script.load(0)
    script.check()
    script.mark(1, 0, lanes - 1, 4, 9 + 16 * 3, ue_bits(4), inject=True)
    script.scrub_watch(frozen=0b1010, quiet=False, log_ue=True)
    script.check()

    # BANK_UE keeps engine 1 out until the bank is loaded again
    if script.fence(AUTO) != RESULT_REFUSED:
        raise SystemExit("gen: the unfence with BANK_UE set was not refused")
    script.check()
    script.load(0)
    script.fence(AUTO)
    script.check()
    script.marker()
    script.play(spaced(script.take(60), 8))
    script.check()
    script.finish()


def tests(g):
    return {
        "reg_strobes": lambda inputs: reg_strobes(g, inputs),
        "fence_rb_fail": lambda inputs: fence_rb_fail(g, inputs),
        "fence_scrub_copy": lambda inputs: fence_scrub_copy(g, inputs),
        "fence_full_rate": lambda inputs: fence_full_rate(g, inputs),
        "fence_offsets": lambda inputs: fence_offsets(g, inputs),
        "fence_load": lambda inputs: fence_load(g, inputs),
        "fence_limits": lambda inputs: fence_limits(g, inputs),
        "fence_same_cycle": lambda inputs: fence_same_cycle(g, inputs),
    }
