#!/usr/bin/env python3
# Trigger limit test inputs

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import gen_hist  # noqa: E402
import oph_limit as limit  # noqa: E402
import oph_model as model  # noqa: E402

# Model cycles between the anchors of two epochs, and before an anchor for the writes that
# precede it; every bucket is disabled across the gap, so its length does not matter
EPOCH_SPAN = 1 << 40
EPOCH_BEFORE = 1000

# Planned writes are this far apart at least, and stay clear of the windows of the writes
# that the testbench makes at run time
WRITE_SPACING = 10

# The buckets' timelines run this long after the last trigger of an epoch
END_MARGIN = 600

# Registers outside the limits that the plans write
FENCE_CTRL = 0x7C0
FENCE_ENGINE_1 = 0x2
IRQ_STATUS = limit.IRQ_STATUS
IRQ_LIMIT_BIT = 1 << limit.IRQ_LIMIT

# Register kinds of the timelines, as oph_tb_limit.svh names them
LINE_LEVEL = 0
LINE_COUNT = 1
LINE_CAUSE = 2
LINE_CTRL = 3

# A held decision register write commits the cycle after the last trigger of its bank and
# raises BVALID in the next
HELD_BVALID_AFTER = 2

EVENT_CYCLES = model.EVENT_SLOT_CYCLES
LAST_BEAT = model.BEATS_PER_EVENT - 1


class Epoch:
    """Traffic and writes at cycles counted from one anchor that the testbench picks."""

    def __init__(self, index, base, lead):
        self.index = index
        self.base = base
        self.lead = lead
        self.writes = []
        self.model_writes = []
        self.reads = []
        self.units = []
        self.firsts = []
        self.segment = None
        self.first_beat = None
        self.quiet = []
        self.ops = []
        self.reset_at = None
        self.end = None
        self.actions = {}
        self.sink = []

    def write(self, cycle, address, data, bvalid=None):
        self.writes.append({"cycle": int(cycle), "bvalid": int(cycle if bvalid is None else bvalid),
                            "address": int(address), "data": int(data) & limit.PERIOD_MASK})

    def read(self, cycle, address):
        self.reads.append((int(cycle), int(address)))

    def fenced_between(self):
        """Cycles in which FENCED has a bit set, from the planned FENCE_CTRL writes."""
        spans = []
        start = None
        for w in sorted(self.writes, key=lambda w: w["bvalid"]):
            if w["address"] != FENCE_CTRL:
                continue
            if w["data"] & 3 and start is None:
                start = w["bvalid"] + 2
            elif not w["data"] & 3 and start is not None:
                spans.append((start, w["bvalid"] + 1))
                start = None
        if start is not None:
            spans.append((start, None))
        return spans

    def add_traffic(self, events, first, spacing=EVENT_CYCLES):
        """Whole events at full rate from a first beat, one per 16 cycles where an engine is
        fenced. Returns the first-beat cycle of each."""
        spans = self.fenced_between()
        cycle = first
        out = []
        for k in range(len(events)):
            if self.firsts:
                cycle = max(cycle, self.firsts[-1] + spacing)
                fenced = any(low <= cycle and (high is None or cycle <= high)
                             for low, high in spans)
                if fenced:
                    cycle = max(cycle, self.firsts[-1] + LAST_BEAT + model.HALF_RATE_GAP)
            self.units.append(events[k:k + 1])
            self.firsts.append(cycle)
            out.append(cycle)
        return out


class Plan:
    """Epochs of one test with the bucket model and the ingest run over them."""

    def __init__(self, g, inputs, banks, maps):
        self.g = g
        self.inputs = inputs
        self.lanes = inputs.lanes
        self.banks = banks
        self.recipes = [(inputs.images[image]["ens"], inputs.configs[config])
                        for image, config in banks]
        self.limits = limit.Limits(-EPOCH_BEFORE)
        for bank in range(model.NUM_BANKS):
            for region in range(model.NUM_REGIONS):
                self.limits.preset(limit.map_address(bank, region), maps[bank][region])
        self.ingest = model.IngestState.loaded((0,))
        self.epochs = []
        self.segment = 0
        self.expected = {}
        self.planned = {}
        self.lines = []
        self.totals = {"limited": 0, "passed": 0, "decisions": 0}

    # Epochs
    def epoch(self, lead=60):
        e = Epoch(len(self.epochs), len(self.epochs) * EPOCH_SPAN, lead)
        self.epochs.append(e)
        return e

    def reset(self):
        """Reset after the last epoch: buckets, maps and ingest from their reset values."""
        base = len(self.epochs) * EPOCH_SPAN
        self.limits = limit.Limits(base - EPOCH_BEFORE)
        self.ingest = model.IngestState()

    def loaded(self, banks=(0,)):
        """A load of the testbench's between epochs."""
        for bank in banks:
            self.ingest.bank_valid[bank] = 1
            for engine in range(model.NUM_ENGINES):
                self.ingest.copy_valid[engine][bank] = 1

    def add_unit(self, event, gaps, state):
        """A unit outside the epochs, played by the testbench itself."""
        segment = self.segment
        self.segment += 1
        index = len(self.inputs.stream.units)
        self.inputs.stream.add(segment, event, gaps, len(gaps), state=state)
        return segment, index

    def check_writes(self, e):
        cycles = sorted(w["cycle"] for w in e.writes)
        for a, b in zip(cycles, cycles[1:]):
            if b - a < WRITE_SPACING:
                raise SystemExit(f"gen: epoch {e.index} plans writes at {a} and {b}")
        for w in e.writes:
            for low, high in e.quiet:
                if low <= w["cycle"] <= high or low <= w["bvalid"] <= high:
                    raise SystemExit(f"gen: epoch {e.index} plans a write at {w['cycle']} in "
                                     f"the window {low} to {high}")

    def finish(self, e):
        """Outcomes, triggers, decisions and bucket timelines of one epoch."""
        self.check_writes(e)
        stream = self.inputs.stream
        first_index = len(stream.units)
        e.segment = self.segment if e.units else None
        if e.units:
            self.segment += 1
            previous_last = None
            for unit, first in zip(e.units, e.firsts):
                gap = 0 if previous_last is None else first - previous_last - 1
                stream.add(e.segment, unit, [gap] + [0] * LAST_BEAT, 8, state=self.g.LIVE)
                previous_last = first + LAST_BEAT
            e.first_beat = e.firsts[0]

        # Ingest over the epoch's beats with the fence writes and the loader's changes
        beats = [(e.base + first + b, b == LAST_BEAT) for first in e.firsts
                 for b in range(model.BEATS_PER_EVENT)]
        ops = [model.op_fence(e.base + w["bvalid"], w["data"] & 3, w["data"] & 0x100)
               for w in e.writes if w["address"] == FENCE_CTRL]
        ops += [op._replace(cycle=e.base + op.cycle) for op in e.ops]
        end = None
        if e.reset_at is not None:
            beats = [b for b in beats if b[0] < e.base + e.reset_at - 1]
            end = e.base + e.reset_at
        result = model.ingest(beats, ops, self.ingest, end_cycle=end)
        for arm in result["arms"]:
            if arm["result"] != "armed":
                raise SystemExit(f"gen: the arm for seq {arm['seq']} would be refused")
        events = result["events"]
        if len(events) != len(e.units) and e.reset_at is None:
            raise SystemExit(f"gen: epoch {e.index} has {len(events)} events for "
                             f"{len(e.units)} units")

        # Decisions of the accepted events that trigger before a reset
        rows = []
        for event in events:
            index = first_index + event["first_beat"] // model.BEATS_PER_EVENT
            outcome = event["outcome"]
            trigger = event["trigger"]
            if outcome != model.OUTCOME_ACCEPTED and e.reset_at is None:
                raise SystemExit(f"gen: event {index} of epoch {e.index} is "
                                 f"{model.OUTCOME_NAMES[outcome]}")
            if outcome == model.OUTCOME_ACCEPTED and (e.reset_at is None
                                                      or trigger < e.base + e.reset_at - 2):
                rows.append((index, event))
            self.planned[index] = (e.index, event["first"] - e.base,
                                   -1 if trigger is None else trigger - e.base)
        for k in range(len(events), len(e.units)):
            self.planned[first_index + k] = (e.index, e.firsts[k], -1)
        if e.reset_at is not None:
            # Events whose trigger would fall at the reset are lost with it
            for index, event in [(first_index + ev["first_beat"] // 8, ev) for ev in events]:
                if event["trigger"] is not None and event["trigger"] >= e.base + e.reset_at - 2:
                    self.planned[index] = (e.index, event["first"] - e.base, -1)

        decisions = np.zeros(0, dtype=model.DECISION_DTYPE)
        triggers = []
        if rows:
            decisions = self.decide([index for index, _ in rows],
                                    [event for _, event in rows])
            triggers = [event["trigger"] for _, event in rows]

        # Buckets over the epoch's triggers and writes
        writes = [limit.Write(e.base + w["bvalid"], w["address"], w["data"]) for w in e.writes]
        writes += [limit.Write(e.base + c, a, d) for c, a, d in e.model_writes]
        last = max(triggers) - e.base if triggers else max(
            [w["bvalid"] for w in e.writes] + [0])
        e.end = max(last + END_MARGIN, max([c for c, _ in e.reads] + [0]) + 20)
        if e.reset_at is not None:
            e.end = e.reset_at - 2
        if len(decisions):
            decisions, _, _ = limit.limit_decisions(decisions, triggers, writes, self.limits,
                                                    e.base + e.end)
        else:
            self.limits.run([], [], [], [], [], writes, e.base + e.end)
        for (index, _), d in zip(rows, decisions):
            self.expected[index] = d
        self.totals["decisions"] += len(decisions)
        self.totals["limited"] += int(decisions["limited"].sum()) if len(decisions) else 0
        self.totals["passed"] += int(decisions["pass"].sum()) if len(decisions) else 0
        self.timelines(e)
        self.g.progress(f"limit epoch {e.index}: {len(e.units)} events, {len(rows)} decided, "
                        f"{int(decisions['limited'].sum()) if len(decisions) else 0} limited, "
                        f"{len(e.writes)} planned writes, {len(e.reads)} planned reads, "
                        f"anchor to end {e.end} cycles")
        return decisions

    def decide(self, indices, events):
        """Decisions of accepted events, each with the model and registers of its bank."""
        units = np.concatenate([self.inputs.stream.events[i] for i in indices])
        out = np.zeros(len(indices), dtype=model.DECISION_DTYPE)
        banks = np.array([event["bank"] for event in events])
        seqs = np.array([event["seq"] for event in events], dtype=np.int64)
        for bank, (ens, config) in enumerate(self.recipes):
            rows = np.nonzero(banks == bank)[0]
            if rows.size == 0:
                continue
            scores = model.scores(ens, units[rows], self.lanes)
            found = model.decisions_from_scores(scores, units[rows], config, 0, bank)
            found["seq"] = seqs[rows] & model.SEQ_MASK
            out[rows] = found
        return out

    def timelines(self, e):
        """Changes of LEVEL, LIMIT_COUNT, the cause and LIMIT_CTRL over the epoch, by cycle
        from the anchor."""
        low = e.base - EPOCH_BEFORE
        high = e.base + e.end
        limits = self.limits

        def clip(changes):
            inside = [(c, v) for c, v in changes if low < c <= high]
            before = [v for c, v in changes if c <= low]
            start = before[-1] if before else changes[0][1]
            return [(low, start)] + inside

        for b in range(limit.NUM_BUCKETS):
            for c, v in clip(limits.levels[b].changes()):
                self.lines.append((LINE_LEVEL, e.index, b, c - e.base, v))
            for c, v in clip(limits.counts[b].changes()):
                self.lines.append((LINE_COUNT, e.index, b, c - e.base, v))
        points = sorted({low} | {c for c in limits.cause_sets + limits.cause_clears
                                 if low < c <= high})
        value = None
        for c in points:
            now = limits.cause_at(c)
            if now != value:
                self.lines.append((LINE_CAUSE, e.index, 0, c - e.base, now))
                value = now
        ctrl = 0
        self.lines.append((LINE_CTRL, e.index, 0, -EPOCH_BEFORE, self.ctrl_before(e)))
        for w in sorted(e.writes, key=lambda w: w["bvalid"]):
            if w["address"] == limit.LIMIT_CTRL:
                ctrl = w["data"] & limit.CTRL_ENABLE_MASK
                self.lines.append((LINE_CTRL, e.index, 0, w["bvalid"], ctrl))

    def ctrl_before(self, e):
        for earlier in reversed(self.epochs[:e.index]):
            writes = [w for w in earlier.writes if w["address"] == limit.LIMIT_CTRL]
            if earlier.reset_at is not None:
                return 0
            if writes:
                return max(writes, key=lambda w: w["bvalid"])["data"] & limit.CTRL_ENABLE_MASK
        return 0

    # Output
    def write(self):
        inputs = self.inputs
        m = inputs.manifest
        m["limit_epochs"] = len(self.epochs)
        for e in self.epochs:
            prefix = f"limit_epoch_{e.index}"
            m[f"{prefix}_lead"] = e.lead
            m[f"{prefix}_segment"] = -1 if e.segment is None else e.segment
            m[f"{prefix}_first_beat"] = -1 if e.first_beat is None else e.first_beat
            m[f"{prefix}_events"] = len(e.units)
            m[f"{prefix}_end"] = e.end
            m[f"{prefix}_reset_at"] = -1 if e.reset_at is None else e.reset_at
            m[f"{prefix}_sink_windows"] = len(e.sink)
            for k, (low, high, mode) in enumerate(e.sink):
                m[f"{prefix}_sink_{k}_from"] = low
                m[f"{prefix}_sink_{k}_to"] = high
                m[f"{prefix}_sink_{k}_mode"] = mode
            for key, value in e.actions.items():
                m[f"{prefix}_{key}"] = int(value)
        with open(gen_hist.out_path(inputs, "limit_writes.txt"), "w") as handle:
            for e in self.epochs:
                for w in sorted(e.writes, key=lambda w: w["cycle"]):
                    handle.write(f"{e.index} {w['cycle']} {w['bvalid']} {w['address']} "
                                 f"{w['data']}\n")
        with open(gen_hist.out_path(inputs, "limit_reads.txt"), "w") as handle:
            for e in self.epochs:
                for cycle, address in sorted(e.reads):
                    handle.write(f"{e.index} {cycle} {address}\n")
        with open(gen_hist.out_path(inputs, "limit_timelines.txt"), "w") as handle:
            for kind, epoch, index, cycle, value in self.lines:
                handle.write(f"{kind} {epoch} {index} {cycle} {value}\n")
        count = len(inputs.stream.units)
        with open(gen_hist.out_path(inputs, "limit_events.txt"), "w") as handle:
            for index in range(count):
                epoch, first, trigger = self.planned.get(index, (-1, -1, -1))
                handle.write(f"{index} {epoch} {first} {trigger}\n")

        # Expected decisions of every event in the testbench's line format
        blank = np.zeros(1, dtype=model.DECISION_DTYPE)[0]
        with open(gen_hist.out_path(inputs, "limit_expect.txt"), "w") as handle:
            for index in range(count):
                d = self.expected.get(index, blank)
                handle.write(f"{int(d['class'])} {int(d['score'])} {int(d['code'])} "
                             f"{int(d['pass'])} {int(d['bank'])} "
                             + " ".join(str(int(s)) for s in d["scores"])
                             + f" {int(d['limited'])} {int(d['matched'])}\n")
        m["limit_decisions"] = self.totals["decisions"]
        m["limit_limited"] = self.totals["limited"]
        self.g.progress(f"limit plan: {len(self.epochs)} epochs, {self.totals['decisions']} "
                        f"decisions, {self.totals['passed']} pass, {self.totals['limited']} "
                        f"limited")


# ---------------------------------------------------------------------------
# Helpers of the tests


def all_pass_config(classes, codes, thresh=None):
    """Region r enables class classes[r] alone, which passes at any score unless thresh."""
    config = model.default_config()
    for r in range(model.NUM_REGIONS):
        config["class_en"][r] = 1 << classes[r]
        for c in range(model.NUM_CLASSES):
            config["thresh"][r][c] = model.SCORE_MIN
            config["code"][r][c] = codes[r]
    if thresh is not None:
        for r, value in thresh.items():
            config["thresh"][r][classes[r]] = value
    return model.check_config(config)


def events_of_regions(inputs, ens, regions):
    events = inputs.events(len(regions), ens)
    events["region"] = np.asarray(regions, dtype=np.uint8)
    return events


def spaced_writes(e, start, items):
    """Writes one after another from a cycle; returns the cycle after the last."""
    cycle = start
    for address, data in items:
        e.write(cycle, address, data)
        cycle += WRITE_SPACING
    return cycle


def bucket_demand(decisions, maps):
    """Passing decisions mapped to each bucket."""
    demand = [0] * limit.NUM_BUCKETS
    for d in decisions:
        if not d["pass"]:
            continue
        target = limit.bucket_of(maps[int(d["bank"])][int(d["region"])], int(d["class"]))
        if target is not None:
            demand[target] += 1
    return demand


def level_reads(e, first, last, step, buckets=range(limit.NUM_BUCKETS)):
    """LEVEL, LIMIT_COUNT, the cause and LIMIT_CTRL read in turn over a span of cycles."""
    buckets = list(buckets)
    k = 0
    for cycle in range(first, last, step):
        b = buckets[k % len(buckets)]
        kind = k % 4
        if kind == 0 or kind == 2:
            e.read(cycle, limit.level_address(b))
        elif kind == 1:
            e.read(cycle, limit.count_address(b))
        else:
            e.read(cycle, IRQ_STATUS if k % 8 == 3 else limit.LIMIT_CTRL)
        k += 1


def end_reads(e, cycle):
    for b in range(limit.NUM_BUCKETS):
        e.read(cycle + 12 * b, limit.level_address(b))
        e.read(cycle + 12 * b + 6, limit.count_address(b))
    e.read(cycle + 100, IRQ_STATUS)
    e.read(cycle + 106, limit.LIMIT_CTRL)


# ---------------------------------------------------------------------------
# Full rate over every region with 512 trees, a storm, a fence, a background load and a swap


STORM_REGION = 0
STORM_CLASS = 3
STORM_BIAS = 1 << 22

# The background load starts here at the earliest, and its quiet tail starts this long after
# the last planned write before the swap at the earliest
SHADOW_EARLIEST = 340
TAIL_AFTER_WRITES = 100


def limit_full_rate(g, inputs, count_a=700, count_fence=120, count_b=450):
    rng = inputs.rng
    lanes = inputs.lanes

    # Region 0's class 3 is the nuisance of bank 0 and region 2's class 3 a defect class of
    # the same index; region 2's class 5 is the nuisance of bank 1
    ens_a = inputs.ensemble(depth_min=5, depth_max=7, disabled_fraction=0.0)
    ens_a["bias"][STORM_REGION][STORM_CLASS] = STORM_BIAS
    ens_a["bias"][2][STORM_CLASS] = STORM_BIAS // 2
    ens_b = inputs.ensemble(depth_min=4, depth_max=7, disabled_fraction=0.0)
    ens_b["bias"][2][5] = STORM_BIAS
    image_a = inputs.add_ensemble_image(ens_a)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)

    # Timeline of the epoch, cycles from its anchor
    e_start = 40
    enable_at = 300
    first_beat = 500
    fence_at = 5200
    unfence_at = fence_at + 2 * EVENT_CYCLES * count_fence
    mid = first_beat + (fence_at - first_beat) // 2
    late_period_at = unfence_at + 3000

    # The background load ends within the quiet tail, whose start follows the image length.
    # Start a short image's load later, so that the load still spans the unfence and the last
    # write under traffic and the tail comes after them.
    load_floor = model.padded_image_beats(lanes) - 432
    tail_from = max(SHADOW_EARLIEST + load_floor, late_period_at + TAIL_AFTER_WRITES)
    shadow_at = tail_from - load_floor
    tail_to = tail_from + 9000
    load_quiet = (shadow_at - 30, shadow_at + 200)
    g.progress(f"limit_full_rate: background load from cycle {shadow_at}, quiet tail from "
               f"{tail_from} to {tail_to}")
    count_late = (tail_to + 200 - first_beat) // EVENT_CYCLES
    total = count_a + count_fence + count_late + count_b + 400

    # Events: the storm region heavy in the first part, even after
    regions = rng.integers(0, model.NUM_REGIONS, total)
    storm = rng.random(count_a) < 0.55
    regions[:count_a][storm] = STORM_REGION
    events = inputs.events(total, ens_a)
    events["region"] = regions.astype(np.uint8)
    sample = events[:3000]
    config_a = inputs.add_config(inputs.tuned_config(ens_a, sample, pass_fraction=0.6))
    config_b = inputs.add_config(inputs.tuned_config(ens_b, sample, pass_fraction=0.6))
    inputs.add_variant(image_a, config_a, 0)

    # Maps: region 0 and 3 class 3 share the storm's bucket 3, region 1's class 3 goes to
    # bucket 6 and region 2's to none; bank 1 renumbers its classes
    identity = list(range(model.NUM_CLASSES))
    maps_a = []
    for r in range(model.NUM_REGIONS):
        targets = list(rng.permutation(identity)) if r in (1, 2) else list(identity)
        others = [c for c in range(model.NUM_CLASSES) if targets[c] == STORM_CLASS and
                  c != STORM_CLASS]
        for c in others:
            targets[c] = targets[STORM_CLASS]
        targets[STORM_CLASS] = {0: 3, 1: 6, 2: None, 3: 3}[r]
        maps_a.append(limit.map_value([None if t is None else int(t) for t in targets]))
    maps_b = []
    for r in range(model.NUM_REGIONS):
        targets = [int(t) for t in rng.permutation(identity)]
        if r == 0:
            targets[STORM_CLASS] = None
        maps_b.append(limit.map_value(targets))
    plan = Plan(g, inputs, [(image_a, config_a), (image_b, config_b)],
                [maps_a, [limit.MAP_RESET] * model.NUM_REGIONS])
    e = plan.epoch(lead=80)
    e.quiet = [load_quiet, (tail_from, tail_to)]

    # Traffic through the fence and the load up to the swap, then in bank 1
    e.write(fence_at, FENCE_CTRL, FENCE_ENGINE_1)
    e.write(unfence_at, FENCE_CTRL, 0)
    e.add_traffic(events, first_beat)
    swap_index = next(k for k, f in enumerate(e.firsts) if f + LAST_BEAT >= tail_to + 100)
    stop = swap_index + count_b
    e.units = e.units[:stop]
    e.firsts = e.firsts[:stop]

    # Bank 0's traffic decides the periods: each bucket gets fewer tokens than passing
    # decisions, the storm's bucket far fewer
    span = e.firsts[swap_index] - first_beat
    pilot = model.expect(ens_a, events[:swap_index], inputs.configs[config_a], lanes)
    demand = bucket_demand(pilot, [maps_a, maps_a])
    periods = []
    bursts = []
    for b in range(limit.NUM_BUCKETS):
        share = 0.15 if b == STORM_CLASS else float(rng.uniform(0.4, 0.8))
        periods.append(max(9, int(span / max(1, demand[b] * share))))
        bursts.append(int(rng.integers(1, 7)))
    g.progress(f"limit_full_rate: passing decisions per bucket {demand}, periods {periods}, "
               f"bursts {bursts}")

    # Setup: maps of bank 0, periods and bursts, then every bucket enabled
    items = [(limit.map_address(0, r), maps_a[r]) for r in range(model.NUM_REGIONS)]
    items += [(limit.period_address(b), periods[b]) for b in range(limit.NUM_BUCKETS)]
    items += [(limit.burst_address(b), bursts[b]) for b in range(limit.NUM_BUCKETS)]
    spaced_writes(e, e_start, items)
    e.write(enable_at, limit.LIMIT_CTRL, 0xFF)

    # Writes under traffic: a period and a burst changed, the cause cleared
    e.write(mid, limit.period_address(5), periods[5] * 3 // 2)
    e.write(mid + 400, limit.burst_address(2), bursts[2] + 3)
    e.write(mid + 900, limit.period_address(STORM_CLASS), periods[STORM_CLASS] * 2)
    e.write(mid + 1300, IRQ_STATUS, IRQ_LIMIT_BIT)
    e.write(late_period_at, limit.period_address(1), max(9, periods[1] - 37))

    # Writes after the swap: another period, a burst, the cause cleared again
    after = e.firsts[swap_index] + 600
    e.write(after, limit.period_address(6), max(9, periods[6] // 3))
    e.write(after + 700, limit.burst_address(0), 1)
    e.write(after + 1500, IRQ_STATUS, IRQ_LIMIT_BIT)

    # The testbench's background load, bank 1's recipe and map, and the arm, in the windows
    e.actions.update({"shadow_at": shadow_at, "shadow_image": image_b, "shadow_bank": 1,
                      "shadow_config": config_b, "shadow_done_by": tail_to,
                      "tail_from": tail_from, "swap_seq": swap_index})
    for r in range(model.NUM_REGIONS):
        e.actions[f"shadow_map_{r}"] = maps_b[r]
        e.model_writes.append((tail_to, limit.map_address(1, r), maps_b[r]))
    e.ops = [model.op_load_start(shadow_at, background=True),
             model.op_load_end(tail_from + 2000),
             model.op_arm(tail_to - 20, swap_index)]

    # Record sink stalls over the swap and after it
    e.sink = [(e.firsts[swap_index] - 1500, e.firsts[swap_index] + 800, 1),
              (e.firsts[swap_index] + 900, e.firsts[-1] + 100, 2)]

    # Reads all along, then at the end
    level_reads(e, first_beat, e.firsts[-1], 97)
    end_reads(e, e.firsts[-1] + 200)
    decisions = plan.finish(e)
    plan.write()

    # The region whose class 3 has no bucket is never limited, and the storm is
    banks = decisions["bank"]
    killer = (decisions["region"] == 2) & (decisions["class"] == STORM_CLASS) & (banks == 0)
    storm_rows = ((decisions["region"] == STORM_REGION) & (decisions["class"] == STORM_CLASS)
                  & (banks == 0))
    if decisions["limited"][killer].any():
        raise SystemExit("gen: a decision of region 2 class 3 is limited")
    if not decisions["limited"][storm_rows].any():
        raise SystemExit("gen: the storm is never limited")
    # Every bucket limits at the full size. The coverage run takes the same plan at fewer lanes,
    # whose scores differ, and there only reports a bucket that limits nothing.
    for b in range(limit.NUM_BUCKETS):
        if plan.limits.count_at(b, e.base + e.end) == 0:
            if lanes == model.MAX_LANES:
                raise SystemExit(f"gen: bucket {b} limits nothing")
            print(f"gen: bucket {b} limits nothing at {lanes} lanes")
    inputs.manifest["limit_swap_seq"] = swap_index
    inputs.manifest["limit_killer_decisions"] = int(killer.sum())
    g.progress(f"limit_full_rate: {len(e.units)} events, swap at {swap_index}, storm "
               f"{int(storm_rows.sum())} decisions with {int(decisions['limited'][storm_rows].sum())} "
               f"limited, {int(killer.sum())} region 2 class 3 decisions never limited, "
               f"counts {[plan.limits.count_at(b, e.base + e.end) for b in range(8)]}")


# ---------------------------------------------------------------------------
# Writes of every kind at the cycles where they meet tokens and decisions


def next_read(e, decisions_reads, bucket, after):
    for cycle in decisions_reads[bucket]:
        if cycle >= after:
            return cycle
    raise SystemExit(f"gen: no decision of bucket {bucket} after cycle {after}")


def probe(plan, e, decisions, triggers, until):
    """The buckets after the epoch's writes so far, run to a cycle."""
    limits = limit.Limits(e.base - EPOCH_BEFORE)
    writes = [limit.Write(e.base + w["bvalid"], w["address"], w["data"]) for w in e.writes]
    keep = [k for k, t in enumerate(triggers) if t - 1 < e.base + until]
    limits.run(np.asarray(triggers)[keep], decisions["pass"][keep], decisions["bank"][keep],
               decisions["region"][keep], decisions["class"][keep], writes, e.base + until)
    return limits


def limit_writes(g, inputs):
    rng = inputs.rng
    lanes = inputs.lanes
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)
    ens_b = inputs.ensemble()
    image_b = inputs.add_ensemble_image(ens_b)

    # Region r decides class r alone; region 3 passes about half of its decisions
    probe_events = inputs.events(400, ens)
    probe_events["region"] = 3
    scores = model.scores(ens, probe_events, lanes)[:, 3]
    config = all_pass_config([0, 1, 2, 3], [1, 2, 3, 4], {3: int(np.median(scores))})
    config_index = inputs.add_config(config)
    config_b = inputs.add_config(all_pass_config([0, 1, 2, 3], [9, 10, 11, 12]))
    inputs.add_variant(image, config_index, 0)
    identity = [limit.MAP_RESET] * model.NUM_REGIONS
    plan = Plan(g, inputs, [(image, config_index), (image_b, config_b)], [identity, identity])

    # Epoch 0: unbroken traffic with the regions in turn, so bucket r is read every 32 cycles
    e = plan.epoch(lead=60)
    first_beat = 400
    count = 1200
    events = events_of_regions(inputs, ens, [k % 4 for k in range(count)])
    firsts = e.add_traffic(events, first_beat)
    triggers = [e.base + f + LAST_BEAT + model.LATENCY for f in firsts]
    reads = {b: [f + LAST_BEAT + model.LATENCY - 1 for k, f in enumerate(firsts) if k % 4 == b]
             for b in range(4)}
    units = np.concatenate(e.units)
    decisions = model.decisions_from_scores(model.scores(ens, units, lanes), units, config)

    # Setup while disabled
    periods = [40, 64, 100, 0]
    cycle = spaced_writes(e, 20, [(limit.period_address(b), periods[b]) for b in range(4)]
                          + [(limit.burst_address(b), v) for b, v in enumerate([3, 1, 0, 3])])
    enables = 0x0F
    e.write(cycle, limit.LIMIT_CTRL, enables)
    cursor = first_beat + 400
    cases = {"burst": 0, "meet": 0, "period": 0, "enable": 0, "disable": 0, "drain": 0}

    def ctrl(at, mask):
        e.write(at, limit.LIMIT_CTRL, mask)

    # LIMIT_BURST around a token add and a take of bucket 0, at, above and below LEVEL. Each
    # case refills the bucket by an enable just after a read, so that LEVEL and the next add
    # are known: with a period of 40 a take comes before the add, which finds LEVEL below the
    # burst; with a period of 12 the add comes first and finds the bucket full.
    for anchor_kind in ("add", "full", "take"):
        for offset in (-2, -1, 0, 1, 2):
            for delta in (-1, 0, 1):
                period = 12 if anchor_kind == "full" else periods[0]
                e.write(cursor, limit.period_address(0), period)
                e.write(cursor + WRITE_SPACING, limit.burst_address(0), int(rng.integers(2, 5)))
                ctrl(cursor + 2 * WRITE_SPACING, enables & ~0x1)
                enabled_at = next_read(e, reads, 0, cursor + 3 * WRITE_SPACING - 2) + 2
                ctrl(enabled_at, enables)
                if anchor_kind == "take":
                    anchor = next_read(e, reads, 0, enabled_at + 1)
                else:
                    anchor = enabled_at + period
                at = anchor + offset
                level = probe(plan, e, decisions, triggers, at + 1).level_at(0, e.base + at)
                e.write(at, limit.burst_address(0), max(0, level + delta))
                cases["burst"] += 1
                for k in (-3, 0, 4, 8):
                    e.read(at + k, limit.level_address(0))
                cursor = at + 2 * WRITE_SPACING

    # A token due in the cycle a decision reads: from LEVEL 0 the decision is limited, from
    # LEVEL 1 it takes and the add keeps LEVEL; a period write puts the token on the read
    for fill in (1, 2, 1, 2):
        e.write(cursor, limit.period_address(0), 1000)
        e.write(cursor + WRITE_SPACING, limit.burst_address(0), fill)
        ctrl(cursor + 2 * WRITE_SPACING, enables & ~0x1)
        enabled_at = cursor + 3 * WRITE_SPACING
        ctrl(enabled_at, enables)
        drained = next_read(e, reads, 0, enabled_at + 2)
        meet = next_read(e, reads, 0, drained + 2 * WRITE_SPACING + 1)
        at = meet - 2 * WRITE_SPACING
        e.write(at, limit.period_address(0), meet - at)
        for k in (-2, 2, 6):
            e.read(meet + k, limit.level_address(0))
        cases["meet"] += 1
        cursor = meet + 3 * WRITE_SPACING
    e.write(cursor, limit.period_address(0), periods[0])
    cursor += 2 * WRITE_SPACING

    # LIMIT_PERIOD of bucket 1 rewritten every 40 cycles with the same value, then larger
    for k in range(24):
        e.write(cursor, limit.period_address(1), periods[1])
        e.read(cursor + 5, limit.level_address(1))
        cursor += 40
        cases["period"] += 1
    for k in range(12):
        e.write(cursor, limit.period_address(1), 200 + 8 * (k % 2))
        e.read(cursor + 5, limit.level_address(1))
        cursor += 40
        cases["period"] += 1
    e.write(cursor, limit.period_address(1), periods[1])
    cursor += 60

    # Bucket 2 with burst 0: enable and disable meet the read of a decision
    for offset in (-2, -1, 0, 1, 2):
        at = next_read(e, reads, 2, cursor + WRITE_SPACING) + offset
        ctrl(at, enables & ~0x4)
        e.read(at + 3, limit.LIMIT_CTRL)
        at = next_read(e, reads, 2, at + 3 * WRITE_SPACING) + offset
        ctrl(at, enables)
        e.read(at + 3, limit.level_address(2))
        cases["disable"] += 1
        cases["enable"] += 1
        cursor = at + 3 * WRITE_SPACING

    # Bucket 3 with period 0 gives its burst per enable, then burst 0 limits every pass
    for fill in (3, 2, 0):
        e.write(cursor, limit.burst_address(3), fill)
        ctrl(cursor + WRITE_SPACING, enables & ~0x8)
        ctrl(cursor + 2 * WRITE_SPACING, enables)
        for k in range(6):
            e.read(cursor + 2 * WRITE_SPACING + 40 * k + 5, limit.level_address(3))
        cursor += 2 * WRITE_SPACING + 300
        cases["drain"] += 1
    e.write(cursor, IRQ_STATUS, IRQ_LIMIT_BIT)
    e.read(cursor + 3, IRQ_STATUS)
    cursor += 40
    last_first = next(f for f in firsts if f + LAST_BEAT + model.LATENCY > cursor + 200)
    keep = firsts.index(last_first) + 1
    e.units = e.units[:keep]
    e.firsts = e.firsts[:keep]
    ctrl(e.firsts[-1] + LAST_BEAT + model.LATENCY + 40, 0)
    end_reads(e, e.firsts[-1] + LAST_BEAT + model.LATENCY + 80)
    plan.finish(e)
    g.progress(f"limit_writes epoch 0: cases {cases}")

    # Between the epochs the testbench loads bank 1 in the background, writes its recipe and
    # a map that gives region 0 no bucket, and arms a swap
    maps_b = [limit.map_value([None] + list(range(1, 8)))] + [limit.MAP_RESET] * 3
    plan.loaded((1,))
    for r in range(model.NUM_REGIONS):
        plan.limits.preset(limit.map_address(1, r), maps_b[r])
        inputs.manifest[f"limit_bank1_map_{r}"] = maps_b[r]
    inputs.manifest["limit_bank1_image"] = image_b
    inputs.manifest["limit_bank1_config"] = config_b

    # Epoch 1: bucket 0 limits every pass of region 0 in bank 0. After the swap to bank 1 a
    # map write to bank 0 waits for bank 0's events; after the swap back they have no bucket.
    e = plan.epoch(lead=60)
    count = 360
    events = events_of_regions(inputs, ens_b, [0 if k % 2 == 0 else 1 + (k // 2) % 3
                                               for k in range(count)])
    swap_seq = plan.ingest.next_seq + 60
    back_seq = swap_seq + 160
    e.write(20, limit.burst_address(0), 0)
    e.write(30, limit.period_address(0), 0)
    e.write(40, limit.LIMIT_CTRL, 0x01)
    firsts = e.add_traffic(events, 300)
    swap_first = firsts[swap_seq - plan.ingest.next_seq]
    swap_decide = swap_first + LAST_BEAT
    last_old = swap_decide - EVENT_CYCLES + model.LATENCY
    held_at = swap_decide + 4
    new_map = limit.map_value([None] + list(range(1, 8)))
    e.write(held_at, limit.map_address(0, 0), new_map, bvalid=last_old + HELD_BVALID_AFTER)
    arm_at = last_old + 40
    e.quiet = [(arm_at - 20, arm_at + 300)]
    back_first = firsts[back_seq - plan.ingest.next_seq]
    if back_first < arm_at + 400:
        raise SystemExit("gen: the swap back comes before its arm")
    e.actions.update({"arm_at": arm_at, "arm_seq": back_seq, "arm_by": arm_at + 300,
                      "first_swap_seq": swap_seq})
    e.ops = [model.op_arm(-200, swap_seq), model.op_arm(arm_at + 10, back_seq)]
    ctrl(e.firsts[-1] + LAST_BEAT + model.LATENCY + 40, 0)
    for k in range(swap_first - 40, last_old + 20, 12):
        e.read(k, limit.level_address(0))
    end_reads(e, e.firsts[-1] + LAST_BEAT + model.LATENCY + 80)
    decisions = plan.finish(e)
    plan.write()
    inputs.manifest["limit_held_write_bvalid"] = last_old + HELD_BVALID_AFTER
    old = decisions[(decisions["bank"] == 0) & (decisions["region"] == 0)]
    g.progress(f"limit_writes epoch 1: swap at {swap_seq}, back at {back_seq}, held map write "
               f"from {held_at} to BVALID {last_old + HELD_BVALID_AFTER}, "
               f"{int(old['limited'].sum())} of {len(old)} region 0 decisions of bank 0 limited")


# ---------------------------------------------------------------------------
# Reset during limited traffic, then the reset values and limits from reset


def limit_reset(g, inputs):
    rng = inputs.rng
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)
    config = inputs.add_config(all_pass_config([0, 2, 5, 7], [1, 3, 6, 8]))
    inputs.add_variant(image, config, 0)
    maps = [limit.map_value([0, 1, 1, 3, 4, 5, 5, 2])] * model.NUM_REGIONS
    plan = Plan(g, inputs, [(image, config), (image, config)],
                [maps, [limit.MAP_RESET] * model.NUM_REGIONS])

    # Epoch 0: a map, every bucket limiting, a reset between two triggers
    e = plan.epoch(lead=60)
    items = [(limit.map_address(0, r), maps[r]) for r in range(model.NUM_REGIONS)]
    items += [(limit.period_address(b), int(rng.integers(20, 90))) for b in range(8)]
    items += [(limit.burst_address(b), int(rng.integers(0, 4))) for b in range(8)]
    cycle = spaced_writes(e, 20, items)
    e.write(cycle, limit.LIMIT_CTRL, 0xFF)
    count = 260
    events = events_of_regions(inputs, ens, rng.integers(0, 4, count))
    firsts = e.add_traffic(events, cycle + 100)
    cut = 180
    e.reset_at = firsts[cut] + LAST_BEAT + model.LATENCY + 4
    level_reads(e, firsts[0], e.reset_at - 120, 13)
    plan.finish(e)

    # The unit whose first beat is in the first cycle after reset, rejected with no bank valid
    segment, index = plan.add_unit(events_of_regions(inputs, ens, [1]), [0] * 8, g.CLOSED)
    inputs.manifest["limit_reset_segment"] = segment
    inputs.manifest["limit_reset_index"] = index
    inputs.manifest["limit_reset_burst"] = 5
    inputs.manifest["limit_reset_bucket"] = 3

    # Epoch 1 after a reset and a load: maps at identity, BURST[3] from the first cycle
    plan.reset()
    plan.loaded((0,))
    e = plan.epoch(lead=60)
    e.model_writes.append((-EPOCH_BEFORE + 1, limit.burst_address(3), 5))
    items = [(limit.period_address(b), int(rng.integers(30, 120))) for b in range(8) if b != 3]
    items += [(limit.burst_address(b), int(rng.integers(0, 3))) for b in range(8) if b != 3]
    cycle = spaced_writes(e, 20, items)
    e.write(cycle, limit.LIMIT_CTRL, 0xFF)
    events = events_of_regions(inputs, ens, rng.integers(0, 4, 200))
    firsts = e.add_traffic(events, cycle + 100)
    level_reads(e, firsts[0], firsts[-1], 17)
    end_reads(e, firsts[-1] + LAST_BEAT + model.LATENCY + 60)
    decisions = plan.finish(e)
    plan.write()
    g.progress(f"limit_reset: reset at cycle {plan.epochs[0].reset_at} of epoch 0, "
               f"{int(decisions['limited'].sum())} of {len(decisions)} limited after it")


# ---------------------------------------------------------------------------
# LIMIT_COUNT of every bucket at its limit, past it and cleared around an increment


# Cases per bucket: two that time the increment, three past the limit, three clears
COUNT_CASES = 8


def limit_counters(g, inputs):
    lanes = inputs.lanes
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)
    classes = [0, 1, 2, 3]
    config = all_pass_config(classes, [1, 2, 3, 4])
    config_index = inputs.add_config(config)
    inputs.add_variant(image, config_index, 0)
    identity = [limit.MAP_RESET] * model.NUM_REGIONS
    plan = Plan(g, inputs, [(image, config_index), (image, config_index)], [identity, identity])

    # Bucket b takes the passing decisions of region b mod 4, whose map the testbench writes
    # before the bucket's cases
    regions = [b % model.NUM_REGIONS for b in range(limit.NUM_BUCKETS) for _ in range(COUNT_CASES)]
    maps = [limit.map_value([b] * model.NUM_CLASSES) for b in range(limit.NUM_BUCKETS)]
    first_segment = plan.segment
    indices = []
    events = events_of_regions(inputs, ens, regions)
    for k in range(len(regions)):
        _, index = plan.add_unit(events[k:k + 1], [0] * model.BEATS_PER_EVENT, g.LIVE)
        indices.append(index)

    # Every bucket enabled with burst and period 0 limits every passing decision
    decisions = model.decisions_from_scores(model.scores(ens, events, lanes), events, config)
    triggers = [EPOCH_BEFORE * (k + 2) for k in range(len(indices))]
    writes = [limit.Write(EPOCH_BEFORE // 2, limit.LIMIT_CTRL, limit.CTRL_ENABLE_MASK)]
    for b in range(limit.NUM_BUCKETS):
        writes.append(limit.Write(triggers[b * COUNT_CASES] - EPOCH_BEFORE // 2,
                                  limit.map_address(0, b % model.NUM_REGIONS), maps[b]))
    decisions, limits, _ = limit.limit_decisions(decisions, triggers, writes,
                                                 limit.Limits(0), triggers[-1] + 1)
    if not decisions["limited"].all():
        raise SystemExit("gen: the model passes a decision of an empty bucket")
    for index, d in zip(indices, decisions):
        plan.expected[index] = d
    plan.totals["decisions"] = len(decisions)
    plan.totals["limited"] = int(decisions["limited"].sum())
    counts = [limits.count_at(b, triggers[-1] + 1) for b in range(limit.NUM_BUCKETS)]
    if counts != [COUNT_CASES] * limit.NUM_BUCKETS:
        raise SystemExit(f"gen: the model counts {counts} limited decisions per bucket")

    m = inputs.manifest
    m["limit_counters_segment"] = first_segment
    m["limit_counters_cases"] = COUNT_CASES
    for b in range(limit.NUM_BUCKETS):
        m[f"limit_counters_map_{b}"] = maps[b]
    plan.write()
    g.progress(f"limit_counters: {COUNT_CASES} limited decisions per bucket, segments "
               f"{first_segment} to {plan.segment - 1}")


def tests(g):
    """Tests to add to the generator's table, given the generator module."""
    return {
        "limit_full_rate": lambda inputs: limit_full_rate(g, inputs),
        "limit_writes": lambda inputs: limit_writes(g, inputs),
        "limit_reset": lambda inputs: limit_reset(g, inputs),
        "limit_counters": lambda inputs: limit_counters(g, inputs),
    }
