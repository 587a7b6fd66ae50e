#!/usr/bin/env python3
# One-cycle reset test inputs

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import gen_ch2  # noqa: E402
import gen_hist  # noqa: E402
import oph_hist as hist  # noqa: E402
import oph_limit as limit  # noqa: E402
import oph_model as model  # noqa: E402
import oph_pair as pair  # noqa: E402

LAST_BEAT = model.BEATS_PER_EVENT - 1
EVENT_CYCLES = model.EVENT_SLOT_CYCLES

# Registers outside the histogram, limit and second-channel models that the plans write
FENCE_CTRL = 0x7C0
SCRUB_CTRL = 0x700
SCRUB_ENABLE = 0x1
SCRUB_INTERVAL_SHIFT = 16

# HIST_CTRL of the two first cases: clear and enable with both banks, in each mode
SHORT_CTRL = [hist.CTRL_CLEAR | hist.CTRL_BANKS | hist.CTRL_ENABLE,
              hist.CTRL_CLEAR | hist.CTRL_BANKS | hist.CTRL_MODE | hist.CTRL_ENABLE]


# ---------------------------------------------------------------------------
# Histogram unit across a one-cycle reset


SHORT_EVENTS = 4
SHORT_CHECK_EVENTS = 240

# The first cases reset in the third cycle after the first event's trigger
SHORT_CASE_OFFSET = model.LATENCY + 3

# The loop resets at every cycle from the first event's eighth beat to a few cycles after
# its updates are written: in both modes from a few cycles before its trigger, where the modes
# differ, and in each mode in turn before that
SHORT_PAST_UPDATE = 3
SHORT_BEFORE_TRIGGER = 2


def short_runs():
    """(offset from the first eighth beat, mode) of every run of the loop."""
    runs = []
    for offset in range(model.LATENCY + hist.UPDATE_CYCLES + SHORT_PAST_UPDATE + 1):
        if offset < model.LATENCY - SHORT_BEFORE_TRIGGER:
            runs.append((offset, offset % 2))
        else:
            runs += [(offset, hist.MODE_WINNER), (offset, hist.MODE_ALL)]
    return runs


def hist_reset_short(g, inputs):
    rng = inputs.rng
    lanes = inputs.lanes
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)

    # The decision registers keep their reset values, which enable every class of every region,
    # so the runs need no register writes after each reset
    config = model.default_config()
    inputs.add_variant(image, inputs.add_config(config))
    stream = inputs.stream
    m = inputs.manifest
    segment = 0

    def add(count, gap_fraction=0.0):
        nonlocal segment
        events = inputs.events(count, ens)
        stream.add_events(segment, inputs.split(events), state=g.LIVE, gap_fraction=gap_fraction)
        segment += 1
        return segment - 1, events

    def check(window, mode):
        """Traffic after a reset, with the model's histograms of one window."""
        seg, events = add(SHORT_CHECK_EVENTS, gap_fraction=0.2)
        decisions = model.expect(ens, events, config, lanes)
        if mode == hist.MODE_WINNER:
            scores = gen_hist.winner_scores(decisions)
        else:
            scores = gen_hist.all_scores(decisions, config)
        settings = gen_hist.spread_settings(scores, mode, 0x3, rng)
        gen_hist.put_settings(inputs, window, settings)
        expected = hist.histogram(gen_hist.hist_events(decisions, [config, config]), settings)
        gen_hist.put_expected(g, inputs, window, expected)
        return seg

    # The first case in each mode, each followed by a check
    for k, ctrl in enumerate(SHORT_CTRL):
        m[f"short_case_{k}_segment"], _ = add(SHORT_EVENTS)
        m[f"short_case_{k}_ctrl"] = ctrl
        mode = hist.MODE_ALL if ctrl & hist.CTRL_MODE else hist.MODE_WINNER
        m[f"short_check_{k}_segment"] = check(k, mode)
    m["short_case_offset"] = SHORT_CASE_OFFSET

    # Four events and a reset for every offset, then a check
    runs = short_runs()
    m["short_runs"] = len(runs)
    for k, (offset, mode) in enumerate(runs):
        m[f"short_run_{k}_segment"], _ = add(SHORT_EVENTS)
        m[f"short_run_{k}_offset"] = offset
        m[f"short_run_{k}_ctrl"] = SHORT_CTRL[mode]
    m["short_loop_check_segment"] = check(2, hist.MODE_ALL)
    g.progress(f"hist_reset_short: {len(runs)} runs with the reset {runs[0][0]} to "
               f"{runs[-1][0]} cycles after the first event's eighth beat, both modes from "
               f"{model.LATENCY - SHORT_BEFORE_TRIGGER}")


# ---------------------------------------------------------------------------
# Every feature running across one-cycle resets


FEATURE_ROUNDS = 17
SETUP_AT = 20
WRITE_SPACING = 10

# A planned write is made only when its BVALID comes this many cycles before the reset, so
# that no register access is cut by it
WRITE_GUARD = 40

# Fence span from the traffic's start, and the background load after the unfence. The bench
# writes the load's address from SHADOW_AHEAD cycles before the start's BVALID, clear of the
# planned writes.
FENCE_FROM = (200, 400)
FENCE_SPAN = (500, 800)
LOAD_AFTER_UNFENCE = 150
SHADOW_AHEAD = 80

# Background load time under traffic, from the image length, then the bench's checks and arm,
# and room before the event that takes the swap
LOAD_PER_BEAT = 1.6
LOAD_FIXED = 600
ARM_AFTER_LOAD = 300
SWAP_MARGIN = 2200
TAIL_EVENTS = 100

# Resets while the fence holds, while the background load runs, while the swap is armed, and
# while events of the new bank are in flight
PHASES = ("fence", "load", "armed", "swapped")

CH2_TOL_X = 6
CH2_TOL_Y = 3
CH2_MISSING = 0.1
SITE_STRIDE = 4000


class FeatureRound:
    """One round of the plan: setup writes, traffic, fence, background load, swap, and a reset
    unless it is the last round. Cycles count from the round's anchor."""

    def __init__(self, index, phase):
        self.index = index
        self.phase = phase
        self.writes = []
        self.firsts = []
        self.reset_at = None


def round_plan(ctx, index, phase):
    rng = ctx.rng
    r = FeatureRound(index, phase)
    at = SETUP_AT

    def write(address, data):
        nonlocal at
        r.writes.append((at, int(address), int(data) & 0xFFFFFFFF))
        at += WRITE_SPACING
        return at - WRITE_SPACING

    # Histograms in the round's mode, both banks; a phase meets each mode once in two turns
    r.mode = (index + index // len(PHASES) + ctx.salt) % 2
    settings = ctx.hist_settings[r.mode]
    for region in range(model.NUM_REGIONS):
        write(hist.HIST_BASE + 4 * region, settings.base[region] & hist.BASE_MASK)
        write(hist.HIST_SHIFT + 4 * region, settings.shift[region])
    r.clear_at = write(hist.HIST_CTRL, settings.ctrl_value(clear=True))
    r.hist_settings = settings

    # Buckets with fewer tokens than passing decisions
    r.periods = [int(p) for p in ctx.periods[index]]
    r.bursts = [int(rng.integers(1, 6)) for _ in range(limit.NUM_BUCKETS)]
    for b in range(limit.NUM_BUCKETS):
        write(limit.period_address(b), r.periods[b])
        write(limit.burst_address(b), r.bursts[b])
    write(limit.LIMIT_CTRL, limit.CTRL_ENABLE_MASK)

    # Second channel with records leading, and the scrub
    r.lead = int(rng.integers(60, 200))
    r.beat = int(rng.integers(0, pair.BEAT_MAX + 1))
    write(pair.CH2_TOL_X, CH2_TOL_X)
    write(pair.CH2_TOL_Y, CH2_TOL_Y)
    write(pair.CH2_AGE, r.lead + 8)
    r.ch2_on = write(pair.CH2_CTRL, gen_ch2.ctrl_value(True, r.beat))
    r.scrub_interval = int(rng.integers(0, 16))
    write(SCRUB_CTRL, SCRUB_ENABLE | r.scrub_interval << SCRUB_INTERVAL_SHIFT)

    # Traffic from after the clear's sweep, its records after the channel is enabled
    first = max(at + r.lead + 20, r.clear_at + hist.CLEAR_CYCLES + 8 - model.LATENCY)
    r.fence_at = first + int(rng.integers(*FENCE_FROM))
    r.unfence_at = r.fence_at + int(rng.integers(*FENCE_SPAN))
    r.fence_value = 1 << ((index // 2 + ctx.salt) % model.NUM_ENGINES)
    r.writes.append((r.fence_at, FENCE_CTRL, r.fence_value))
    r.writes.append((r.unfence_at, FENCE_CTRL, 0))
    r.bg_at = r.unfence_at + LOAD_AFTER_UNFENCE
    if max(c for c, _, _ in r.writes) + WRITE_SPACING > r.bg_at - SHADOW_AHEAD:
        raise SystemExit(f"gen: round {index}: the load's address writes meet a planned write")
    r.load_end = r.bg_at + ctx.load_estimate
    r.arm_at = r.load_end + ARM_AFTER_LOAD

    # Full rate, and one event per 16 cycles while an engine is fenced
    fenced = (r.fence_at + 2, r.unfence_at + 1)
    cycle = first
    r.swap_seq = None
    while r.swap_seq is None or len(r.firsts) < r.swap_seq + TAIL_EVENTS:
        if r.firsts:
            cycle = max(cycle, r.firsts[-1] + EVENT_CYCLES)
            if fenced[0] <= cycle <= fenced[1]:
                cycle = max(cycle, r.firsts[-1] + LAST_BEAT + model.HALF_RATE_GAP)
        if r.swap_seq is None and cycle >= r.arm_at + SWAP_MARGIN:
            r.swap_seq = len(r.firsts)
        r.firsts.append(cycle)
    r.swap_decide = r.firsts[r.swap_seq] + LAST_BEAT
    r.end = r.firsts[-1] + LAST_BEAT + model.LATENCY + 40

    # Record sink stalls: random over the fence, long stalls over the load and the swap
    r.sink = [(first + 100, r.fence_at + 300, 1), (r.bg_at + 1500, r.end, 2)]

    # The reset, at a random cycle of its phase
    if phase == "fence":
        low, high = r.fence_at + 40, r.unfence_at - 40
    elif phase == "load":
        low, high = r.bg_at + 400, r.load_end - 600
    elif phase == "armed":
        low, high = r.arm_at + 300, r.swap_decide - 20
    elif phase == "swapped":
        low, high = r.swap_decide + 10, r.swap_decide + model.LATENCY + 120
    else:
        low = high = None
    if low is not None:
        r.reset_at = int(rng.integers(low, high))
    return r


def issued(r, cycle):
    """A planned access at a cycle is made when it comes before the reset's guard."""
    return r.reset_at is None or cycle + WRITE_GUARD < r.reset_at


def record_data(ctx, beat):
    """Features and flags of a record: two beats of another event."""
    source = ctx.record_pool[ctx.record_used % len(ctx.record_pool)]
    ctx.record_used += 1
    low = 8 * beat
    features = [int(f) for f in source["feature"][low:low + pair.CH2_FEATURES]]
    invalid = int(source["invalid"]) >> low & pair.CH2_INVALID_MASK
    return features, invalid


def round_model(g, ctx, r):
    """Stream units, records and expected decisions of one round."""
    inputs = ctx.inputs
    rng = ctx.rng
    stream = inputs.stream
    stop = r.reset_at
    count = len(r.firsts)

    # Events at their sites, each led by a record unless it is missing
    events = inputs.events(count, ctx.ens_a)
    sites = [gen_ch2.site(SITE_STRIDE * r.index + k) for k in range(count)]
    events["coord"] = np.asarray(sites, dtype=np.uint64)
    records = []
    for k in range(count):
        if rng.random() < CH2_MISSING:
            continue
        dx = int(rng.integers(-CH2_TOL_X, CH2_TOL_X + 1))
        dy = int(rng.integers(-CH2_TOL_Y, CH2_TOL_Y + 1))
        last = r.firsts[k] - r.lead
        features, invalid = record_data(ctx, r.beat)
        records.append({"cycles": [last - 1, last],
                        "coord": gen_ch2.site(SITE_STRIDE * r.index + k, dx, dy),
                        "features": features, "invalid": invalid})

    # Main units, played up to the reset edge; an event cut by it has no TLAST
    segment = ctx.segment
    ctx.segment += 1
    first_index = len(stream.units)
    previous_last = None
    played = 0
    for k in range(count):
        beats = model.BEATS_PER_EVENT
        if stop is not None:
            beats = min(beats, stop - r.firsts[k] + 1)
        if beats <= 0:
            break
        gap = 0 if previous_last is None else r.firsts[k] - previous_last - 1
        stream.add(segment, events[k:k + 1], [gap] + [0] * (beats - 1), beats,
                   tlast_at=LAST_BEAT if beats == model.BEATS_PER_EVENT else -1, state=g.LIVE)
        previous_last = r.firsts[k] + beats - 1
        played += 1
    r.segment = segment
    r.first_index = first_index

    # Records likewise, on the second channel's stream
    lines = []
    previous_last = None
    for record in records:
        cycles = [c for c in record["cycles"] if stop is None or c <= stop]
        if not cycles:
            break
        gaps = [0 if previous_last is None else cycles[0] - previous_last - 1]
        gaps += [cycles[k] - cycles[k - 1] - 1 for k in range(1, len(cycles))]
        lines.append(dict(record, cycles=cycles, gaps=gaps))
        previous_last = cycles[-1]
    r.ch2_lines = lines
    r.rec_first = records[0]["cycles"][0]

    # Ingest with the fence writes and the loader, up to the reset
    made = [w for w in r.writes if issued(r, w[0])]
    beats = [(f + b, b == LAST_BEAT) for f in r.firsts for b in range(model.BEATS_PER_EVENT)]
    if stop is not None:
        beats = [b for b in beats if b[0] < stop]
    ops = [model.op_fence(c, d & 3) for c, a, d in made if a == FENCE_CTRL]
    if issued(r, r.bg_at):
        ops.append(model.op_load_start(r.bg_at, background=True))
        if stop is None or r.load_end < stop:
            ops.append(model.op_load_end(r.load_end))
        if stop is None or r.arm_at < stop:
            ops.append(model.op_arm(r.arm_at, r.swap_seq))
    state = model.IngestState.loaded((0,))
    result = model.ingest(beats, ops, state, end_cycle=None if stop is None else stop - 1)
    for request in result["requests"]:
        if request["result"] != "granted":
            raise SystemExit(f"gen: round {r.index}: fence request {request} not granted")
    for arm in result["arms"]:
        if arm["result"] != "armed":
            raise SystemExit(f"gen: round {r.index}: the arm for seq {arm['seq']} is refused")
    decided = [e for e in result["events"] if e["decide"] is not None]
    for e in decided:
        if e["outcome"] != model.OUTCOME_ACCEPTED:
            raise SystemExit(f"gen: round {r.index}: event at cycle {e['first']} is "
                             f"{model.OUTCOME_NAMES[e['outcome']]}")

    # Pairs of the events that started before the reset
    ch2_writes = [pair.Write(c, a, d, 0xF) for c, a, d in made
                  if a in pair.REGISTERS.values()]
    main = []
    for e in result["events"]:
        k = e["first_beat"] // model.BEATS_PER_EVENT
        outcome = e["outcome"] if e["outcome"] is not None else model.OUTCOME_ACCEPTED
        main.append(pair.MainEvent(e["first"], e["decide"], outcome, sites[k]))
    modelled = [pair.Record(rec["cycles"], rec["coord"], rec["features"], rec["invalid"])
                for rec in records if stop is None or rec["cycles"][-1] < stop]
    paired = pair.pair(main, modelled, ch2_writes, None, None if stop is None else stop - 1)
    merged = pair.merge(events[:len(main)], modelled, paired)

    # Decisions of the events whose trigger leaves before the reset, each in its bank
    rows = [j for j, e in enumerate(result["events"])
            if e["trigger"] is not None and (stop is None or e["trigger"] < stop)]
    decisions = np.zeros(len(rows), dtype=model.DECISION_DTYPE)
    banks = np.array([result["events"][j]["bank"] for j in rows], dtype=np.int64)
    for bank, (ens, config) in enumerate(ctx.recipes):
        picked = np.nonzero(banks == bank)[0]
        if picked.size == 0:
            continue
        units = merged[[rows[j] for j in picked]]
        decisions[picked] = model.decisions_from_scores(model.scores(ens, units, inputs.lanes),
                                                        units, config, 0, bank)
    decisions["seq"] = [result["events"][j]["seq"] for j in rows]
    decisions["matched"] = [int(paired["events"][j]["matched"]) for j in rows]
    triggers = [result["events"][j]["trigger"] for j in rows]
    writes = [limit.Write(c, a, d) for c, a, d in made]
    end = r.end if stop is None else stop - 1
    limits = limit.Limits(0)
    if len(decisions):
        decisions, limits, _ = limit.limit_decisions(decisions, triggers, writes, limits, end)
    for j, d in zip(rows, decisions):
        ctx.expected[first_index + j] = d

    r.decisions = decisions
    r.limits = limits
    r.paired = paired
    r.played = played
    r.count = count
    r.swapped = int(np.sum(decisions["bank"] == 1)) if len(decisions) else 0
    g.progress(f"round {r.index} ({r.phase}): {played} of {count} events played, "
               f"{len(decisions)} decided before "
               f"{'the end' if stop is None else f'the reset at cycle {stop}'}, "
               f"{int(decisions['limited'].sum())} limited, "
               f"{int(decisions['matched'].sum())} matched, {r.swapped} in bank 1, "
               f"{len(lines)} records, fence {r.fence_at} to {r.unfence_at}, "
               f"background load at {r.bg_at}, swap at seq {r.swap_seq}")
    return r


class FeatureContext:
    def __init__(self, g, inputs, salt):
        self.g = g
        self.inputs = inputs
        self.salt = salt
        self.rng = np.random.default_rng([inputs.seed, 0x5E7, salt])
        self.segment = 0
        self.expected = {}
        self.record_used = 0


def reset_short_features(g, inputs, salt):
    lanes = inputs.lanes
    ctx = FeatureContext(g, inputs, salt)
    rng = ctx.rng
    m = inputs.manifest

    # Two models, each with its own recipe
    ens_a = inputs.ensemble(depth_min=4)
    ens_b = inputs.ensemble(depth_min=4)
    image_a = inputs.add_ensemble_image(ens_a)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)
    sample = inputs.events(1500, ens_a)
    config_a = inputs.tuned_config(ens_a, sample, class_en=[0xFF, 0xFF, 0x7E, 0xDB],
                                   pass_fraction=0.6)
    config_b = inputs.tuned_config(ens_b, sample, class_en=[0xFF, 0x3C, 0xFF, 0x81],
                                   pass_fraction=0.6)
    index_a = inputs.add_config(config_a)
    index_b = inputs.add_config(config_b)
    inputs.add_variant(image_a, index_a, 0)
    ctx.ens_a = ens_a
    ctx.recipes = [(ens_a, inputs.configs[index_a]), (ens_b, inputs.configs[index_b])]
    ctx.record_pool = inputs.events(2048, ens_a)
    ctx.load_estimate = int(model.padded_image_beats(lanes) * LOAD_PER_BEAT) + LOAD_FIXED

    # Histogram settings of each mode and bucket periods from the sample's decisions
    pilot = model.expect(ens_a, sample, inputs.configs[index_a], lanes)
    ctx.hist_settings = [
        gen_hist.spread_settings(gen_hist.winner_scores(pilot), hist.MODE_WINNER, 0x3, rng),
        gen_hist.spread_settings(gen_hist.all_scores(pilot, inputs.configs[index_a]),
                                 hist.MODE_ALL, 0x3, rng)]
    passing = np.bincount(pilot["class"][pilot["pass"] == 1], minlength=limit.NUM_BUCKETS)
    share = passing / max(1, len(pilot))
    ctx.periods = []
    for _ in range(FEATURE_ROUNDS):
        # About half of each class's passing decisions find a token
        rate = share * rng.uniform(0.3, 0.7, limit.NUM_BUCKETS) / EVENT_CYCLES
        ctx.periods.append([max(9, int(1 / max(x, 1e-4))) for x in rate])

    # Rounds, the phases of the resets turned by the salt, the last round without a reset
    rounds = []
    for k in range(FEATURE_ROUNDS):
        phase = PHASES[(k + salt) % len(PHASES)] if k < FEATURE_ROUNDS - 1 else None
        rounds.append(round_model(g, ctx, round_plan(ctx, k, phase)))
    last = rounds[-1]
    if last.swapped == 0 or int(last.decisions["limited"].sum()) == 0:
        raise SystemExit("gen: the last round has no swap or no limited decision")
    for r in rounds[:-1]:
        if len(r.decisions) == 0:
            raise SystemExit(f"gen: round {r.index} decides nothing before its reset")

    # Manifest of the rounds
    m["features_rounds"] = len(rounds)
    m["features_image_a"] = image_a
    m["features_image_b"] = image_b
    m["features_config_a"] = index_a
    m["features_config_b"] = index_b
    for r in rounds:
        p = f"features_{r.index}"
        m[f"{p}_segment"] = r.segment
        m[f"{p}_first_beat"] = r.firsts[0]
        m[f"{p}_rec_first"] = r.rec_first
        m[f"{p}_reset_at"] = -1 if r.reset_at is None else r.reset_at
        m[f"{p}_bg_at"] = r.bg_at
        m[f"{p}_swap_seq"] = r.swap_seq
        m[f"{p}_swap_decide"] = r.swap_decide
        m[f"{p}_end"] = r.end
        m[f"{p}_decided"] = len(r.decisions)
        m[f"{p}_sink_windows"] = len(r.sink)
        for k, (low, high, mode) in enumerate(r.sink):
            m[f"{p}_sink_{k}_from"] = low
            m[f"{p}_sink_{k}_to"] = high
            m[f"{p}_sink_{k}_mode"] = mode

    # The last round's histograms, bucket counts and second-channel counters
    configs = [cfg for _, cfg in ctx.recipes]
    evs = gen_hist.hist_events(last.decisions, configs)
    expected = hist.histogram(evs, last.hist_settings)
    gen_hist.put_expected(g, inputs, "features", expected)
    m["features_hist_ctrl"] = last.hist_settings.ctrl_value()
    for b in range(limit.NUM_BUCKETS):
        m[f"features_limit_count_{b}"] = last.limits.count[b]
    m["features_limited"] = int(last.decisions["limited"].sum())
    totals = pair.check_totals(last.paired)
    for name in pair.COUNTER_NAMES:
        m[f"features_ch2_{name}"] = totals[name]

    # Planned writes, records and expected decisions
    with open(gen_hist.out_path(inputs, "reset_writes.txt"), "w") as handle:
        for r in rounds:
            for cycle, address, data in sorted(r.writes):
                handle.write(f"{r.index} {cycle} {address} {data}\n")
    line_rng = np.random.default_rng([inputs.seed, 0xC2, salt])
    with open(gen_hist.out_path(inputs, "reset_ch2.txt"), "w") as handle:
        for r in rounds:
            for line in r.ch2_lines:
                handle.write(gen_ch2.ch2_line(r.index, -1, line, line_rng))
    blank = np.zeros(1, dtype=model.DECISION_DTYPE)[0]
    with open(gen_hist.out_path(inputs, "reset_expect.txt"), "w") as handle:
        for index in range(len(inputs.stream.units)):
            d = ctx.expected.get(index, blank)
            handle.write(f"{int(d['class'])} {int(d['score'])} {int(d['code'])} "
                         f"{int(d['pass'])} {int(d['bank'])} "
                         + " ".join(str(int(s)) for s in d["scores"])
                         + f" {int(d['limited'])} {int(d['matched'])}\n")
    g.progress(f"reset_short_features: {len(rounds)} rounds, resets at "
               f"{[r.reset_at for r in rounds[:-1]]}, {len(ctx.expected)} decisions expected, "
               f"load estimate {ctx.load_estimate} cycles")


def tests(g):
    """Tests to add to the generator's table, given the generator module."""
    return {
        "hist_reset_short": lambda inputs: hist_reset_short(g, inputs),
        "reset_short_features": lambda inputs: reset_short_features(g, inputs, 0),
        "reset_short_features_2": lambda inputs: reset_short_features(g, inputs, 1),
        "reset_short_features_3": lambda inputs: reset_short_features(g, inputs, 2),
    }
