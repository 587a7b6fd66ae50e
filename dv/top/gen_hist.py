#!/usr/bin/env python3
# Score histogram test inputs

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import gen_ecc  # noqa: E402
import oph_hist as hist  # noqa: E402
import oph_model as model  # noqa: E402

SCORE_LOW = model.SCORE_MIN
SCORE_HIGH = model.SCORE_MAX
EVENT_CYCLES = 8


def out_path(inputs, name):
    os.makedirs(inputs.out, exist_ok=True)
    return os.path.join(inputs.out, name)


def put_settings(inputs, window, settings):
    """Bases, shifts, mode and bank mask of one histogram window in the manifest."""
    m = inputs.manifest
    for r in range(hist.NUM_REGIONS):
        m[f"hist_{window}_base_{r}"] = settings.base[r]
        m[f"hist_{window}_shift_{r}"] = settings.shift[r]
    m[f"hist_{window}_mode"] = settings.mode
    m[f"hist_{window}_banks"] = settings.banks


def put_expected(g, inputs, window, expected):
    path = out_path(inputs, f"hist_{window}.txt")
    hist.write_pages(path, expected)
    g.progress(f"histogram window {window}: {hist.summary(expected)}")


def spread_settings(scores_by_region, mode, banks, rng, margin=0.02):
    """Per region, a base and shift whose 62 bins cover most of the region's scores."""
    base = []
    shift = []
    for r, scores in enumerate(scores_by_region):
        scores = np.asarray(scores, dtype=np.int64)
        if scores.size < 8:
            scores = np.array([-4096, 4096], dtype=np.int64)
        low = int(np.quantile(scores, margin))
        high = int(np.quantile(scores, 1 - margin))
        k = 0
        while (hist.EQUAL_BINS << k) < high - low + 1 and k < hist.SHIFT_MAX:
            k += 1
        # Regions differ in base and shift even with similar scores
        k = min(hist.SHIFT_MAX, k + (r % 2))
        base.append(int(np.clip(low - 13 * r - int(rng.integers(0, 1 << k)), SCORE_LOW,
                                SCORE_HIGH)))
        shift.append(k)
    return hist.Settings(enable=True, mode=mode, banks=banks, base=tuple(base),
                         shift=tuple(shift))


def winner_scores(decisions, count_regions=hist.NUM_REGIONS):
    return [decisions["score"][decisions["region"] == r] for r in range(count_regions)]


def all_scores(decisions, config):
    out = []
    for r in range(hist.NUM_REGIONS):
        rows = decisions["region"] == r
        enabled = [c for c in range(8) if config["class_en"][r] >> c & 1]
        out.append(decisions["scores"][rows][:, enabled].reshape(-1))
    return out


def hist_events(decisions, configs):
    return hist.events_from_decisions(decisions, hist.class_enables(decisions, configs))


# ---------------------------------------------------------------------------
# Full rate, interleaved regions, thresholds in a bin per region and class


def hist_full_rate(g, inputs, count):
    rng = inputs.rng
    lanes = inputs.lanes
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(2 * count, ens)

    # Settings of each window from the model's scores, thresholds on bin edges
    config = model.default_config()
    config["class_en"] = [0xFF, 0xFF, 0x7E, 0xDB]
    first = model.expect(ens, events, config, lanes)
    winner = spread_settings(winner_scores(first[:count]), hist.MODE_WINNER, 0x1, rng)
    every = spread_settings(all_scores(first[count:], config), hist.MODE_ALL, 0x3, rng)
    for r in range(hist.NUM_REGIONS):
        for c in range(hist.NUM_CLASSES):
            # Near the middle of the class's winning scores, moved by region and class
            rows = (first["region"][:count] == r) & (first["class"][:count] == c)
            if rows.any():
                middle = int(np.median(first["score"][:count][rows]))
                edge = winner.bins_of(r, middle) + (r + c) % 5 - 2
            else:
                edge = 4 + 14 * r + (5 * c + r) % 14
            edge = int(np.clip(edge, 1, hist.NUM_BINS - 1))
            while hist.bin_start(edge, winner.base[r], winner.shift[r]) > SCORE_HIGH:
                edge -= 1
            config["thresh"][r][c] = hist.bin_start(edge, winner.base[r], winner.shift[r])
            config["code"][r][c] = int(rng.integers(1, 16))
            inputs.manifest[f"hist_thresh_bin_{r}_{c}"] = edge
    config = model.check_config(config)
    inputs.add_variant(image, inputs.add_config(config))
    decisions = model.expect(ens, events, config, lanes)

    # The model's histograms, and its tails against its own passing decisions
    evs = hist_events(decisions, [config, config])
    expected = [hist.histogram(evs[:count], winner), hist.histogram(evs[count:], every)]
    tails = hist.threshold_tails(expected[0], winner, config["thresh"])
    passes = hist.pass_counts(decisions[:count])
    for r in range(hist.NUM_REGIONS):
        for c in range(hist.NUM_CLASSES):
            if tails[r][c] != passes[r][c]:
                raise SystemExit(f"gen: model tail of region {r} class {c} is {tails[r][c]}, "
                                 f"{passes[r][c]} decisions pass")
            inputs.manifest[f"hist_pass_{r}_{c}"] = int(passes[r][c])
    g.progress(f"hist_full_rate: {int(passes.sum())} of {count} decisions pass, "
               f"{int((passes > 0).sum())} region and class pairs with a passing trigger")
    for window, (settings, h) in enumerate(zip((winner, every), expected)):
        put_settings(inputs, window, settings)
        put_expected(g, inputs, window, h)
    inputs.stream.add_events(0, inputs.split(events[:count]))
    inputs.stream.add_events(1, inputs.split(events[count:]))


# ---------------------------------------------------------------------------
# A background load and swaps under traffic, with the bank mask


def hist_swap(g, inputs):
    rng = inputs.rng
    lead = 40
    first_swap = lead + g.background_load_events(inputs) + 220
    count_a = first_swap + 200
    second_swap = count_a + 150
    count_b = 400
    ens_a, ens_b, events = g.swap_models(inputs, count_a + count_b)
    configs = [inputs.configs[0], inputs.configs[1]]
    decisions = model.expect_swap([(ens_a, configs[0]), (ens_b, configs[1])], events,
                                  swap_seqs=[first_swap, second_swap], num_lanes=inputs.lanes)
    evs = hist_events(decisions, configs)

    # Window 0 bins bank 1 alone, window 1 both banks in ALL mode
    one = spread_settings(winner_scores(decisions[first_swap:count_a]), hist.MODE_WINNER, 0x2,
                          rng)
    both = spread_settings(all_scores(decisions[count_a:], configs[0]), hist.MODE_ALL, 0x3, rng)
    expected = [hist.histogram(evs[:count_a], one), hist.histogram(evs[count_a:], both)]
    for window, (settings, h) in enumerate(zip((one, both), expected)):
        put_settings(inputs, window, settings)
        put_expected(g, inputs, window, h)
    binned = [int(np.sum(decisions["bank"][:count_a] == 1)), expected[1].events]
    g.progress(f"hist_swap: swaps at {first_swap} and {second_swap}, {binned[0]} bank 1 events "
               f"in window 0, {binned[1]} events binned in window 1")
    inputs.manifest["hist_swap_seq_0"] = first_swap
    inputs.manifest["hist_swap_seq_1"] = second_swap
    inputs.manifest["start_event"] = lead
    inputs.stream.add_events(0, inputs.split(events[:count_a]))
    inputs.stream.add_events(1, inputs.split(events[count_a:]))


# ---------------------------------------------------------------------------
# Clear and disable races, settings while counting, errors, reads and reset


def switch_plan(inputs, settings, count):
    """Register writes while counting, each aimed at one event's trigger cycle."""
    rng = inputs.rng
    plan = []
    for k, event in enumerate(range(6, count - 6, 5)):
        offset = (-1, 0, 1)[k % 3]
        kind = k % 5
        r = int(rng.integers(0, hist.NUM_REGIONS))
        if kind == 0:
            address, data = hist.HIST_CTRL, settings.ctrl_value() ^ hist.CTRL_MODE
        elif kind == 1:
            address = hist.HIST_SHIFT + 4 * r
            data = int(rng.integers(0, 26)) if rng.random() < 0.8 else int(rng.integers(25, 32))
        elif kind == 2:
            address = hist.HIST_BASE + 4 * r
            data = (settings.base[r] + int(rng.integers(-600, 600))) & hist.BASE_MASK
        elif kind == 3:
            address, data = hist.HIST_CTRL, settings.ctrl_value() ^ (0x3 << hist.CTRL_BANKS_SHIFT)
        else:
            address = hist.HIST_PAGE
            data = int(rng.integers(0, 1 << 32))
        regs = hist.Registers()
        regs.ctrl = settings.ctrl_value()
        regs.base = list(settings.base)
        regs.shift = list(settings.shift)
        regs.write(address, data)
        settings = regs.settings()
        plan.append((event, offset, address, data, settings))
    return plan


def hist_control(g, inputs):
    rng = inputs.rng
    lanes = inputs.lanes
    stream = inputs.stream
    ens = inputs.ensemble(depth_min=4)
    image = inputs.add_ensemble_image(ens)
    pool = inputs.events(1200, ens)
    config = inputs.tuned_config(ens, pool, class_en=[0xFF, 0x3C, 0x81, 0x00])
    config = model.check_config(config)
    inputs.add_variant(image, inputs.add_config(config))
    scores = model.decisions_from_scores(model.scores(ens, pool, lanes), pool, config)
    base_settings = spread_settings(winner_scores(scores), hist.MODE_WINNER, 0x1, rng)
    put_settings(inputs, 0, base_settings)
    segment = 0
    used = 0

    def take(count):
        nonlocal used
        part = pool[used:used + count]
        used += count
        if len(part) != count:
            raise SystemExit("gen: event pool too small")
        return part

    # Clear and disable races: one primer and one race event per offset, the same event
    offsets = list(range(-3, 11))
    target = None
    for i, d in enumerate(scores):
        if d["region"] != 3 and 1 <= base_settings.bins_of(int(d["region"]), int(d["score"])) <= 62:
            target = i
            break
    if target is None:
        raise SystemExit("gen: no event for the race cases")
    used = target + 1
    one = pool[target:target + 1]
    d = scores[target]
    inputs.manifest["hist_race_region"] = int(d["region"])
    inputs.manifest["hist_race_class"] = int(d["class"])
    inputs.manifest["hist_race_bin"] = base_settings.bins_of(int(d["region"]), int(d["score"]))
    inputs.manifest["hist_offsets"] = len(offsets)
    inputs.manifest["hist_first_offset"] = offsets[0]
    inputs.manifest["hist_race_segment"] = segment
    for _ in range(2 * len(offsets)):
        stream.add_events(segment, [one], state=g.LIVE)
        stream.add_events(segment + 1, [one], state=g.LIVE)
        segment += 2

    # Settings written while counting, each aimed at an event's trigger
    count = 160
    part = take(count)
    first = len(stream.units)
    stream.add_events(segment, inputs.split(part), state=g.LIVE)
    inputs.manifest["hist_switch_segment"] = segment
    segment += 1
    plan = switch_plan(inputs, base_settings, count)
    decisions = model.decisions_from_scores(model.scores(ens, part, lanes), part, config)
    evs = hist_events(decisions, [config, config])
    expected = hist.Histograms()
    state = base_settings
    steps = iter(plan)
    step = next(steps, None)
    for k, e in enumerate(evs):
        # A write whose BVALID is at or before the trigger applies to the event
        while step is not None and (step[0] < k or (step[0] == k and step[1] <= 0)):
            state = step[4]
            step = next(steps, None)
        expected.add(e, state)
    inputs.manifest["hist_switches"] = len(plan)
    for j, (event, offset, address, data, _) in enumerate(plan):
        inputs.manifest[f"hist_switch_{j}_event"] = event
        inputs.manifest[f"hist_switch_{j}_offset"] = offset
        inputs.manifest[f"hist_switch_{j}_address"] = address
        inputs.manifest[f"hist_switch_{j}_data"] = data
    put_expected(g, inputs, "switch", expected)
    g.progress(f"hist_control: {len(plan)} writes while counting over {count} events from "
               f"event {first}")

    # Reads racing the updates of one bin: every score lands in bin 63 at shift 0
    count = 200
    part = take(count)
    stream.add_events(segment, inputs.split(part), state=g.LIVE)
    inputs.manifest["hist_read_segment"] = segment
    segment += 1
    lowest = hist.Settings(enable=True, mode=hist.MODE_WINNER, banks=0x1,
                           base=(SCORE_LOW,) * 4, shift=(0,) * 4)
    put_settings(inputs, 1, lowest)
    decisions = model.decisions_from_scores(model.scores(ens, part, lanes), part, config)
    evs = hist_events(decisions, [config, config])
    pairs = [(int(d["region"]), int(d["class"])) for d in decisions if d["region"] != 3]
    page = max(set(pairs), key=pairs.count)
    inputs.manifest["hist_read_region"] = page[0]
    inputs.manifest["hist_read_class"] = page[1]
    with open(out_path(inputs, "hist_reads.txt"), "w") as handle:
        for e in evs:
            binned = hist.selected(e, lowest)
            adds = binned and (e.region, e.winner) == page and \
                lowest.bins_of(e.region, e.score) == hist.NUM_BINS - 1
            handle.write(f"{int(adds)} {int(binned)}\n")
    g.progress(f"hist_control: {pairs.count(page)} of {count} events add to bin 63 of region "
               f"{page[0]} class {page[1]}")

    # Events with an uncorrectable error and with no enabled class, then a read-out
    count = 120
    part = take(count)
    first = len(stream.units)
    stream.add_events(segment, inputs.split(part), gap_fraction=0.3, state=g.LIVE)
    inputs.manifest["hist_ue_segment"] = segment
    segment += 1
    slot = int(rng.integers(0, model.NUM_SLOTS))
    gen_ecc.put_word(inputs, "hist_ue", 0, 0, 0, 0, slot, [3, 11])
    gen_ecc.plan_word(inputs, "hist_ue", first, first + count - 1)
    for i in range(first, first + count):
        if i % 2 == 0:
            gen_ecc.add_flag(inputs, i, gen_ecc.FLAG_UNCORRECTABLE)
    seqs = np.arange(first, first + count, dtype=np.int64)
    decisions, _ = model.expect_with_errors([(ens, config)] * model.NUM_BANKS, part,
                                            inputs.error_plan, num_lanes=lanes, seqs=seqs)
    every = spread_settings(all_scores(decisions, config), hist.MODE_ALL, 0x1, rng)
    put_settings(inputs, 2, every)
    expected = hist.histogram(hist_events(decisions, [config, config]), every)
    put_expected(g, inputs, "ue", expected)
    skipped = int(decisions["parity_err"].sum()) + int(
        ((decisions["region"] == 3) & (decisions["parity_err"] == 0)).sum())
    g.progress(f"hist_control: {skipped} of {count} events with a UE or no enabled class")

    # Reset with traffic running, after which every bin reads 0
    put_expected(g, inputs, "zero", hist.Histograms())
    count = 100
    stream.add_events(segment, inputs.split(take(count)), state=g.LIVE)
    inputs.manifest["hist_reset_segment"] = segment
    inputs.manifest["hist_reset_event"] = 40


# ---------------------------------------------------------------------------
# CLASS_EN written around decisions: each event is binned by the enables its decision used


def hist_class_en_race(g, inputs, count=520):
    rng = inputs.rng
    lanes = inputs.lanes
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(2 * count, ens)
    events["region"] = 0

    # Variant 0 enables class 0 alone, which passes at any score; variant 1 enables no class
    enabled = model.default_config()
    enabled["class_en"] = [0x01] * hist.NUM_REGIONS
    enabled["code"][0][0] = 0xA
    enabled["thresh"][0][0] = SCORE_LOW
    disabled = model.default_config()
    disabled["class_en"] = [0x00] + [0x01] * (hist.NUM_REGIONS - 1)
    disabled["code"][0][0] = 0xA
    disabled["thresh"][0][0] = SCORE_LOW
    enabled = model.check_config(enabled)
    inputs.add_variant(image, inputs.add_config(enabled))
    inputs.add_variant(image, inputs.add_config(disabled))

    # One window in each mode, with the bin of every event's class 0 score
    decisions = model.expect(ens, events, enabled, lanes)
    winner = spread_settings(winner_scores(decisions), hist.MODE_WINNER, 0x1, rng)
    every = hist.Settings(enable=True, mode=hist.MODE_ALL, banks=0x1, base=winner.base,
                          shift=winner.shift)
    with open(out_path(inputs, "hist_class_en_bins.txt"), "w") as handle:
        for window, settings in enumerate((winner, every)):
            part = decisions["score"][window * count:(window + 1) * count]
            for index in settings.bins_of(0, part):
                handle.write(f"{int(index)}\n")
    for window, settings in enumerate((winner, every)):
        put_settings(inputs, window, settings)
    inputs.manifest["race_writes"] = 24
    inputs.manifest["race_events"] = 2 * count
    g.progress(f"hist_class_en_race: 2 windows of {count} events of region 0, base "
               f"{winner.base[0]} shift {winner.shift[0]}")
    inputs.stream.add_events(0, inputs.split(events[:count]))
    inputs.stream.add_events(1, inputs.split(events[count:]))


def tests(g):
    """Tests to add to the generator's table, given the generator module."""
    return {
        "hist_class_en_race": lambda inputs: hist_class_en_race(g, inputs),
        "hist_full_rate": lambda inputs: hist_full_rate(g, inputs, 1200),
        "hist_swap": lambda inputs: hist_swap(g, inputs),
        "hist_control": lambda inputs: hist_control(g, inputs),
    }
