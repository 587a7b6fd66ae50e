#!/usr/bin/env python3
# Top-level test inputs

import argparse
import os
import struct
import sys
import time
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import oph_model as model  # noqa: E402

# Outcome codes shared with the testbench
ACCEPTED = 0
OVERRUN = 1
REJECTED = 2
FRAMING = 3
CONTINUED = 4
DYNAMIC = 9

# Segment states
OPEN = "open"
CLOSED = "closed"
LIVE = "live"

EVENT_SPACING = 8
IMAGE_STRIDE = 0x80000
HIGH_ADDRESS = 0x12 << 32


def progress(message):
    print(f"gen: {message}", flush=True)


class Stream:
    """Framed units of the feature stream, one event record each."""

    def __init__(self, rng):
        self.rng = rng
        self.units = []
        self.events = []
        self.segments = {}
        self.fixed_outcomes = None

    def add(self, segment, event, gaps=None, beats=8, tlast_at=None, state=OPEN):
        if gaps is None:
            gaps = [0] * beats
        assert len(gaps) == beats
        if tlast_at is None:
            tlast_at = beats - 1
        mask = 0 if tlast_at < 0 else 1 << tlast_at
        self.units.append({"segment": segment, "gaps": list(gaps), "mask": mask,
                           "outcome": DYNAMIC})
        self.events.append(event)
        self.segments.setdefault(segment, state)
        return len(self.units) - 1

    def add_events(self, segment, events, state=OPEN, gap_fraction=0.0, max_gap=6,
                   inner_gap_fraction=0.0):
        for event in events:
            gaps = [0] * 8
            if self.rng.random() < gap_fraction:
                gaps[0] = int(self.rng.integers(1, max_gap + 1))
            for b in range(1, 8):
                if self.rng.random() < inner_gap_fraction:
                    gaps[b] = int(self.rng.integers(1, max_gap + 1))
            self.add(segment, event, gaps, state=state)

    def classify(self):
        """Outcome of every unit of the static segments, by the outcome table."""
        totals = {"accepted": 0, "overrun": 0, "rejected": 0, "framing": 0}
        dynamic = False

        # Outcomes that the caller took from the model's ingest
        if self.fixed_outcomes is not None:
            names = {ACCEPTED: "accepted", OVERRUN: "overrun", REJECTED: "rejected",
                     FRAMING: "framing"}
            for unit, outcome in zip(self.units, self.fixed_outcomes):
                unit["outcome"] = outcome
                if outcome in names:
                    totals[names[outcome]] += 1
                elif outcome != CONTINUED:
                    dynamic = True
            return totals, dynamic
        by_segment = {}
        for index, unit in enumerate(self.units):
            by_segment.setdefault(unit["segment"], []).append(index)
        for segment, indices in by_segment.items():
            state = self.segments[segment]
            if state == LIVE:
                dynamic = True
                for index in indices:
                    self.units[index]["outcome"] = DYNAMIC
                continue

            # Walk the beats with one beat per cycle plus the gaps
            cycle = 0
            previous_first = None
            in_event = False
            owner = None
            count = 0
            decided = False
            outcome = None
            for index in indices:
                unit = self.units[index]
                unit["outcome"] = CONTINUED if in_event else None
                for b, gap in enumerate(unit["gaps"]):
                    cycle += 1 + gap
                    tlast = bool(unit["mask"] >> b & 1)
                    if not in_event:
                        in_event = True
                        owner = index
                        count = 0
                        decided = False
                        overrun = previous_first is not None and cycle - previous_first < 8
                        previous_first = cycle
                        if overrun:
                            outcome = OVERRUN
                            decided = True
                    count += 1
                    if not decided and ((tlast and count < 8) or count == 8):
                        if state == CLOSED:
                            outcome = REJECTED
                        elif count == 8 and tlast:
                            outcome = ACCEPTED
                        else:
                            outcome = FRAMING
                        decided = True
                    if tlast:
                        self.units[owner]["outcome"] = outcome
                        in_event = False
                if unit["outcome"] is None and in_event and owner == index:
                    unit["outcome"] = DYNAMIC
            if in_event:
                self.units[owner]["outcome"] = DYNAMIC if not decided else outcome
                dynamic = True
            for index in indices:
                code = self.units[index]["outcome"]
                if code == ACCEPTED:
                    totals["accepted"] += 1
                elif code == OVERRUN:
                    totals["overrun"] += 1
                elif code == REJECTED:
                    totals["rejected"] += 1
                elif code == FRAMING:
                    totals["framing"] += 1
        return totals, dynamic

    def event_array(self):
        return np.concatenate(self.events) if self.events else model.make_events(0)


class Inputs:
    def __init__(self, args):
        self.args = args
        self.lanes = args.lanes
        self.out = args.out
        self.rng = np.random.default_rng(args.seed)
        self.stream = Stream(self.rng)
        self.images = []
        self.configs = []
        self.variants = []
        self.manifest = {}
        self.seed = args.seed
        self.next_seed = args.seed * 1000 + 1
        plan_path = getattr(args, "error_plan", None)
        self.error_plan = model.read_error_plan(plan_path, self.lanes) if plan_path else []

        # Sequence number, engine and bank of every unit from the model's ingest, and the
        # (model, config) of each bank, which replace the variants when set
        self.event_plan = None

    def draw_seed(self):
        self.next_seed += 1
        return self.next_seed

    # Ensembles and images
    def ensemble(self, **options):
        options.setdefault("num_lanes", self.lanes)
        return model.random_ensemble(self.draw_seed(), **options)

    def add_image(self, image, expected_error=0, crc=None, base=None, ens=None):
        index = len(self.images)
        if base is None:
            base = IMAGE_STRIDE * (index + 1)
            if index % 2:
                base |= HIGH_ADDRESS
        if crc is None:
            trailer = (model.image_beats(self.lanes) - 1) * model.BEAT_BYTES
            crc = zlib.crc32(image[:trailer])
        self.images.append({"image": image, "error": expected_error, "crc": crc,
                            "base": base, "ens": ens})
        return index

    def add_ensemble_image(self, ens, junk=False):
        image = model.pack(ens, self.lanes)
        if junk:
            image = self.junk_image(image)
        return self.add_image(image, ens=ens)

    def junk_image(self, image):
        """Random bits in every field the block must ignore, with the CRC recomputed."""
        lanes = self.lanes
        data = np.frombuffer(image, dtype=np.uint8).copy()
        beat = model.BEAT_BYTES
        nv = model.node_vector_beats(lanes)
        lv = model.leaf_vector_beats(lanes)
        beats = model.image_beats(lanes)

        def noise(shape):
            return self.rng.integers(0, 256, shape, dtype=np.uint8)

        # Header reserved bits and bias bits 31:25
        data[14:16] = noise(2)
        bias = data[beat:beat * (1 + model.BIAS_BEATS)].reshape(-1, 4)
        bias[:, 3] = (bias[:, 3] & 0x01) | (noise(bias.shape[0]) & 0xFE)

        # Slot tag bits 7:6
        start = beat * (1 + model.BIAS_BEATS)
        tags = data[start:start + beat * lanes]
        tags[:] = (tags & 0x3F) | (noise(tags.size) & 0xC0)

        # Node field bit 23 and bits past the last lane
        start += beat * lanes
        nodes = data[start:start + model.NODE_VECTORS * nv * beat].reshape(model.NODE_VECTORS, -1)
        top = nodes[:, 2:3 * lanes:3]
        top[:] = (top & 0x7F) | (noise(top.shape) & 0x80)
        nodes[:, 3 * lanes:] = noise(nodes[:, 3 * lanes:].shape)

        # Leaf bits past the last lane
        start += model.NODE_VECTORS * nv * beat
        leaves = data[start:start + model.LEAF_VECTORS * lv * beat].reshape(model.LEAF_VECTORS, -1)
        leaves[:, 2 * lanes:] = noise(leaves[:, 2 * lanes:].shape)

        # CRC, trailer bits 127:32 and padding
        trailer = (beats - 1) * beat
        data[trailer:trailer + 4] = np.frombuffer(
            struct.pack("<I", zlib.crc32(data[:trailer].tobytes())), dtype=np.uint8)
        data[trailer + 4:] = noise(data.size - trailer - 4)
        return data.tobytes()

    def patched_image(self, ens, offset, value_bytes, fix_crc=True):
        image = bytearray(model.pack(ens, self.lanes))
        image[offset:offset + len(value_bytes)] = value_bytes
        trailer = (model.image_beats(self.lanes) - 1) * model.BEAT_BYTES
        crc = zlib.crc32(bytes(image[:trailer]))
        if fix_crc:
            image[trailer:trailer + 4] = struct.pack("<I", crc)
        return bytes(image), crc

    # Configurations
    def add_config(self, config):
        self.configs.append(model.check_config(config))
        return len(self.configs) - 1

    def tuned_config(self, ens, events, class_en=None, pass_fraction=0.5):
        """Thresholds near each region's winning scores so that decisions split."""
        config = model.default_config()
        if class_en is not None:
            config["class_en"] = list(class_en)
        class_scores = model.scores(ens, events, self.lanes)
        regions = events["region"].astype(np.int64)
        winners = model.decide(class_scores, regions, config)
        for r in range(model.NUM_REGIONS):
            for c in range(model.NUM_CLASSES):
                rows = (regions == r) & (winners["class"] == c)
                if not rows.any():
                    rows = regions == r
                values = winners["score"][rows] if rows.any() else np.array([0])
                level = int(np.quantile(values, 1 - pass_fraction))
                config["thresh"][r][c] = int(np.clip(level, model.SCORE_MIN, model.SCORE_MAX))
                config["code"][r][c] = int(self.rng.integers(1, 16))
        return config

    def add_flip(self, engine, bank, lane, memory, address, first_bit, second_bit=None,
                 first_seq=0, last_seq=None):
        flip = model.ErrorFlip(engine, bank, lane, memory, address, first_bit, second_bit,
                               first_seq, last_seq)
        self.error_plan.append(model.check_error_flip(flip, self.lanes))
        return len(self.error_plan) - 1

    def add_variant(self, image, config, bank=0):
        self.variants.append((image, config, bank))
        return len(self.variants) - 1

    # Events
    def events(self, count, ens=None, **options):
        return model.random_events(self.draw_seed(), count, ens, **options)

    def split(self, events):
        return [events[i:i + 1] for i in range(len(events))]

    # Output
    def write(self):
        os.makedirs(self.out, exist_ok=True)
        stream = self.stream
        totals, dynamic = stream.classify()
        events = stream.event_array()
        count = len(events)
        progress(f"{count} events in {len(stream.segments)} segments, "
                 f"{len(self.images)} images, {len(self.variants)} variants")

        # Images
        for k, entry in enumerate(self.images):
            path = os.path.join(self.out, f"image_{k}.hex")
            model.write_image_hex(path, entry["image"])
            self.manifest[f"image_{k}_beats"] = len(entry["image"]) // model.BEAT_BYTES
            self.manifest[f"image_{k}_base"] = entry["base"]
            self.manifest[f"image_{k}_crc"] = entry["crc"]
            self.manifest[f"image_{k}_error"] = entry["error"]
        self.manifest["images"] = len(self.images)
        self.manifest["image_beats"] = model.image_beats(self.lanes)
        self.manifest["image_bursts"] = model.padded_image_beats(self.lanes) // 16

        # Decision configurations
        for c, config in enumerate(self.configs):
            with open(os.path.join(self.out, f"config_{c}.txt"), "w") as handle:
                handle.write(" ".join(f"{v:x}" for v in config["class_en"]) + "\n")
                codes = [sum(v << (4 * i) for i, v in enumerate(row)) for row in config["code"]]
                handle.write(" ".join(f"{v:x}" for v in codes) + "\n")
                for row in config["thresh"]:
                    handle.write(" ".join(str(v) for v in row) + "\n")
        self.manifest["configs"] = len(self.configs)

        # Sequence numbers that the error plan assumes
        if self.event_plan is not None:
            seqs = np.asarray(self.event_plan["seqs"], dtype=np.int64)
        if self.error_plan:
            if self.event_plan is None:
                seqs = self.assumed_seqs()
            model.write_error_plan(os.path.join(self.out, "errors.txt"), self.error_plan)
            self.manifest["error_flips"] = len(self.error_plan)
            progress(f"error plan of {len(self.error_plan)} flips over "
                     f"{int((seqs >= 0).sum())} events taken as accepted")

        # Expected decisions of every variant, one line per event; an event plan gives one
        # variant whose events take their own engines and banks
        if self.event_plan is not None:
            self.variants = [(self.event_plan["images"][0], self.event_plan["configs"][0], 0)]
        for v, (image, config, bank) in enumerate(self.variants):
            start = time.monotonic()
            ens = self.images[image]["ens"]
            if self.event_plan is not None:
                decisions = self.write_planned(v, events, seqs)
            elif self.error_plan:
                decisions = self.write_errors(v, ens, self.configs[config], bank, events, seqs)
            else:
                decisions = model.expect(ens, events, self.configs[config], self.lanes,
                                         bank=bank)
            with open(os.path.join(self.out, f"expect_{v}.txt"), "w") as handle:
                for d in decisions:
                    handle.write(f"{int(d['class'])} {int(d['score'])} {int(d['code'])} "
                                 f"{int(d['pass'])} {int(d['bank'])} "
                                 + " ".join(str(int(s)) for s in d["scores"])
                                 + f" {int(d['limited'])} {int(d['matched'])}\n")
            self.manifest[f"variant_{v}_image"] = image
            self.manifest[f"variant_{v}_config"] = config
            self.manifest[f"variant_{v}_bank"] = bank
            progress(f"variant {v}: image {image}, config {config}, bank {bank}, "
                     f"{int(decisions['pass'].sum())} of {count} pass, "
                     f"{time.monotonic() - start:.1f} s")
        self.manifest["variants"] = len(self.variants)

        # Event stream with timing and framing
        features = np.ascontiguousarray(events["feature"][:, ::-1]).astype(">i2")
        with open(os.path.join(self.out, "events.txt"), "w") as handle:
            for i, unit in enumerate(stream.units):
                e = events[i]
                gaps = " ".join(str(g) for g in unit["gaps"])
                handle.write(f"{unit['segment']} {unit['outcome']} {len(unit['gaps'])} "
                             f"{unit['mask']:x} {gaps} {int(e['region'])} "
                             f"{int(e['coord']):012x} {int(e['invalid']):016x} "
                             f"{features[i].tobytes().hex()}\n")
        self.manifest["events"] = count
        self.manifest["segments"] = max(stream.segments) + 1 if stream.segments else 0
        for segment in sorted(stream.segments):
            size = sum(1 for u in stream.units if u["segment"] == segment)
            self.manifest[f"segment_{segment}_events"] = size
            self.manifest[f"segment_{segment}_first"] = next(
                i for i, u in enumerate(stream.units) if u["segment"] == segment)

        # Expected counter totals of the static stream
        for name, value in totals.items():
            self.manifest[f"total_{name}"] = -1 if dynamic else value
        self.manifest["lanes"] = self.lanes
        self.manifest["seed"] = self.seed
        with open(os.path.join(self.out, "manifest.txt"), "w") as handle:
            for key, value in self.manifest.items():
                handle.write(f"{key} {int(value)}\n")
        progress(f"totals {totals}{' (dynamic)' if dynamic else ''}")
        progress(f"wrote {self.out}")

    def assumed_seqs(self):
        """Sequence number of every unit, counting each accepted or dynamic unit from 0."""
        seqs = np.full(len(self.stream.units), -1, dtype=np.int64)
        seq = 0
        for i, unit in enumerate(self.stream.units):
            if unit["outcome"] in (ACCEPTED, DYNAMIC):
                seqs[i] = seq
                seq += 1
        return seqs

    def write_planned(self, v, events, seqs):
        """Decisions of the event plan: each event in its own engine and bank.

        Sequence numbers start again at each reset, so the events of each epoch between
        resets are taken with the flips of their own epoch.
        """
        plan = self.event_plan
        recipes = [(self.images[image]["ens"], self.configs[config])
                   for image, config in zip(plan["images"], plan["configs"])]
        engines = np.asarray(plan["engines"], dtype=np.int64)
        banks = np.asarray(plan["banks"], dtype=np.int64)
        epochs = np.asarray(plan["epochs"], dtype=np.int64)
        decisions = np.zeros(len(events), dtype=model.DECISION_DTYPE)
        parts = []
        for epoch, flips in enumerate(plan["epoch_flips"]):
            rows = np.nonzero(epochs == epoch)[0]
            if rows.size == 0:
                continue
            found, reports = model.expect_with_errors(
                recipes, events[rows], flips, num_lanes=self.lanes, seqs=seqs[rows],
                engines=engines[rows], banks=banks[rows])
            decisions[rows] = found
            reports["event"] = rows[reports["event"]]
            parts.append(reports)
        reports = np.concatenate(parts) if parts else np.zeros(0, dtype=model.REPORT_DTYPE)
        return self.write_error_files(v, events, seqs, decisions, reports, engines)

    def write_errors(self, v, ens, config, bank, events, seqs):
        """Decisions of one variant under the error plan, with its event flags and reports."""
        decisions, reports = model.expect_with_errors(
            [(ens, config)] * model.NUM_BANKS, events, self.error_plan, active_bank=bank,
            num_lanes=self.lanes, seqs=seqs)
        return self.write_error_files(v, events, seqs, decisions, reports,
                                      model.engine_of_seq(seqs))

    def write_error_files(self, v, events, seqs, decisions, reports, engines):
        kinds = reports["kind"]
        ue_reports = np.bincount(reports["event"][kinds == model.REPORT_UE],
                                 minlength=len(events))
        ce_reports = np.bincount(reports["event"][kinds == model.REPORT_CE],
                                 minlength=len(events))
        with open(os.path.join(self.out, f"ecc_{v}.txt"), "w") as handle:
            for i, d in enumerate(decisions):
                engine = int(engines[i]) if seqs[i] >= 0 else -1
                handle.write(f"{int(seqs[i])} {engine} {int(d['parity_err'])} "
                             f"{int(d['corrected'])} {int(ue_reports[i])} {int(ce_reports[i])}\n")
        model.write_reports(os.path.join(self.out, f"ecc_reports_{v}.txt"), reports)
        totals = model.error_totals(decisions, reports)
        for key in ("uncorrectable", "corrected", "ue_reports", "ce_reports", "bank_ue"):
            self.manifest[f"variant_{v}_{key}"] = totals[key]
        progress(f"variant {v}: {totals['uncorrectable']} events with a UE, "
                 f"{totals['corrected']} with a CE, {totals['ue_reports']} UE and "
                 f"{totals['ce_reports']} CE reports")
        return decisions


# ---------------------------------------------------------------------------
# Tests


def basic(inputs, count, **ens_options):
    ens = inputs.ensemble(**ens_options)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(count, ens)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    return ens, events


def test_smoke(inputs):
    _, events = basic(inputs, 300)
    inputs.stream.add_events(0, inputs.split(events), gap_fraction=0.3, inner_gap_fraction=0.05)


def test_stream_back_to_back(inputs):
    # Two segments at full rate, played as two requests with no cycle between them
    _, events = basic(inputs, 48)
    units = inputs.split(events)
    inputs.stream.add_events(0, units[:24])
    inputs.stream.add_events(1, units[24:])
    inputs.manifest["back_to_back_beats"] = 8 * len(units)


def test_full_rate(inputs, count):
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(count, ens)
    config = inputs.add_config(inputs.tuned_config(ens, events[:5000]))
    inputs.add_variant(image, config)
    inputs.stream.add_events(0, inputs.split(events))


def test_corners(inputs):
    lanes = inputs.lanes
    per_phase = 160

    # Shallow padded trees, threshold hits, invalid features, per-region enables
    ens = inputs.ensemble(depth_min=1, depth_max=4)
    events = inputs.events(per_phase, ens, threshold_hit_fraction=0.4, all_invalid_fraction=0.05,
                           invalid_fraction=0.1)
    class_en = [0xFF, int(inputs.rng.integers(1, 255)), 0x10, 0x00]
    config = inputs.tuned_config(ens, events, class_en=class_en)
    phases = [(ens, events, config)]

    # Full-scale leaves with the bias at either rail, every class saturating
    for full_scale, bias in (("max", "max"), ("min", "min"), ("max", "min"), ("min", "max")):
        ens = inputs.ensemble(full_scale=full_scale, bias=bias, disabled_fraction=0.0)
        events = inputs.events(per_phase, ens)
        config = model.default_config()
        config["class_en"] = [0xFF, 0x0C, 0x81, 0x60]
        rail = model.SCORE_MAX if bias == "max" else model.SCORE_MIN
        for r in range(model.NUM_REGIONS):
            for c in range(model.NUM_CLASSES):
                config["code"][r][c] = (r * 4 + c) % 15 + 1
                config["thresh"][r][c] = rail if (r + c) % 2 == 0 else (
                    rail - 1 if bias == "max" else rail + 1)
        phases.append((ens, events, config))

    # Thresholds at the saturated score and one step above
    for segment, (ens, events, config) in enumerate(phases):
        image = inputs.add_ensemble_image(ens, junk=(segment == 0))
        config_index = inputs.add_config(config)
        inputs.add_variant(image, config_index)
        inputs.stream.add_events(segment, inputs.split(events), gap_fraction=0.2,
                                 inner_gap_fraction=0.05)
    inputs.manifest["phases"] = len(phases)
    progress(f"corners at {lanes} lanes: {len(phases)} phases")


def malformed_mix(inputs, segment, ens, state, count):
    """Short, long, overrun and gapped events mixed with good ones."""
    stream = inputs.stream
    rng = inputs.rng
    events = inputs.split(inputs.events(count, ens))
    kinds = []
    for i, event in enumerate(events):
        kind = i % 10
        kinds.append(kind)
        if kind == 1:
            # Short event with TLAST on beat 1 to 7, then an immediate start (overrun)
            beats = int(rng.integers(1, 8))
            stream.add(segment, event, [0] * beats, beats, state=state)
        elif kind == 2:
            # No TLAST on the eighth beat, ends a few beats later
            beats = int(rng.integers(9, 13))
            stream.add(segment, event, [0] * beats, beats, state=state)
        elif kind == 3:
            # Good event with gaps inside
            gaps = [int(rng.integers(0, 5)) for _ in range(8)]
            stream.add(segment, event, gaps, state=state)
        elif kind == 4:
            # Single-beat event, next first beat exactly 8 cycles later
            stream.add(segment, event, [3], 1, state=state)
            stream.add(segment, inputs.events(1, ens), [7] + [0] * 7, state=state)
        elif kind == 5:
            # Single-beat event, next first beat 7 cycles later (overrun)
            stream.add(segment, event, [3], 1, state=state)
            stream.add(segment, inputs.events(1, ens), [6] + [0] * 7, state=state)
        elif kind == 6:
            # Overrun of a short event, then an event 8 cycles after the overrun
            stream.add(segment, event, [2, 0], 2, state=state)
            stream.add(segment, inputs.events(1, ens), [0, 0, 0], 3, state=state)
            stream.add(segment, inputs.events(1, ens), [2] + [0] * 7, state=state)
        elif kind == 7:
            # TLAST on every beat
            stream.add(segment, event, [1], 1, state=state)
        else:
            stream.add(segment, event, [int(rng.integers(0, 3))] + [0] * 7, state=state)
    return kinds


def test_outcomes(inputs):
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(200, ens)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    malformed_mix(inputs, 0, ens, CLOSED, 40)
    malformed_mix(inputs, 1, ens, OPEN, 120)
    malformed_mix(inputs, 2, ens, CLOSED, 40)
    malformed_mix(inputs, 3, ens, OPEN, 60)
    inputs.stream.add_events(4, inputs.split(inputs.events(400, ens)), state=LIVE,
                             gap_fraction=0.2)


def two_models(inputs, count, gap_fraction=0.2, separate_configs=True):
    ens_a = inputs.ensemble()
    ens_b = inputs.ensemble(depth_min=3)
    image_a = inputs.add_ensemble_image(ens_a)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)
    events = inputs.events(count, ens_a)
    config_a = inputs.add_config(inputs.tuned_config(ens_a, events))
    config_b = inputs.add_config(inputs.tuned_config(ens_b, events)) if separate_configs \
        else config_a
    inputs.add_variant(image_a, config_a)
    inputs.add_variant(image_b, config_b)
    return ens_a, ens_b, events


def traffic_during_load(inputs):
    """Events spanning at least two loads at about one event per 9 cycles."""
    image_cycles = model.padded_image_beats(inputs.lanes) + 2500
    return 2 * image_cycles // 9 + 600


def test_hold(inputs):
    _, _, events = two_models(inputs, traffic_during_load(inputs) + 700)
    split = inputs.split(events)
    main = len(split) - 300
    inputs.stream.add_events(0, split[:main], state=LIVE, gap_fraction=0.2)

    # Single events at the edges of HOLD
    for segment in range(1, 5):
        inputs.stream.add_events(segment, split[main + segment - 1:main + segment], state=LIVE)

    # Traffic across a write of one class enable register
    switched = dict(inputs.configs[1])
    switched["class_en"] = list(switched["class_en"])
    switched["class_en"][0] = 0x3C
    inputs.add_variant(1, inputs.add_config(switched))
    inputs.stream.add_events(5, split[main + 4:], state=LIVE)
    inputs.manifest["hold_on_event"] = 100
    inputs.manifest["hold_off_event"] = 160
    inputs.manifest["recipe_event"] = 260


def test_reload(inputs):
    _, _, events = two_models(inputs, traffic_during_load(inputs) // 2 + 600,
                                      separate_configs=False)
    inputs.stream.add_events(0, inputs.split(events), state=LIVE, gap_fraction=0.15)
    inputs.manifest["load_event"] = 200


def test_load_inflight(inputs):
    _, _, events = two_models(inputs, traffic_during_load(inputs) // 2 + 600,
                                      separate_configs=False)
    inputs.stream.add_events(0, inputs.split(events[:150]), state=LIVE)
    inputs.stream.add_events(1, inputs.split(events[150:]), state=LIVE, gap_fraction=0.1)


def test_load_errors(inputs):
    ens_a = inputs.ensemble()
    ens_b = inputs.ensemble()
    good_a = inputs.add_ensemble_image(ens_a)
    good_b = inputs.add_ensemble_image(ens_b, junk=True)
    events = inputs.events(40 * 9, ens_a)
    config = inputs.add_config(inputs.tuned_config(ens_a, events))
    inputs.add_variant(good_a, config)
    inputs.add_variant(good_b, config)

    # Bad magic with a correct CRC
    image, crc = inputs.patched_image(ens_a, 0, struct.pack("<I", 0x4F504843))
    bad_magic = inputs.add_image(image, expected_error=1, crc=crc, ens=ens_a)

    # Bad format version
    image, crc = inputs.patched_image(ens_a, 4, bytes([2]))
    bad_version = inputs.add_image(image, expected_error=1, crc=crc, ens=ens_a)

    # Geometry: lane count and image length
    image, crc = inputs.patched_image(ens_a, 5, bytes([(inputs.lanes % 32) + 1]))
    bad_lanes = inputs.add_image(image, expected_error=2, crc=crc, ens=ens_a)
    beats = model.image_beats(inputs.lanes)
    image, crc = inputs.patched_image(ens_a, 10, struct.pack("<I", beats + 16))
    bad_length = inputs.add_image(image, expected_error=2, crc=crc, ens=ens_a)

    # CRC: one data byte flipped in the leaf section, trailer kept
    offset = (beats - 20) * model.BEAT_BYTES + 1
    original = model.pack(ens_a, inputs.lanes)
    image, crc = inputs.patched_image(ens_a, offset, bytes([original[offset] ^ 0x10]),
                                      fix_crc=False)
    bad_crc = inputs.add_image(image, expected_error=4, crc=crc, ens=ens_a)

    for name, index in (("bad_magic", bad_magic), ("bad_version", bad_version),
                        ("bad_lanes", bad_lanes), ("bad_length", bad_length),
                        ("bad_crc", bad_crc), ("good_a", good_a), ("good_b", good_b)):
        inputs.manifest[f"image_{name}"] = index
    inputs.manifest["read_error_burst"] = model.padded_image_beats(inputs.lanes) // 32
    inputs.manifest["read_error_beat"] = 5

    # Events after each step of the load sequence
    states = [OPEN, CLOSED, OPEN, CLOSED, CLOSED, OPEN, CLOSED, OPEN, OPEN]
    for segment, state in enumerate(states):
        inputs.stream.add_events(segment, inputs.split(events[40 * segment:40 * (segment + 1)]),
                                 state=state, gap_fraction=0.2)


def test_load_drain(inputs):
    _, _, events = two_models(inputs, 400, separate_configs=False)
    split = inputs.split(events)
    stream = inputs.stream

    # A burst ending in a 5-beat event without TLAST
    stream.add_events(0, split[0:30], state=LIVE, gap_fraction=0.2)
    stream.add(0, split[30], [0] * 5, 5, tlast_at=-1, state=LIVE)

    # The three beats that finish it after the load, then good events
    stream.add(1, split[31], [0] * 3, 3, state=LIVE)
    stream.add_events(1, split[32:80], state=LIVE, gap_fraction=0.2)

    # An event with a long gap across the start
    stream.add(2, split[80], [0, 0, 0, 0, 400, 0, 0, 0], state=LIVE)
    stream.add_events(2, split[81:130], state=LIVE, gap_fraction=0.2)

    # A first beat in the cycle of the start, then the rest
    stream.add_events(3, split[130:131], state=LIVE)
    stream.add_events(4, split[131:200], state=LIVE, gap_fraction=0.2)
    inputs.manifest["load_bound"] = 24000


def test_rec_backpressure(inputs):
    _, events = basic(inputs, 900)
    split = inputs.split(events)
    inputs.stream.add_events(0, split[0:300])
    inputs.stream.add_events(1, split[300:600], gap_fraction=0.1)
    inputs.stream.add_events(2, split[600:650])
    inputs.stream.add_events(3, split[650:900], gap_fraction=0.3)
    inputs.manifest["fifo_records"] = 42
    inputs.manifest["fill_events"] = 50


def node_paths(ens, events, lanes):
    """Node addresses read at every level and the leaf address, per event and tree."""
    arrays = model.model_arrays(ens, lanes)
    values = events["feature"].astype(np.int64)
    invalid = model.invalid_matrix(events)
    trees = lanes * model.NUM_SLOTS
    path = np.zeros((len(events), trees), dtype=np.int64)
    feature = arrays["feature"].reshape(trees, -1)
    threshold = arrays["threshold"].reshape(trees, -1).astype(np.int64)
    default_left = arrays["default_left"].reshape(trees, -1)
    addresses = []
    slots = np.arange(trees) % model.NUM_SLOTS
    for k in range(model.DEPTH):
        node = (1 << k) - 1 + path
        addresses.append(slots[None, :] * (1 << k) + path)
        f = feature[np.arange(trees)[None, :], node]
        v = np.take_along_axis(values, f, axis=1)
        miss = np.take_along_axis(invalid, f, axis=1)
        right = v >= threshold[np.arange(trees)[None, :], node]
        right = np.where(miss, ~default_left[np.arange(trees)[None, :], node], right)
        path = 2 * path + right
    leaf = slots[None, :] * model.NUM_LEAVES + path
    return addresses, leaf


def pick_private_read(addresses, target, window, level):
    """A tree whose level word read by the target is read by no neighbour in the window."""
    count = addresses[0].shape[0]
    low = max(0, target - window)
    high = min(count, target + window + 1)
    neighbours = [i for i in range(low, high) if i != target]
    words = addresses[level] if level >= 0 else None
    for tree in range(addresses[0].shape[1]):
        mine = words[target, tree]
        if all(words[i, tree] != mine for i in neighbours):
            return tree, int(mine)
    return None


def test_parity(inputs):
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(260, ens, threshold_hit_fraction=0.0)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    inputs.stream.add_events(0, inputs.split(events))
    addresses, leaf = node_paths(ens, events, inputs.lanes)

    # Node word of level 6 read by one event near 100 alone among its neighbours
    for node_target in range(100, 140):
        found = pick_private_read(addresses, node_target, 12, 6)
        if found is not None:
            break
    if found is None:
        raise SystemExit("gen: no private node read found")
    tree, address = found
    inputs.manifest["node_event"] = node_target
    inputs.manifest["node_lane"] = tree // model.NUM_SLOTS
    inputs.manifest["node_level"] = 6
    inputs.manifest["node_address"] = address

    # Leaf word read by one event near 180 alone among its neighbours
    for leaf_target in range(180, 220):
        found = pick_private_read([leaf], leaf_target, 12, 0)
        if found is not None:
            break
    if found is None:
        raise SystemExit("gen: no private leaf read found")
    tree, address = found
    inputs.manifest["leaf_event"] = leaf_target
    inputs.manifest["leaf_lane"] = tree // model.NUM_SLOTS
    inputs.manifest["leaf_address"] = address


def test_reset_traffic(inputs):
    _, events = basic(inputs, 700)
    events = inputs.split(events)
    inputs.stream.add_events(0, events[0:300], state=LIVE)
    inputs.stream.add_events(1, events[300:320], state=LIVE)
    inputs.stream.add_events(2, events[320:700], state=LIVE, gap_fraction=0.2)
    inputs.manifest["reset_event"] = 150


def test_reset_load(inputs):
    _, _, events = two_models(inputs, 500, separate_configs=False)
    split = inputs.split(events)
    inputs.stream.add_events(0, split[0:100])
    inputs.stream.add_events(1, split[100:120], state=LIVE)
    inputs.stream.add_events(2, split[120:500], state=LIVE, gap_fraction=0.2)
    inputs.manifest["reset_after_cycles"] = model.padded_image_beats(inputs.lanes) // 3


def test_races(inputs):
    _, events = basic(inputs, 200)
    events = inputs.split(events)
    offsets = 7

    # One event per race case, counter clears first, then interrupt clears
    for segment in range(2 * offsets):
        inputs.stream.add_events(segment, events[segment:segment + 1], state=LIVE)
    inputs.stream.add_events(2 * offsets, events[2 * offsets:], gap_fraction=0.2)
    inputs.manifest["race_offsets"] = offsets
    inputs.manifest["race_first_offset"] = -2


def test_load_time(inputs):
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(100, ens)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    inputs.stream.add_events(0, inputs.split(events))
    inputs.manifest["load_bound"] = 24000


def test_stress(inputs):
    ens_a, ens_b, _ = two_models(inputs, 0, separate_configs=False)
    ens = ens_a
    for segment in range(6):
        malformed_mix(inputs, segment, ens, LIVE, 300)
        inputs.stream.add_events(segment, inputs.split(inputs.events(300, ens)), state=LIVE,
                                 gap_fraction=0.3, inner_gap_fraction=0.05)
        ens = ens_b if ens is ens_a else ens_a


def test_load_edges(inputs):
    _, events = basic(inputs, 200)
    split = inputs.split(events)

    # One event per offset of its first beat from the load-end interrupt
    offsets = 14
    for segment in range(offsets):
        inputs.stream.add_events(segment, split[segment:segment + 1], state=LIVE)
    inputs.stream.add_events(offsets, split[offsets:offsets + 1], state=LIVE)
    inputs.stream.add_events(offsets + 1, split[offsets + 1:], state=LIVE, gap_fraction=0.2)
    inputs.manifest["reopen_offsets"] = offsets
    inputs.manifest["reopen_first_offset"] = -11
    inputs.manifest["start_offsets"] = 6
    inputs.manifest["start_first_offset"] = -3


def test_thresh_race(inputs):
    ens = inputs.ensemble()
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(520, ens)
    events["region"] = 0

    # Class 0 alone wins, so THRESH[0][0] decides every event
    low = model.default_config()
    low["class_en"] = [0x01] * model.NUM_REGIONS
    low["code"][0][0] = 0xA
    low["thresh"][0][0] = model.SCORE_MIN
    high = model.default_config()
    high["class_en"] = list(low["class_en"])
    high["code"][0][0] = 0xA
    high["thresh"][0][0] = model.SCORE_MAX
    inputs.add_variant(image, inputs.add_config(low))
    inputs.add_variant(image, inputs.add_config(high))
    inputs.stream.add_events(0, inputs.split(events))
    inputs.manifest["race_writes"] = 16
    inputs.manifest["thresh_low"] = model.SCORE_MIN & model.SCORE_MASK
    inputs.manifest["thresh_high"] = model.SCORE_MAX


def test_rec_fill(inputs):
    _, events = basic(inputs, 160)
    split = inputs.split(events)
    fifo_records = 42

    # Fill from empty with the sink stopped, then single events between sink credits
    inputs.stream.add_events(0, split[:fifo_records])
    for segment in range(1, 5):
        inputs.stream.add_events(segment, split[fifo_records + segment - 1:fifo_records + segment])
    inputs.stream.add_events(5, split[fifo_records + 4:], gap_fraction=0.2)
    inputs.manifest["fifo_records"] = fifo_records


def test_reset_short(inputs):
    _, _, events = two_models(inputs, 1200, separate_configs=False)
    split = inputs.split(events)
    inputs.stream.add_events(0, split[0:400], state=LIVE, gap_fraction=0.1)
    inputs.stream.add_events(1, split[400:420], state=LIVE)
    inputs.stream.add_events(2, split[420:700], state=LIVE, gap_fraction=0.2)
    inputs.stream.add_events(3, split[700:720], state=LIVE)
    inputs.stream.add_events(4, split[720:1200], state=LIVE, gap_fraction=0.2)
    inputs.manifest["reset_event"] = 200
    inputs.manifest["reset_after_cycles"] = model.padded_image_beats(inputs.lanes) // 2


def test_framing_edges(inputs):
    ens, events = basic(inputs, 300)
    split = inputs.split(events)
    stream = inputs.stream
    pool = iter(split)

    # No TLAST on beat 8, TLAST on beat 9 or later, next event at once
    for beats in (9, 10, 16, 24, 40):
        stream.add(0, next(pool), [0] * beats, beats)
        stream.add(0, next(pool))
        stream.add(0, next(pool))

    # One-beat events with TLAST, back to back, each overrun against the one before
    for _ in range(3):
        stream.add(0, next(pool), [2], 1)
        stream.add(0, next(pool), [0], 1)
        stream.add(0, next(pool), [6], 1)
        stream.add(0, next(pool), [7] + [0] * 7)

    # Overrun events that are long or short themselves
    stream.add(0, next(pool), [3, 0], 2)
    stream.add(0, next(pool), [0] * 12, 12)
    stream.add(0, next(pool), [0] * 8)
    stream.add(0, next(pool), [4] + [0] * 7)
    stream.add(0, next(pool), [0] * 3, 3)
    stream.add(0, next(pool), [4] + [0] * 7)

    # Short events ending at each beat, followed at once and 8 cycles after their start
    for beats in range(1, 8):
        stream.add(0, next(pool), [1] + [0] * (beats - 1), beats)
        stream.add(0, next(pool), [0] * 8)
        stream.add(0, next(pool), [8 - beats - 1 if beats < 8 else 0] + [0] * 7)
        stream.add(0, next(pool), [3] + [0] * 7)

    # Gaps before the eighth beat
    stream.add(0, next(pool), [5, 0, 0, 0, 0, 0, 0, 30])
    stream.add(0, next(pool), [0] * 8)

    # HOLD pulses inside single events
    for segment in range(1, 4):
        stream.add(segment, next(pool), state=LIVE)
    stream.add_events(4, [next(pool) for _ in range(40)], gap_fraction=0.2)


def test_csr_map(inputs):
    _, events = basic(inputs, 60)
    inputs.stream.add_events(0, inputs.split(events), gap_fraction=0.2)


# ---------------------------------------------------------------------------
# Model banks and swaps

STEP_LOAD = 0
STEP_SWAP = 1


def swap_models(inputs, count, full_depth=False):
    """Models A for bank 0 and B for bank 1 with their own recipes, and mixed events."""
    if full_depth:
        ens_a = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
        ens_b = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    else:
        ens_a = inputs.ensemble()
        ens_b = inputs.ensemble(depth_min=3)
    image_a = inputs.add_ensemble_image(ens_a)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)
    events = mixed_events(inputs, count, (ens_a, ens_b))
    sample = events[:5000]
    config_a = inputs.add_config(inputs.tuned_config(ens_a, sample))
    config_b = inputs.add_config(inputs.tuned_config(ens_b, sample, class_en=random_enables(inputs)))
    inputs.add_variant(image_a, config_a, 0)
    inputs.add_variant(image_b, config_b, 1)
    return ens_a, ens_b, events


def mixed_events(inputs, count, ensembles):
    """Events that hit thresholds of every given ensemble, interleaved."""
    parts = [inputs.events(count // len(ensembles) + 1, ens) for ens in ensembles]
    events = model.make_events(len(parts) * len(parts[0]))
    for k, part in enumerate(parts):
        events[k::len(parts)] = part
    return events[:count]


def random_enables(inputs):
    return [0xFF] + [int(inputs.rng.integers(1, 256)) for _ in range(model.NUM_REGIONS - 1)]


def background_load_events(inputs):
    """Events at full rate that cover one background load with its checks."""
    return (model.padded_image_beats(inputs.lanes) + 300 + 2500) // 8 + 1


def swap_plan(inputs, steps, ahead_range):
    """Manifest of background loads and swaps, and the events they need at full rate."""
    events = 0
    for k, (kind, variant) in enumerate(steps):
        ahead = int(inputs.rng.integers(ahead_range[0], ahead_range[1] + 1))
        inputs.manifest[f"step_{k}_kind"] = kind
        inputs.manifest[f"step_{k}_variant"] = variant
        inputs.manifest[f"step_{k}_ahead"] = ahead
        events += ahead + 150
        if kind == STEP_LOAD:
            events += background_load_events(inputs)
    inputs.manifest["steps"] = len(steps)
    inputs.manifest["start_event"] = 40
    return events + 40 + 200


def test_swap_full_rate(inputs, long_run):
    if long_run:
        # Loads into either bank, swaps back without a load, and random arm distances
        steps = [(STEP_LOAD, 1), (STEP_SWAP, 0), (STEP_SWAP, 1), (STEP_LOAD, 2), (STEP_SWAP, 1),
                 (STEP_LOAD, 3), (STEP_SWAP, 1), (STEP_SWAP, 3)]
        count = swap_plan(inputs, steps, (200, 800))
        _, _, events = swap_models(inputs, count, full_depth=True)
        ens_c = inputs.ensemble(depth_min=5, depth_max=7, disabled_fraction=0.0)
        ens_d = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.05)
        image_c = inputs.add_ensemble_image(ens_c, junk=True)
        image_d = inputs.add_ensemble_image(ens_d)
        sample = events[:5000]
        config_c = inputs.add_config(inputs.tuned_config(ens_c, sample,
                                                         class_en=random_enables(inputs)))
        config_d = inputs.add_config(inputs.tuned_config(ens_d, sample))
        inputs.add_variant(image_c, config_c, 0)
        inputs.add_variant(image_d, config_d, 0)
    else:
        steps = [(STEP_LOAD, 1), (STEP_SWAP, 0)]
        count = swap_plan(inputs, steps, (300, 300))
        _, _, events = swap_models(inputs, count, full_depth=True)
    inputs.stream.add_events(0, inputs.split(events))
    progress(f"{len(steps)} steps over {count} events at full rate")


def test_swap_direct_load(inputs):
    _, _, events = swap_models(inputs, 1600)
    ens_c = inputs.ensemble(depth_min=2)
    image_c = inputs.add_ensemble_image(ens_c)
    inputs.add_variant(image_c, 1, 1)
    inputs.stream.add_events(0, inputs.split(events), state=LIVE, gap_fraction=0.1)
    inputs.manifest["arm_event"] = 20
    inputs.manifest["swap_ahead"] = 60
    inputs.manifest["after_load_events"] = 100


def test_swap_write_hold(inputs):
    count = 1700
    ens_a, _, events = swap_models(inputs, count)
    ens_c = inputs.ensemble(depth_min=4)
    image_c = inputs.add_ensemble_image(ens_c)

    # New recipe of bank 0: every decision passes with a code that differs from the old one,
    # and region 0 has no class enabled, so each register written alone changes decisions
    old = inputs.configs[0]
    new = model.default_config()
    new["class_en"] = [0x00, 0x7F, 0xFE, 0x3C]
    new["thresh"] = [[model.SCORE_MIN] * model.NUM_CLASSES for _ in range(model.NUM_REGIONS)]
    new["code"] = [[code % 15 + 1 for code in row] for row in old["code"]]
    inputs.add_variant(0, inputs.add_config(new), 0)
    config_c = inputs.add_config(inputs.tuned_config(ens_c, events, class_en=random_enables(inputs)))
    inputs.add_variant(image_c, config_c, 1)
    inputs.stream.add_events(0, inputs.split(events))
    inputs.manifest["arm_event"] = 20
    inputs.manifest["swap_ahead"] = 40


def test_swap_bg_load(inputs):
    count = 2 * background_load_events(inputs) + 400
    _, _, events = swap_models(inputs, count, full_depth=True)
    inputs.stream.add_events(0, inputs.split(events))
    inputs.manifest["start_event"] = 20
    inputs.manifest["load_bound"] = 24000

    # Parity bit of a leaf word in the middle of the shadow bank's leaf RAM, engine 0
    inputs.manifest["parity_lane"] = int(inputs.rng.integers(0, inputs.lanes))
    inputs.manifest["parity_address"] = int(inputs.rng.integers(600, 1400))


# ---------------------------------------------------------------------------
# Swap requests, refusals, load errors and resets


def add_segments(inputs, events, sizes, gap_fraction=0.2):
    split = inputs.split(events)
    first = 0
    for segment, size in enumerate(sizes):
        inputs.stream.add_events(segment, split[first:first + size], state=LIVE,
                                 gap_fraction=gap_fraction)
        first += size


def test_swap_after_reset(inputs):
    sizes = [40, 200]
    _, _, events = swap_models(inputs, sum(sizes))
    add_segments(inputs, events, sizes)


def test_swap_registers(inputs):
    sizes = [10, 5, 10, 10, 5]
    _, _, events = swap_models(inputs, sum(sizes) + 4 + 10 + 20)
    add_segments(inputs, events[:sum(sizes)], sizes)
    pool = iter(inputs.split(events[sum(sizes):]))
    stream = inputs.stream

    # Events that get no sequence number: short, long, short and overrun, then good ones
    stream.add(5, next(pool), [0] * 3, 3, state=LIVE)
    stream.add(5, next(pool), [5] + [0] * 9, 10, state=LIVE)
    stream.add(5, next(pool), [2], 1, state=LIVE)
    stream.add(5, next(pool), [3] + [0] * 7, state=LIVE)
    inputs.manifest["malformed_units"] = 4
    stream.add_events(5, [next(pool) for _ in range(10)], state=LIVE, gap_fraction=0.2)
    stream.add_events(6, list(pool), state=LIVE, gap_fraction=0.2)


def test_swap_races(inputs):
    offsets = 7
    sizes = [1] * (3 * offsets) + [40]
    _, _, events = swap_models(inputs, sum(sizes))
    add_segments(inputs, events, sizes, gap_fraction=0.0)
    inputs.manifest["sweep_offsets"] = offsets
    inputs.manifest["sweep_first_offset"] = -3


def test_swap_load_errors(inputs):
    lanes = inputs.lanes
    padded = model.padded_image_beats(lanes)

    # Traffic of at least 8 cycles an event that outlasts each load up to its failure; a
    # header failure still takes the 32 bursts in flight
    whole = (padded + 300 + 2600) // 8
    header = (300 + 32 * 16 + 300) // 8
    sizes = [whole, header, header, (padded // 2 + 700) // 8, (padded + 700) // 8, whole, whole,
             whole, 20, 60]
    _, ens_b, events = swap_models(inputs, sum(sizes))
    image, crc = inputs.patched_image(ens_b, 0, struct.pack("<I", 0x4F504843))
    bad_magic = inputs.add_image(image, expected_error=1, crc=crc, ens=ens_b)
    image, crc = inputs.patched_image(ens_b, 5, bytes([(lanes % 32) + 1]))
    bad_lanes = inputs.add_image(image, expected_error=2, crc=crc, ens=ens_b)
    offset = (model.image_beats(lanes) - 20) * model.BEAT_BYTES + 1
    original = model.pack(ens_b, lanes)
    image, crc = inputs.patched_image(ens_b, offset, bytes([original[offset] ^ 0x10]),
                                      fix_crc=False)
    bad_crc = inputs.add_image(image, expected_error=4, crc=crc, ens=ens_b)
    inputs.manifest["image_bad_magic"] = bad_magic
    inputs.manifest["image_bad_lanes"] = bad_lanes
    inputs.manifest["image_bad_crc"] = bad_crc
    inputs.manifest["read_error_burst"] = padded // 32
    inputs.manifest["read_error_beat"] = 5
    add_segments(inputs, events, sizes)


def test_swap_refused(inputs):
    sizes = [80, 150, 200, 40]
    _, _, events = swap_models(inputs, sum(sizes))
    add_segments(inputs, events, sizes)


def test_swap_parity(inputs):
    ens_a, ens_b, _ = swap_models(inputs, 520, full_depth=True)
    lanes = inputs.lanes
    count = 260
    parts = [inputs.events(count, ens, threshold_hit_fraction=0.0) for ens in (ens_a, ens_b)]
    for segment, part in enumerate(parts):
        inputs.stream.add_events(segment, inputs.split(part))

    # Node word of level 6 read by one bank 0 event alone among its neighbours
    addresses, _ = node_paths(ens_a, parts[0], lanes)
    found = None
    for target in range(100, 140):
        found = pick_private_read(addresses, target, 12, 6)
        if found is not None:
            break
    if found is None:
        raise SystemExit("gen: no private node read found in bank 0")
    tree, address = found
    inputs.manifest["bank0_event"] = target
    inputs.manifest["bank0_lane"] = tree // model.NUM_SLOTS
    inputs.manifest["bank0_memory"] = 6
    inputs.manifest["bank0_address"] = address

    # Leaf word read by one bank 1 event alone among its neighbours
    _, leaf = node_paths(ens_b, parts[1], lanes)
    found = None
    for target in range(100, 140):
        found = pick_private_read([leaf], target, 12, 0)
        if found is not None:
            break
    if found is None:
        raise SystemExit("gen: no private leaf read found in bank 1")
    tree, address = found
    inputs.manifest["bank1_event"] = count + target
    inputs.manifest["bank1_lane"] = tree // model.NUM_SLOTS
    inputs.manifest["bank1_memory"] = 7
    inputs.manifest["bank1_address"] = address


def test_swap_reset(inputs):
    sizes = [700, 20, 300, 20, 100]
    _, _, events = swap_models(inputs, sum(sizes))
    add_segments(inputs, events, sizes, gap_fraction=0.1)
    inputs.manifest["reset_after_cycles"] = model.padded_image_beats(inputs.lanes) // 3


def test_swap_write_at_once(inputs):
    sizes = [200, 300, 60]
    ens_a, ens_b, events = swap_models(inputs, sum(sizes))

    # Second recipes of both banks, with other enables, thresholds and codes
    b2 = inputs.tuned_config(ens_b, events, class_en=[0xFF, 0x3C, 0x0F, 0xF0], pass_fraction=0.3)
    a2 = inputs.tuned_config(ens_a, events, class_en=[0x0F, 0xFF, 0xF0, 0x3C], pass_fraction=0.7)
    config_b2 = inputs.add_config(b2)
    config_a2 = inputs.add_config(a2)
    inputs.manifest["config_b2"] = config_b2
    inputs.manifest["config_a2"] = config_a2
    inputs.manifest["variant_b2"] = inputs.add_variant(1, config_b2, 1)
    inputs.manifest["variant_a2"] = inputs.add_variant(0, config_a2, 0)
    split = inputs.split(events)
    inputs.stream.add_events(0, split[:sizes[0]], state=LIVE)
    inputs.stream.add_events(1, split[sizes[0]:sizes[0] + sizes[1]], state=LIVE)
    inputs.stream.add_events(2, split[sizes[0] + sizes[1]:], state=LIVE, gap_fraction=0.2)


def test_perr_both(inputs):
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(260, ens, threshold_hit_fraction=0.0)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    inputs.stream.add_events(0, inputs.split(events))
    addresses, _ = node_paths(ens, events, inputs.lanes)

    # An even event reads a level-6 word of the last lane at slot s + 8 alone in engine 0, and
    # the next event a level-6 word of lane 0 at slot s alone in engine 1, in the same cycle.
    # Engine 1's word sits in the lower lane, so only the engine order can pick engine 0's.
    level = 6
    lanes = inputs.lanes
    slots = model.NUM_SLOTS
    half = slots // 2
    for target in range(100, 160, 2):
        picks = []
        for tree0 in range((lanes - 1) * slots + half, lanes * slots):
            tree1 = tree0 - (lanes - 1) * slots - half
            private = True
            for event, tree in ((target, tree0), (target + 1, tree1)):
                mine = addresses[level][event, tree]
                for other in range(event - 12, event + 13):
                    if other != event and addresses[level][other, tree] == mine:
                        private = False
            if private:
                picks = [(tree0, int(addresses[level][target, tree0])),
                         (tree1, int(addresses[level][target + 1, tree1]))]
                break
        if picks:
            break
    if not picks:
        raise SystemExit("gen: no pair of private reads found")
    inputs.manifest["both_event"] = target
    inputs.manifest["both_level"] = level
    for engine, (tree, address) in enumerate(picks):
        inputs.manifest[f"both_{engine}_lane"] = tree // slots
        inputs.manifest[f"both_{engine}_slot"] = tree % slots
        inputs.manifest[f"both_{engine}_address"] = address


def test_perr_clear(inputs):
    ens = inputs.ensemble(depth_min=7, depth_max=7, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(120, ens)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    addresses, leaf = node_paths(ens, events, inputs.lanes)
    slots = model.NUM_SLOTS
    offsets = 7

    # The primer event reads two level-6 words of lane 0 in different slots, and the race event
    # one leaf word of the last lane
    primer = 0
    race = 1
    inputs.manifest["clear_primer_lane"] = 0
    inputs.manifest["clear_primer_level"] = 6
    inputs.manifest["clear_primer_address_0"] = int(addresses[6][primer, 2])
    inputs.manifest["clear_primer_address_1"] = int(addresses[6][primer, 9])
    last = inputs.lanes - 1
    inputs.manifest["clear_race_lane"] = last
    inputs.manifest["clear_race_address"] = int(leaf[race, last * slots + 5])

    # Calibration, then a primer and a race event per offset, then ordinary traffic
    split = inputs.split(events)
    stream = inputs.stream
    stream.add_events(0, [split[race]], state=LIVE)
    for i in range(offsets):
        stream.add_events(1 + 2 * i, [split[primer]], state=LIVE)
        stream.add_events(2 + 2 * i, [split[race]], state=LIVE)
    stream.add_events(1 + 2 * offsets, split[2:], gap_fraction=0.2, state=LIVE)
    inputs.manifest["clear_offsets"] = offsets
    inputs.manifest["clear_first_offset"] = -3


def test_counter_limits(inputs):
    _, events = basic(inputs, 200)
    pool = iter(inputs.split(events))
    stream = inputs.stream
    counters = 7
    cases = 7
    eighth = 7

    # Seven single cases per counter: calibration, three steps to the limit, three clears. The
    # record FIFO is filled before the REC_DROPPED cases, and segments are numbered in play order.
    segment = 0
    for counter in range(counters):
        if counter == 5:
            stream.add_events(segment, [next(pool) for _ in range(42)])
            inputs.manifest["limit_fill_segment"] = segment
            segment += 1
        inputs.manifest[f"limit_{counter}_segment"] = segment
        for _ in range(cases):
            if counter == 1:
                # A one-beat event, then an overrun 4 cycles after its beat
                stream.add(segment, next(pool), [0], 1)
                stream.add(segment, next(pool), [3] + [0] * 7)
                reference = 4
            elif counter == 2:
                stream.add(segment, next(pool), state=CLOSED)
                reference = eighth
            elif counter == 3:
                # TLAST on the third beat
                stream.add(segment, next(pool), [0] * 3, 3)
                reference = 2
            else:
                stream.add(segment, next(pool))
                reference = eighth
            segment += 1
        inputs.manifest[f"limit_{counter}_reference"] = reference
    stream.add_events(segment, list(pool), gap_fraction=0.2)
    inputs.manifest["limit_tail_segment"] = segment


TESTS = {
    "smoke": test_smoke,
    "full_rate": lambda inputs: test_full_rate(inputs, 200000),
    "full_rate_ci": lambda inputs: test_full_rate(inputs, 2000),
    "corners": test_corners,
    "outcomes": test_outcomes,
    "hold": test_hold,
    "reload": test_reload,
    "load_inflight": test_load_inflight,
    "load_errors": test_load_errors,
    "load_drain": test_load_drain,
    "rec_backpressure": test_rec_backpressure,
    "parity": test_parity,
    "reset_traffic": test_reset_traffic,
    "reset_load": test_reset_load,
    "races": test_races,
    "load_time": test_load_time,
    "stress": test_stress,
    "load_edges": test_load_edges,
    "thresh_race": test_thresh_race,
    "rec_fill": test_rec_fill,
    "reset_short": test_reset_short,
    "framing_edges": test_framing_edges,
    "csr_map": test_csr_map,
    "corners_1": test_corners,
    "corners_5": test_corners,
    "reload_1": test_reload,
    "reload_5": test_reload,
    "parity_5": test_parity,
    "smoke_17": test_smoke,
    "swap_full_rate": lambda inputs: test_swap_full_rate(inputs, False),
    "swap_full_rate_long": lambda inputs: test_swap_full_rate(inputs, True),
    # The scrub tests plant their errors through the registers on the long swap traffic
    "scrub_repair": lambda inputs: test_swap_full_rate(inputs, True),
    "scrub_full_rate": lambda inputs: test_swap_full_rate(inputs, True),
    "scrub_load_race": lambda inputs: test_swap_full_rate(inputs, True),
    "scrub_sweep_rate": lambda inputs: test_swap_full_rate(inputs, True),
    "scrub_ue_bookkeeping": lambda inputs: test_swap_full_rate(inputs, True),
    "scrub_walk_meet": lambda inputs: test_swap_full_rate(inputs, True),
    "swap_direct_load": test_swap_direct_load,
    "swap_write_hold": test_swap_write_hold,
    "swap_bg_load": test_swap_bg_load,
    "swap_after_reset": test_swap_after_reset,
    "swap_registers": test_swap_registers,
    "swap_races": test_swap_races,
    "swap_load_errors": test_swap_load_errors,
    "swap_refused": test_swap_refused,
    "swap_parity": test_swap_parity,
    "swap_reset": test_swap_reset,
    "swap_write_at_once": test_swap_write_at_once,
    "perr_both": test_perr_both,
    "perr_both_5": test_perr_both,
    "perr_clear_race": test_perr_clear,
    "counter_limits": test_counter_limits,
    "stream_back_to_back": test_stream_back_to_back,
    # A random power-up state, then the smoke test's traffic
    "reset_random_start": test_smoke,
    "reset_random_start_32": test_smoke,
    "reset_random_short": test_smoke,
}

# Add the error-correction tests, which replace the parity tests of version 1.1
import gen_ecc  # noqa: E402

TESTS.update(gen_ecc.tests(sys.modules[__name__]))

# Add the engine fencing and score histogram tests
import gen_fence  # noqa: E402
import gen_hist  # noqa: E402

TESTS.update(gen_fence.tests(sys.modules[__name__]))
TESTS.update(gen_hist.tests(sys.modules[__name__]))

# Add the random fencing and histogram tests
import gen_random  # noqa: E402

TESTS.update(gen_random.tests(sys.modules[__name__]))

# Add the second sensor channel tests
import gen_ch2  # noqa: E402

TESTS.update(gen_ch2.tests(sys.modules[__name__]))

# Add the trigger limit tests
import gen_limit  # noqa: E402

TESTS.update(gen_limit.tests(sys.modules[__name__]))

# Add the one-cycle reset tests
import gen_reset  # noqa: E402

TESTS.update(gen_reset.tests(sys.modules[__name__]))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the inputs of one top-level test")
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=32)
    parser.add_argument("--out", required=True)
    parser.add_argument("--error-plan", help="stored-bit flips to apply, one a line")
    args = parser.parse_args(argv)
    start = time.monotonic()
    progress(f"test {args.test} seed {args.seed} lanes {args.lanes}")
    inputs = Inputs(args)
    TESTS[args.test](inputs)
    inputs.manifest["test_code"] = sorted(TESTS).index(args.test)
    inputs.write()
    progress(f"done in {time.monotonic() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
