# Error-correction test inputs

import numpy as np

# Event flags in the manifest, key flag_<event index>
FLAG_CORRECTED = 1
FLAG_UNCORRECTABLE = 2
FLAG_MAYBE_CORRECTED = 4

# Stored word layout
NODE_DATA_BITS = 23
LEAF_DATA_BITS = 16
CHECK_BITS = 6
MEMORY_LEAF = 7


def data_bits(memory):
    return LEAF_DATA_BITS if memory == MEMORY_LEAF else NODE_DATA_BITS


def add_flag(inputs, index, flag):
    key = f"flag_{index}"
    inputs.manifest[key] = inputs.manifest.get(key, 0) | flag


def word_reads(g, ens, events, lanes):
    """Words read by every event and tree: one array per node level, then the leaf."""
    addresses, leaf = g.node_paths(ens, events, lanes)
    return list(addresses) + [leaf]


def readers(reads, memory, tree, address, indices):
    """Local event indices among the given ones that read a word."""
    return [i for i in indices if int(reads[memory][i, tree]) == address]


def plan(inputs, engines, bank, lane, memory, address, bits, first_seq, last_seq):
    """Flips of the model's error plan for a planted word, in effect over a range of sequence
    numbers."""
    for engine in engines:
        inputs.add_flip(engine, bank, lane, memory, address, bits[0],
                        bits[1] if len(bits) > 1 else None, first_seq, last_seq)


def plan_word(inputs, prefix, first_seq, last_seq, engines=None):
    """Flips of a word already put in the manifest, by prefix."""
    m = inputs.manifest
    second = m[f"{prefix}_second"]
    bits = [m[f"{prefix}_first"]] + ([second] if second >= 0 else [])
    if engines is None:
        engines = [m[f"{prefix}_engine"]]
    plan(inputs, engines, m[f"{prefix}_bank"], m[f"{prefix}_lane"], m[f"{prefix}_memory"],
                m[f"{prefix}_address"], bits, first_seq, last_seq)


def put_word(inputs, prefix, engine, bank, lane, memory, address, bits):
    inputs.manifest[f"{prefix}_engine"] = engine
    inputs.manifest[f"{prefix}_bank"] = bank
    inputs.manifest[f"{prefix}_lane"] = lane
    inputs.manifest[f"{prefix}_memory"] = memory
    inputs.manifest[f"{prefix}_address"] = address
    inputs.manifest[f"{prefix}_first"] = bits[0]
    inputs.manifest[f"{prefix}_second"] = bits[1] if len(bits) > 1 else -1


def full_depth(inputs, **options):
    options.setdefault("disabled_fraction", 0.1)
    return inputs.ensemble(depth_min=7, depth_max=7, **options)


def two_banks(g, inputs, count):
    """Full-depth models for both banks with their own recipes, and events for both."""
    ens_a = full_depth(inputs)
    ens_b = full_depth(inputs)
    image_a = inputs.add_ensemble_image(ens_a)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)
    events = g.mixed_events(inputs, count, (ens_a, ens_b))
    config_a = inputs.add_config(inputs.tuned_config(ens_a, events))
    config_b = inputs.add_config(inputs.tuned_config(ens_b, events,
                                                     class_en=g.random_enables(inputs)))
    inputs.add_variant(image_a, config_a, 0)
    inputs.add_variant(image_b, config_b, 1)
    return ens_a, ens_b, events


class Segments:
    """Segments added in play order, with their global event indices."""

    def __init__(self, g, inputs, events):
        self.g = g
        self.inputs = inputs
        self.pool = events
        self.used = 0
        self.segment = 0

    def add(self, count, state=None, gap_fraction=0.0, inner_gap_fraction=0.0):
        state = self.g.OPEN if state is None else state
        first = self.used
        part = self.pool[first:first + count]
        assert len(part) == count, "event pool too small"
        self.inputs.stream.add_events(self.segment, self.inputs.split(part), state=state,
                                      gap_fraction=gap_fraction,
                                      inner_gap_fraction=inner_gap_fraction)
        self.used += count
        self.segment += 1
        return self.segment - 1, first


# ---------------------------------------------------------------------------
# Corrected errors in every memory kind of both banks


def ecc_walk(g, inputs):
    lanes = inputs.lanes
    rng = inputs.rng
    per_case = 8
    ens_a, ens_b, events = two_banks(g, inputs, 600)
    reads = {0: word_reads(g, ens_a, events, lanes), 1: word_reads(g, ens_b, events, lanes)}
    segments = Segments(g, inputs, events)
    segment, _ = segments.add(20, gap_fraction=0.2)
    inputs.manifest["walk_warmup_segment"] = segment

    # One CE per case: every memory, data bit and check bit, bank 0 then bank 1. Every event is
    # accepted, so sequence number equals event index and even events go to engine 0.
    lane_choices = [0, lanes - 1] + list(range(lanes))
    cases = []
    for bank in (0, 1):
        if bank == 1:
            segment, _ = segments.add(10, gap_fraction=0.2)
            inputs.manifest["walk_swap_segment"] = segment
        for memory in range(8):
            for kind in (0, 1):
                segment, first = segments.add(per_case, gap_fraction=0.3)
                indices = list(range(first, first + per_case))
                engine = int(rng.integers(0, 2))
                lane = lane_choices[len(cases) % len(lane_choices)]
                slot = int(rng.integers(0, 16))
                tree = lane * 16 + slot
                mine = [i for i in indices if i % 2 == engine]
                reader = mine[int(rng.integers(0, len(mine)))]
                address = int(reads[bank][memory][reader, tree])
                width = data_bits(memory)
                if kind == 0:
                    bit = int(rng.integers(0, width))
                else:
                    bit = width + int(rng.integers(0, CHECK_BITS))
                hits = readers(reads[bank], memory, tree, address, mine)
                for i in hits:
                    add_flag(inputs, i, FLAG_CORRECTED)
                prefix = f"case_{len(cases)}"
                put_word(inputs, prefix, engine, bank, lane, memory, address, [bit])
                plan_word(inputs, prefix, first, first + per_case - 1)
                inputs.manifest[f"{prefix}_segment"] = segment
                inputs.manifest[f"{prefix}_readers"] = len(hits)
                inputs.manifest[f"{prefix}_first_reader"] = hits[0]
                cases.append(prefix)
    inputs.manifest["walk_cases"] = len(cases)

    # A CE in bank 0 while bank 1 is active is read by no event
    segment, _ = segments.add(per_case, gap_fraction=0.3)
    put_word(inputs, "walk_idle", 1, 0, lanes - 1, 0, 4, [5])
    inputs.manifest["walk_idle_segment"] = segment

    # UEs of two data bits, planted in both engines: node level 3, then the leaf. The data is
    # used as stored, which the model's error plan decides.
    for name, memory, bits in (("walk_ue_node", 3, [15, 13]), ("walk_ue_leaf", MEMORY_LEAF,
                                                                [14, 15])):
        segment, first = segments.add(per_case, gap_fraction=0.3)
        indices = list(range(first, first + per_case))
        lane = lanes - 1 if memory == 3 else 0
        slot = int(rng.integers(0, 16))
        tree = lane * 16 + slot
        reader = indices[int(rng.integers(0, per_case))]
        address = int(reads[1][memory][reader, tree])
        hits = readers(reads[1], memory, tree, address, indices)
        for i in hits:
            add_flag(inputs, i, FLAG_UNCORRECTABLE)
        put_word(inputs, name, 0, 1, lane, memory, address, bits)
        plan_word(inputs, name, first, first + per_case - 1, engines=[0, 1])
        inputs.manifest[f"{name}_segment"] = segment
        inputs.manifest[f"{name}_readers"] = len(hits)
        inputs.manifest[f"{name}_first_reader"] = hits[0]
    segment, _ = segments.add(30, gap_fraction=0.2)
    inputs.manifest["walk_tail_segment"] = segment
    g.progress(f"ecc_walk: {len(cases)} CE cases and 2 UE cases in {segments.used} events")


# ---------------------------------------------------------------------------
# Injection requests that are refused, held, ignored, cancelled or aborted


def ecc_inject_limits(g, inputs):
    sizes = {"open": 20, "cancel": 800, "after_cancel": 40, "pending": 500, "after_pending": 30,
             "swap": 400, "after_swap": 30, "abort": 400, "after_abort": 40, "reset": 300,
             "after_reset": 40}
    _, _, events = two_banks(g, inputs, sum(sizes.values()))
    segments = Segments(g, inputs, events)
    full_rate = ("cancel", "pending", "swap", "abort", "reset")
    live = ("abort", "after_abort", "reset", "after_reset")
    for name, count in sizes.items():
        state = g.LIVE if name in live else g.OPEN
        gaps = 0.0 if name in full_rate else 0.3
        segment, first = segments.add(count, state=state, gap_fraction=gaps)
        inputs.manifest[f"limit_{name}_segment"] = segment
        inputs.manifest[f"limit_{name}_first"] = first

    # The held injection writes a level-0 word of engine 1 after its traffic, read by every
    # later odd event; the swap race plants a level-0 word of bank 1 in engine 0
    first = inputs.manifest["limit_after_pending_first"]
    for i in range(first, first + sizes["after_pending"]):
        if i % 2 == 1:
            add_flag(inputs, i, FLAG_CORRECTED)
    swap_event = inputs.manifest["limit_swap_first"] + 100
    inputs.manifest["limit_swap_event"] = swap_event
    for i in range(swap_event, inputs.manifest["limit_swap_first"] + sizes["swap"]):
        if i % 2 == 0:
            add_flag(inputs, i, FLAG_MAYBE_CORRECTED)
    first = inputs.manifest["limit_after_swap_first"]
    for i in range(first, first + sizes["after_swap"]):
        if i % 2 == 0:
            add_flag(inputs, i, FLAG_CORRECTED)
    inputs.manifest["limit_pending_engine"] = 1
    inputs.manifest["limit_swap_engine"] = 0
    lanes = inputs.lanes
    put_word(inputs, "limit_held", 1, 0, 0, 0, 3, [9])
    put_word(inputs, "limit_race", 0, 1, lanes - 1, 0, 7, [25])
    first = inputs.manifest["limit_after_pending_first"]
    plan_word(inputs, "limit_held", first, first + sizes["after_pending"] - 1)
    first = inputs.manifest["limit_after_swap_first"]
    plan_word(inputs, "limit_race", first, first + sizes["after_swap"] - 1)


# ---------------------------------------------------------------------------
# UE bookkeeping of the walk


def private_word(reads, memory, tree, target, indices):
    """Address of the word read by the target event and by no other of the given events."""
    address = int(reads[memory][target, tree])
    if readers(reads, memory, tree, address, indices) == [target]:
        return address
    return None


def find_private(reads, target, indices, wanted):
    """First slot whose words in every (lane, memory) of wanted are private to the target."""
    for slot in range(16):
        found = []
        for lane, memory in wanted:
            address = private_word(reads, memory, lane * 16 + slot, target, indices)
            if address is None:
                break
            found.append(address)
        if len(found) == len(wanted):
            return slot, found
    return None


def ecc_ue_bookkeeping(g, inputs):
    lanes = inputs.lanes
    if lanes < 2:
        raise SystemExit("gen: ecc_ue_bookkeeping needs two lanes or more")
    ens_a, ens_b, events = two_banks(g, inputs, 400)
    reads = {0: word_reads(g, ens_a, events, lanes), 1: word_reads(g, ens_b, events, lanes)}
    segments = Segments(g, inputs, events)

    # Swap to bank 1, then a UE read by the last bank 1 event right before a swap back
    segment, _ = segments.add(10, gap_fraction=0.2)
    inputs.manifest["ue_swap_segment"] = segment
    segment, first = segments.add(12)
    inputs.manifest["ue_last_segment"] = segment
    last = first + 11
    indices = list(range(first, first + 12))
    found = find_private(reads[1], last, indices, [(1, MEMORY_LEAF)])
    if found is None:
        raise SystemExit("gen: no private leaf word for the last bank 1 event")
    put_word(inputs, "ue_last", 0, 1, 1, MEMORY_LEAF, found[1][0], [16, 17])
    inputs.manifest["ue_last_event"] = last
    add_flag(inputs, last, FLAG_UNCORRECTABLE)
    plan_word(inputs, "ue_last", first, first + 11, engines=[0, 1])
    segment, first = segments.add(12)
    inputs.manifest["ue_back_segment"] = segment
    segment, _ = segments.add(20, gap_fraction=0.2)
    inputs.manifest["ue_quiet_segment"] = segment

    # Single events of bank 0 with chosen errors in one slot or two
    def single_case(name, wanted, flags):
        segment, first = segments.add(6, gap_fraction=0.3)
        indices = list(range(first, first + 6))
        for target in indices[1:5]:
            found = find_private(reads[0], target, indices, [w[:2] for w in wanted])
            if found is not None:
                break
        if found is None:
            raise SystemExit(f"gen: no private words for {name}")
        slot, addresses = found
        for k, ((lane, memory, bits), address) in enumerate(zip(wanted, addresses)):
            put_word(inputs, f"{name}_{k}", target % 2, 0, lane, memory, address, bits)
            plan_word(inputs, f"{name}_{k}", first, first + 5)
        inputs.manifest[f"{name}_words"] = len(wanted)
        inputs.manifest[f"{name}_segment"] = segment
        inputs.manifest[f"{name}_event"] = target
        inputs.manifest[f"{name}_slot"] = slot
        add_flag(inputs, target, flags)

    # Two lanes of one slot with UEs: the lower lane reports, though its UE is deeper
    single_case("ue_lanes", [(0, 5, [23, 24]), (1, 3, [27, 28])], FLAG_UNCORRECTABLE)

    # A CE and a UE in one lane and slot: the lane reports its UE
    single_case("ue_hides_ce", [(0, 2, [6]), (0, MEMORY_LEAF, [18, 20])],
                FLAG_UNCORRECTABLE | FLAG_CORRECTED)

    # UEs in two slots of one event: two reports, one decision
    segment, first = segments.add(6, gap_fraction=0.3)
    indices = list(range(first, first + 6))
    target = indices[2]
    words = []
    for lane, memory in ((1, 6), (0, 4)):
        for slot in range(16):
            if any(slot == word[0] for word in words):
                continue
            address = private_word(reads[0], memory, lane * 16 + slot, target, indices)
            if address is not None:
                words.append((slot, lane, memory, address))
                break
    if len(words) != 2:
        raise SystemExit("gen: no two private slots for ue_slots")
    for k, (slot, lane, memory, address) in enumerate(words):
        put_word(inputs, f"ue_slots_{k}", target % 2, 0, lane, memory, address, [25, 26])
        plan_word(inputs, f"ue_slots_{k}", first, first + 5)
    inputs.manifest["ue_slots_words"] = 2
    inputs.manifest["ue_slots_segment"] = segment
    inputs.manifest["ue_slots_event"] = target
    add_flag(inputs, target, FLAG_UNCORRECTABLE)

    # Level-0 words of slot 2 with a CE in lane 0 and a UE in lane 1, in both engines, read by
    # every event while the sink is stalled
    segment, first = segments.add(60)
    inputs.manifest["ue_drop_segment"] = segment
    for i in range(first, first + 60):
        add_flag(inputs, i, FLAG_CORRECTED | FLAG_UNCORRECTABLE)
    put_word(inputs, "ue_drop_ce", 0, 0, 0, 0, 2, [11])
    put_word(inputs, "ue_drop_ue", 0, 0, 1, 0, 2, [24, 25])
    for name in ("ue_drop_ce", "ue_drop_ue"):
        plan_word(inputs, name, first, first + 59, engines=[0, 1])
    inputs.manifest["fifo_records"] = 42

    # A UE found by a running scrub before the walk reads it
    segment, first = segments.add(20, gap_fraction=0.2)
    indices = list(range(first, first + 20))
    target = indices[3]
    tree = 1 * 16 + 7
    address = int(reads[0][4][target, tree])
    hits = readers(reads[0], 4, tree, address, indices)
    for i in hits:
        add_flag(inputs, i, FLAG_UNCORRECTABLE)
    put_word(inputs, "ue_scrub", 0, 0, 1, 4, address, [23, 28])
    plan_word(inputs, "ue_scrub", first, first + 19, engines=[0, 1])
    inputs.manifest["ue_scrub_segment"] = segment
    inputs.manifest["ue_scrub_first_reader"] = hits[0]
    inputs.manifest["ue_scrub_readers"] = len(hits)
    segment, _ = segments.add(30, gap_fraction=0.2)
    inputs.manifest["ue_tail_segment"] = segment


# ---------------------------------------------------------------------------
# Log and counter races, and both engines reporting in one cycle


def meeting_pair(g, inputs, ens, events, first, level=6, whole=False):
    """An even event reading a private word of the last lane at slot s + 8 in engine 0, and the
    next event a private word of lane 0 at slot s in engine 1, reported in the same cycle.
    With whole set, the words are private among all events of their engine in the run."""
    lanes = inputs.lanes
    addresses, _ = g.node_paths(ens, events, lanes)
    slots = 16
    half = slots // 2
    count = len(events)
    for target in range(20, count - 20, 2):
        for tree0 in range((lanes - 1) * slots + half, lanes * slots):
            tree1 = tree0 - (lanes - 1) * slots - half
            private = True
            for event, tree in ((target, tree0), (target + 1, tree1)):
                mine = addresses[level][event, tree]
                if whole:
                    others = range(event % 2, count, 2)
                else:
                    others = range(event - 12, event + 13)
                for other in others:
                    if other != event and addresses[level][other, tree] == mine:
                        private = False
            if private:
                return first + target, [(tree0 // slots, int(addresses[level][target, tree0])),
                                        (tree1 // slots, int(addresses[level][target + 1, tree1]))]
    raise SystemExit("gen: no pair of private reads found")


def ecc_log_races(g, inputs):
    lanes = inputs.lanes
    offsets = 7
    ens = full_depth(inputs, disabled_fraction=0.0)
    image = inputs.add_ensemble_image(ens)
    events = inputs.events(400, ens, threshold_hit_fraction=0.0)
    config = inputs.add_config(inputs.tuned_config(ens, events))
    inputs.add_variant(image, config)
    reads = word_reads(g, ens, events, lanes)
    stream = inputs.stream
    split = inputs.split(events)

    # Primer reads two level-6 words of lane 0, the race event a leaf word of the last lane
    primer, race = 0, 1
    last = lanes - 1
    primer_words = []
    for slot in range(16):
        address = int(reads[6][primer, slot])
        if int(reads[6][race, slot]) != address:
            primer_words.append(address)
        if len(primer_words) == 2:
            break
    race_address = None
    for slot in range(16):
        tree = last * 16 + slot
        if int(reads[MEMORY_LEAF][primer, tree]) != int(reads[MEMORY_LEAF][race, tree]):
            race_address = int(reads[MEMORY_LEAF][race, tree])
            break
    if len(primer_words) != 2 or race_address is None:
        raise SystemExit("gen: primer and race events share their words")
    for k, address in enumerate(primer_words):
        put_word(inputs, f"race_primer_{k}", 0, 0, 0, 6, address, [int(9 + k)])
    put_word(inputs, "race_word", 0, 0, last, MEMORY_LEAF, race_address, [17])

    # Calibration, a primer and a race event per log offset, a race event per cause offset
    index = 0
    segment = 0

    def add(event, flag=FLAG_CORRECTED):
        nonlocal index, segment
        stream.add_events(segment, [split[event]], state=g.LIVE)
        add_flag(inputs, index, flag)
        index += 1
        segment += 1

    add(race)
    for _ in range(offsets):
        add(primer)
        add(race)
    for _ in range(offsets):
        add(race)
    for name in ("race_primer_0", "race_primer_1", "race_word"):
        plan_word(inputs, name, 0, index - 1, engines=[0, 1])
    inputs.manifest["race_offsets"] = offsets
    inputs.manifest["race_first_offset"] = -3

    # Both engines in one cycle, in a run at full rate
    run = events[10:90]
    target, pair = meeting_pair(g, inputs, ens, run, index, whole=True)
    stream.add_events(segment, inputs.split(run), state=g.LIVE)
    inputs.manifest["race_pair_segment"] = segment
    inputs.manifest["race_pair_event"] = target
    for engine, (lane, address) in enumerate(pair):
        put_word(inputs, f"race_pair_{engine}", engine, 0, lane, 6, address, [engine + 2])
        plan_word(inputs, f"race_pair_{engine}", index, index + len(run) - 1)
    add_flag(inputs, target, FLAG_CORRECTED)
    add_flag(inputs, target + 1, FLAG_CORRECTED)
    index += len(run)
    segment += 1

    # Single events for the counters, each with a CE and a UE in level 0
    inputs.manifest["race_count_segment"] = segment
    count_events = 48
    for k in range(count_events):
        add(90 + k, FLAG_CORRECTED | FLAG_UNCORRECTABLE)
    inputs.manifest["race_count_events"] = count_events
    put_word(inputs, "race_count_ce", 0, 0, 0, 0, 6, [20])
    put_word(inputs, "race_count_ue", 0, 0, last, 0, 9, [23, 24])
    for name in ("race_count_ce", "race_count_ue"):
        plan_word(inputs, name, index - count_events, index - 1, engines=[0, 1])
    stream.add_events(segment, split[200:260], gap_fraction=0.2, state=g.LIVE)
    inputs.manifest["race_tail_segment"] = segment


# ---------------------------------------------------------------------------
# A background load under full-rate traffic with a CE injected into the active bank


def load_bank_hold(g, inputs):
    sizes = {"before": 450, "during": 900, "after": 60}
    _, _, events = two_banks(g, inputs, sum(sizes.values()))
    segments = Segments(g, inputs, events)
    for name, count in sizes.items():
        gaps = 0.3 if name == "after" else 0.0
        segment, first = segments.add(count, gap_fraction=gaps)
        inputs.manifest[f"hold_{name}_segment"] = segment
        inputs.manifest[f"hold_{name}_first"] = first

    # Level-0 words are read by every event of their engine and sit at sweep positions 0 to 15
    rng = inputs.rng
    engine = int(rng.integers(0, 2))
    lane = int(rng.integers(0, inputs.lanes))
    address = int(rng.integers(0, 16))
    bit = int(rng.integers(0, NODE_DATA_BITS))
    put_word(inputs, "hold_word", engine, 0, lane, 0, address, [bit])
    first = inputs.manifest["hold_during_first"]
    last = first + sizes["during"] - 1
    plan_word(inputs, "hold_word", first, last)
    readers = 0
    for i in range(first, last + 1):
        if i % 2 == engine:
            add_flag(inputs, i, FLAG_CORRECTED)
            readers += 1
    inputs.manifest["hold_word_readers"] = readers
    inputs.manifest["hold_word_first_reader"] = first + (engine - first) % 2
    inputs.manifest["hold_load_event"] = 40
    inputs.manifest["hold_inject_event"] = 120
    g.progress(f"load_bank_hold: CE in bit {bit} of engine {engine} lane {lane} level-0 word "
               f"{address}, read by {readers} events")


# ---------------------------------------------------------------------------
# Single-bit cases added to the tests that plant errors through the RAM backdoor


def private_pair(g, inputs, ens, events, first):
    """Level-6 word and leaf word, each read by one event alone among its neighbours."""
    addresses, leaf = g.node_paths(ens, events, inputs.lanes)
    found = {}
    for name, words, level, low in (("node", addresses, 6, 20), ("leaf", [leaf], 0, 60)):
        for target in range(low, low + 40):
            pick = g.pick_private_read(words, target, 12, level)
            if pick is not None:
                tree, address = pick
                found[name] = (first + target, tree // 16, address)
                break
        if name not in found:
            raise SystemExit(f"gen: no private {name} read for the single-bit case")
    return found


def single_bit_segment(g, inputs, ens, prefix, segment, bank=0):
    count = 110
    first = len(inputs.stream.units)
    events = inputs.events(count, ens, threshold_hit_fraction=0.0)
    inputs.stream.add_events(segment, inputs.split(events))
    found = private_pair(g, inputs, ens, events, first)
    for name, (event, lane, address) in found.items():
        inputs.manifest[f"{prefix}_{name}_event"] = event
        inputs.manifest[f"{prefix}_{name}_lane"] = lane
        inputs.manifest[f"{prefix}_{name}_address"] = address
    inputs.manifest[f"{prefix}_segment"] = segment
    inputs.manifest[f"{prefix}_bank"] = bank


def with_parity(g):
    def run(inputs):
        g.test_parity(inputs)
        single_bit_segment(g, inputs, inputs.images[0]["ens"], "ce", 1)
    return run


def with_swap_parity(g):
    def run(inputs):
        g.test_swap_parity(inputs)
        single_bit_segment(g, inputs, inputs.images[1]["ens"], "ce", 2, bank=1)
    return run


def with_perr_both(g):
    def run(inputs):
        g.test_perr_both(inputs)
        ens = inputs.images[0]["ens"]
        first = len(inputs.stream.units)
        events = inputs.events(80, ens, threshold_hit_fraction=0.0)
        inputs.stream.add_events(1, inputs.split(events))
        target, pair = meeting_pair(g, inputs, ens, events, first)
        inputs.manifest["ce_both_event"] = target
        for engine, (lane, address) in enumerate(pair):
            inputs.manifest[f"ce_both_{engine}_lane"] = lane
            inputs.manifest[f"ce_both_{engine}_address"] = address
    return run


def with_perr_clear(g):
    def run(inputs):
        g.test_perr_clear(inputs)
        race = inputs.stream.events[0]

        # The race event read again, its race word with one bit flipped
        offsets = inputs.manifest["clear_offsets"]
        segment = 2 + 2 * offsets
        inputs.stream.add_events(segment, [race], state=g.LIVE)
        inputs.manifest["clear_single_segment"] = segment
    return run


def tests(g):
    """Tests to add to the generator's table, given the generator module."""
    return {
        "ecc_walk": lambda inputs: ecc_walk(g, inputs),
        "ecc_walk_5": lambda inputs: ecc_walk(g, inputs),
        "ecc_inject_limits": lambda inputs: ecc_inject_limits(g, inputs),
        "ecc_ue_bookkeeping": lambda inputs: ecc_ue_bookkeeping(g, inputs),
        "ecc_log_races": lambda inputs: ecc_log_races(g, inputs),
        "load_bank_hold": lambda inputs: load_bank_hold(g, inputs),
        "parity": with_parity(g),
        "parity_5": with_parity(g),
        "swap_parity": with_swap_parity(g),
        "perr_both": with_perr_both(g),
        "perr_both_5": with_perr_both(g),
        "perr_clear_race": with_perr_clear(g),
    }
