#!/usr/bin/env python3
# Random fencing and histogram test inputs

import collections
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import gen_fence as fence  # noqa: E402
import gen_hist  # noqa: E402
import oph_hist as hist  # noqa: E402
import oph_model as model  # noqa: E402

# Script steps beyond those of gen_fence.py, as oph_tb_random.svh reads them
STEP_MIX = 20
STEP_HIST_WRITE = 21
STEP_HIST_CHECK = 22

# Register offsets of the register map that the segments write
CTRL = 0x010
FENCE_CTRL = 0x7C0
LOAD_CTRL = 0x028
LOAD_SHADOW = 0x2

# Planned writes share one write channel: one that may be held leaves room for its hold
WRITE_SPACING = fence.MIN_WRITE_SPACING
HELD_SPACING = hist.CTRL_HOLD_CYCLES + WRITE_SPACING + 2

# Planned FENCE_STATUS reads share one read channel
READ_SPACING = 10

# Interrupt check of a segment whose background load raises o_irq instead of the fence causes
IRQ_UNCHECKED = -2

# Histogram changes a segment can ask for
HIST_KINDS = ("mode", "banks", "base", "shift", "disable", "enable", "clear")


class MixScript(fence.Script):
    """A fencing script whose segments also carry histogram writes and background loads, and
    whose histograms the model follows from every write and trigger."""

    def __init__(self, g, inputs, banks, events):
        super().__init__(g, inputs, banks, events)
        self.hist_regs = hist.Registers()
        self.hist_actions = []
        self.hist_checks = 0
        self.held_dropped = 0
        self.held_placed = 0
        self.bg_loads = 0
        self.stats = collections.Counter()

    def note_causes(self, result):
        super().note_causes(result)
        for request in result["requests"]:
            self.stats[f"{request['source']} {request['result']}"] += 1
        for arm in result["arms"]:
            self.stats[f"arm {arm['result']}"] += 1

    # Histogram registers between segments
    def hist_write(self, offset, data):
        cycle = self.at()
        clear = self.hist_regs.write(offset, data)
        self.hist_actions.append((cycle, 0, "write", (offset, data)))
        self.step(STEP_HIST_WRITE, address=offset, data=data, clear=int(clear))

    def hist_program(self, settings, clear=True):
        for r in range(hist.NUM_REGIONS):
            self.hist_write(hist.HIST_BASE + 4 * r, settings.base[r] & hist.BASE_MASK)
            self.hist_write(hist.HIST_SHIFT + 4 * r, settings.shift[r])
        self.hist_write(hist.HIST_CTRL, settings.ctrl_value(clear=clear))

    def hist_check(self):
        cycle = self.at()
        name = f"mix_{self.hist_checks}"
        self.hist_checks += 1
        self.hist_actions.append((cycle, 2, "check", name))
        self.step(STEP_HIST_CHECK, check=self.hist_checks - 1, ctrl=self.hist_regs.ctrl)

    def hist_data(self, kind, rng):
        """Register and value of one histogram change from the registers as they stand."""
        regs = self.hist_regs
        ctrl = regs.ctrl
        r = int(rng.integers(0, hist.NUM_REGIONS))
        if kind == "mode":
            return hist.HIST_CTRL, ctrl ^ hist.CTRL_MODE
        if kind == "banks":
            banks = int(rng.integers(0, 4))
            return hist.HIST_CTRL, (ctrl & ~hist.CTRL_BANKS) | banks << hist.CTRL_BANKS_SHIFT
        if kind == "base":
            moved = regs.base[r] + int(rng.integers(-2000, 2000))
            return hist.HIST_BASE + 4 * r, moved & hist.BASE_MASK
        if kind == "shift":
            shift = max(0, min(31, regs.shift[r] + int(rng.integers(-2, 3))))
            return hist.HIST_SHIFT + 4 * r, shift
        if kind == "disable":
            return hist.HIST_CTRL, ctrl & ~hist.CTRL_ENABLE
        if kind == "enable":
            return hist.HIST_CTRL, ctrl | hist.CTRL_ENABLE
        return hist.HIST_CTRL, ctrl | hist.CTRL_ENABLE | hist.CTRL_CLEAR

    # Traffic with planned writes of any register
    def play_mix(self, units, writes=(), hist_kinds=(), reads=(), load_at=None, holds=()):
        """One segment: units from a planned first beat, FENCE_CTRL and CTRL writes and
        FENCE_STATUS reads at planned cycles, a background load started at a planned cycle
        when load_at is given, and histogram changes placed where every BVALID they may have
        bins the same events.
        """
        if self.state.refused or self.state.auto_fenced or self.causes:
            self.check()
        rng = self.inputs.rng
        base = self.at(0) + fence.STEP_GAP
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
        span = cycle
        slots = self.ue_table(first_unit, len(units))

        def ue_slots(first_beat, engine, bank):
            return slots.get((engine, bank), {}).get(owner[first_beat] - first_unit, [])

        # Fence writes and the load start, with the model's ingest over them
        ops = [model.op_fence(base + at, value & 3, value & fence.AUTO) for at, value in writes]
        planned = [(at, FENCE_CTRL, value, 0) for at, value in writes]
        ops += [model.op_hold(base + at, value) for at, value in holds]
        planned += [(at, CTRL, value, 0) for at, value in holds]
        bank = None
        if load_at is not None:
            if self.state.load is not None or self.state.armed:
                raise SystemExit("gen: background load planned while a load runs or a swap is "
                                 "armed")
            bank = 1 - self.state.active_bank
            planned.append((load_at, LOAD_CTRL, LOAD_SHADOW, 0))
            ops.append(model.op_load_start(base + load_at, True))

            # The load's end changes nothing that this segment's events or requests see, so
            # the model ends it after them
            last = max([c for c, _ in beats] + [base + at for at, _, _, _ in planned])
            ops.append(model.op_load_end(max(last, base + load_at) + 2))
        result = model.ingest(beats, ops, self.state, ue_slots=ue_slots)
        self.note_causes(result)
        for event in result["events"]:
            self.record(owner[event["first_beat"]], event)
        if load_at is not None:
            ends = [entry for entry in result["loads"] if entry["kind"] == "end"]
            if not ends or ends[0]["result"] != model.LOAD_OK:
                raise SystemExit("gen: the background load of a segment did not succeed")
            self.close_windows(lambda w: w["bank"] == bank)
            self.bg_loads += 1

        # Histogram changes in order, each where the write channel is free and, when it may be
        # held, where no trigger falls in the cycles its BVALID may take
        triggers = [e["trigger"] for e in result["events"] if e["trigger"] is not None]
        taken = sorted(planned)
        previous = 0
        for kind in hist_kinds:
            offset, data = self.hist_data(kind, rng)
            held = self.hist_regs.ctrl_held(offset, data)
            enabled = bool(self.hist_regs.ctrl & hist.CTRL_ENABLE)
            start = max(previous, int(rng.integers(0, span + 1)))
            found = None
            for at in range(start, span + 60):
                if held and not hist.held_write_settled(base + at, triggers, data, enabled):
                    continue
                if all(write_apart(at, held, other, other_held)
                       for other, _, _, other_held in taken):
                    found = at
                    break
            if found is None:
                self.held_dropped += int(held)
                continue
            self.held_placed += int(held)
            self.hist_regs.write(offset, data)
            self.hist_actions.append((base + found, 0, "write", (offset, data)))
            taken = sorted(taken + [(found, offset, data, int(held))])
            previous = found + 1

        # Script step: every write in the order of its planned BVALID
        irq = [r["cycle"] + 3 - base for r in result["requests"]
               if r["result"] == "refused" or (r["result"] == "granted" and r["source"] == "auto")]
        if load_at is not None:
            irq_at = IRQ_UNCHECKED
        else:
            irq_at = irq[0] if irq else -1
        expected_reads = [(at,) + fence.fence_status_expect(self, result, base + at)
                          for at in reads]
        args = {"segment": segment, "writes": len(taken), "reads": len(expected_reads),
                "fenced_after": self.state.fenced, "irq_at": irq_at,
                "load_image": -1 if bank is None else self.images[bank],
                "load_bank": -1 if bank is None else bank}
        for j, (at, offset, data, held) in enumerate(taken):
            args[f"write_{j}_at"] = at
            args[f"write_{j}_address"] = offset
            args[f"write_{j}_value"] = data
            args[f"write_{j}_held"] = held
        for j, (at, mask, value) in enumerate(expected_reads):
            args[f"read_{j}_at"] = at
            args[f"read_{j}_mask"] = mask
            args[f"read_{j}_value"] = value
        self.step(STEP_MIX, **args)
        self.segment += 1
        last = max([c for c, _ in beats] + [base + at for at, _, _, _ in taken])
        self.now = last + fence.STEP_GAP
        return result

    # Output
    def finish(self):
        super().finish()
        inputs = self.inputs
        plan = inputs.event_plan
        if self.epoch != 0:
            raise SystemExit("gen: the random script runs without a reset")

        # Decisions of every unit in its engine and bank, as the expected files give them
        events = inputs.stream.event_array()
        recipes = [(inputs.images[image]["ens"], inputs.configs[config])
                   for image, config in zip(plan["images"], plan["configs"])]
        seqs = np.asarray(plan["seqs"], dtype=np.int64)
        decisions, _ = model.expect_with_errors(
            recipes, events, plan["epoch_flips"][0], num_lanes=inputs.lanes, seqs=seqs,
            engines=np.asarray(plan["engines"], dtype=np.int64),
            banks=np.asarray(plan["banks"], dtype=np.int64))
        configs = [inputs.configs[config] for config in plan["configs"]]
        evs = hist.events_from_decisions(decisions, hist.class_enables(decisions, configs))

        # Histograms over writes and triggers in cycle order, a write before a trigger of its
        # cycle, with a snapshot at every check
        actions = list(self.hist_actions)
        for index, info in enumerate(self.unit_info):
            event = info["event"]
            if event is not None and event["outcome"] == model.OUTCOME_ACCEPTED:
                actions.append((event["trigger"], 1, "event", index))
        actions.sort(key=lambda a: (a[0], a[1]))
        timeline = hist.Timeline(reset_cycle=-hist.CLEAR_CYCLES)
        outcomes = {hist.BINNED: 0, hist.SKIPPED: 0, hist.SATURATING: 0}
        for cycle, _, kind, payload in actions:
            if kind == "write":
                timeline.write(cycle, *payload)
            elif kind == "event":
                outcomes[timeline.event(cycle, evs[payload])] += 1
            else:
                if timeline.clearing(cycle):
                    raise SystemExit(f"gen: histogram check {payload} during a clear")
                path = gen_hist.out_path(inputs, f"hist_{payload}.txt")
                hist.write_pages(path, timeline.hist)
                self.g.progress(f"histogram check {payload}: {hist.summary(timeline.hist)}")
        m = inputs.manifest
        m["mix_binned"] = outcomes[hist.BINNED]
        m["mix_held_writes"] = self.held_placed
        m["mix_bg_loads"] = self.bg_loads
        self.g.progress("requests and arms: " + ", ".join(
            f"{key} {value}" for key, value in sorted(self.stats.items())))
        for key, value in self.stats.items():
            m["mix_" + key.replace(" ", "_")] = value
        self.g.progress(f"random script: {outcomes[hist.BINNED]} events binned, "
                        f"{outcomes[hist.SKIPPED]} skipped, {self.held_placed} held histogram "
                        f"writes placed and {self.held_dropped} dropped, {self.bg_loads} "
                        f"background loads under traffic")


def write_apart(at, held, other, other_held):
    """Two planned writes far enough apart for the earlier one's BVALID and hold."""
    if at == other:
        return False
    if at > other:
        return at - other >= (HELD_SPACING if other_held else WRITE_SPACING)
    return other - at >= (HELD_SPACING if held else WRITE_SPACING)


# ---------------------------------------------------------------------------
# Models and traffic


def mix_models(g, inputs, count, full_depth=False, same_image=False):
    options = {"depth_min": 7, "depth_max": 7, "disabled_fraction": 0.0} if full_depth \
        else {"depth_min": 6}
    ens_a = inputs.ensemble(**options)
    image_a = inputs.add_ensemble_image(ens_a)
    if same_image:
        events = inputs.events(count, ens_a)
        config = inputs.add_config(inputs.tuned_config(ens_a, events[:4000]))
        return MixScript(g, inputs, [(image_a, config), (image_a, config)], events)
    ens_b = inputs.ensemble(**options)
    image_b = inputs.add_ensemble_image(ens_b, junk=True)
    events = g.mixed_events(inputs, count, (ens_a, ens_b))

    # Bank 1's recipe can leave a region with no class enabled, which is never binned
    enables = g.random_enables(inputs)
    if inputs.rng.random() < 0.5:
        enables[model.NUM_REGIONS - 1] = 0
    config_a = inputs.add_config(inputs.tuned_config(ens_a, events[:4000]))
    config_b = inputs.add_config(inputs.tuned_config(ens_b, events[:4000], class_en=enables))
    return MixScript(g, inputs, [(image_a, config_a), (image_b, config_b)], events)


def random_units(script, rng, count):
    """Events at one of several source rates, with pauses, framing errors and overruns."""
    pattern = str(rng.choice(["full", "half", "mixed", "pauses", "bursts"]))
    units = []
    for event in script.take(count):
        roll = rng.random()
        if pattern == "full":
            gap = 0 if roll < 0.9 else int(rng.integers(1, 4))
        elif pattern == "half":
            gap = 8 if roll < 0.7 else int(rng.choice([0, 2, 7, 9, 20]))
        else:
            gap = int(rng.choice([0, 0, 0, 1, 3, 5, 8, 8, 12]))

        # A long pause leaves room for held histogram writes
        if rng.random() < 0.03:
            gap = int(rng.integers(30, 160))
        if pattern == "pauses" and roll < 0.4:
            units.append(fence.paused(event, int(rng.integers(0, 7)), int(rng.integers(1, 14)),
                                      gap))
        elif pattern == "bursts" and roll < 0.25:
            units.append(fence.framed(event, int(rng.integers(1, 8)), gap))
        elif pattern == "bursts" and roll < 0.3:
            units.append(fence.framed(event, int(rng.integers(9, 13)), gap))
        elif pattern == "mixed" and roll < 0.05:
            units.append(fence.framed(event, int(rng.integers(1, 12)), gap))
        elif pattern == "mixed" and roll < 0.2:
            units.append(fence.paused(event, int(rng.integers(0, 7)), int(rng.integers(1, 10)),
                                      gap))
        else:
            units.append(fence.whole(event, gap))
    return pattern, units


def unit_span(units):
    return sum(len(u.gaps) + sum(u.gaps) for u in units)


def random_writes(script, rng, span, count):
    """FENCE_CTRL writes at random cycles of a segment: fences, unfences, refused values,
    and AUTO set or cleared with them."""
    writes = []
    at = int(rng.integers(10, 60))
    for _ in range(count):
        if at >= span:
            break
        value = int(rng.choice([0, 0, 1, 2, 1, 2, 3]))
        if rng.random() < 0.7:
            value |= fence.AUTO
        writes.append((at, value))
        at += int(rng.integers(WRITE_SPACING, max(WRITE_SPACING + 1, span // max(1, count))))
    return writes


def hold_window(rng, span, writes):
    """CTRL.HOLD set and cleared again inside a segment, clear of the FENCE_CTRL writes."""
    for _ in range(20):
        start = int(rng.integers(10, max(11, span)))
        end = start + int(rng.integers(WRITE_SPACING, 200))
        if all(abs(start - at) >= WRITE_SPACING and abs(end - at) >= WRITE_SPACING
               for at, _ in writes):
            return [(start, 1), (end, 0)]
    return []


def word_read_by(script, units, rng, engine, bank):
    """A word of one engine's copy of a bank that an event of the units reads, clear of the
    engine marker and of every planted word."""
    events = np.concatenate([u.event for u in units[:200]])
    reads = model.read_addresses(script.recipes[bank][0], events, script.lanes)
    planted = {(w["engine"], w["bank"], w["lane"], w["memory"], w["address"])
               for w in script.open_words()}
    for _ in range(50):
        k = int(rng.integers(0, len(events)))
        lane = int(rng.integers(0, script.lanes))
        slot = int(rng.integers(0, model.NUM_SLOTS))
        memory = int(rng.choice([3, 4, 5, 6, model.MEMORY_LEAF]))
        address = int(reads[k, lane, slot, memory])
        if lane == fence.MARK_LANE and slot == 0:
            continue
        if (engine, bank, lane, memory, address) in planted:
            continue
        return lane, memory, address
    return None


def repair(script, rng):
    """Loads that make every valid bank good in both engines again, some with a readback
    fault in a fenced engine that keeps it out."""
    state = script.state
    if state.armed:
        return
    for bank in (state.active_bank, 1 - state.active_bank):
        bad = (not state.bank_valid[bank] or any(not state.copy_valid[e][bank]
                                                 or state.bank_ue[e][bank] for e in range(2)))
        if not bad:
            continue
        fault = 0
        if state.fenced and rng.random() < 0.3:
            fault = state.fenced
        kind = int(rng.choice([model.LOAD_ECC, model.LOAD_READBACK]))

        # A fence or unfence during the load: the engines in service at its end decide it
        during = None
        if rng.random() < 0.25:
            during = int(rng.choice([0, 1, 2, 3])) | (state.auto << 8)
        script.load(script.images[bank], background=bank != state.active_bank, fault=fault,
                    fault_kind=kind, during=during)
        script.marker(bank)


def region_scores(script, count=600):
    """Winning scores and every class's scores of each region, over both banks."""
    pool = script.pool[:count]
    winners = [[] for _ in range(hist.NUM_REGIONS)]
    every = [[] for _ in range(hist.NUM_REGIONS)]
    for ens, config in script.recipes:
        decisions = model.expect(ens, pool, config, script.lanes)
        for r in range(hist.NUM_REGIONS):
            rows = decisions["region"] == r
            winners[r].extend(int(s) for s in decisions["score"][rows])
            every[r].extend(int(s) for s in decisions["scores"][rows].reshape(-1))
    return winners, every


def random_settings(scores, rng):
    winners, every = scores
    mode = int(rng.integers(0, 2))
    banks = int(rng.choice([1, 2, 3, 3]))
    settings = gen_hist.spread_settings(every if mode else winners, mode, banks, rng)

    # Now and then a region at the widest shift or at single codes
    if rng.random() < 0.3:
        r = int(rng.integers(0, hist.NUM_REGIONS))
        shift = list(settings.shift)
        shift[r] = int(rng.choice([0, 24, 27]))
        settings = hist.Settings(enable=True, mode=mode, banks=banks, base=settings.base,
                                 shift=tuple(shift))
    return settings


# ---------------------------------------------------------------------------
# fence_random: fences, automatic fences, refused requests, loads, swaps and histograms


def fence_random(g, inputs, rounds=14):
    rng = inputs.rng
    script = mix_models(g, inputs, 7000)
    script.inject_markers = True
    script.config(0, 0)
    script.config(1, 1)
    script.load(script.images[0])
    script.load(script.images[1], background=True)
    script.marker(0)
    script.marker(1)
    script.check()
    scores = region_scores(script)
    script.hist_program(random_settings(scores, rng))

    # An engine fenced while a load leaves its copy unverified: the unfence is refused until a
    # clean load
    engine = int(rng.integers(0, 2))
    script.fence(fence.AUTO | 1 << engine)
    script.load(script.images[0], fault=1 << engine,
                fault_kind=int(rng.choice([model.LOAD_ECC, model.LOAD_READBACK])))
    if script.fence(fence.AUTO) != fence.RESULT_REFUSED:
        raise SystemExit("gen: the unfence with an unverified copy was not refused")
    script.check()
    _, units = random_units(script, rng, int(rng.integers(40, 120)))
    script.play_mix(units, writes=[(int(rng.integers(10, 60)), fence.AUTO)])
    script.check()
    script.load(script.images[0])
    script.marker(0)
    script.fence(fence.AUTO)
    script.check()

    # A UE planted in the active bank of the other engine and read under traffic: AUTO fences
    # it, and its BANK_UE refuses the unfence until the bank is loaded again
    engine = 1 - engine
    _, units = random_units(script, rng, int(rng.integers(60, 160)))
    word = word_read_by(script, units, rng, engine, 0)
    if word is not None:
        lane, memory, address = word
        script.mark(engine, 0, lane, memory, address, fence.ue_bits(memory), inject=True)
    script.play_mix(units)
    script.check()
    unfence = script.fence(fence.AUTO)
    if script.state.fenced == 1 << engine and unfence != fence.RESULT_REFUSED:
        raise SystemExit("gen: the unfence with BANK_UE set was not refused")
    inputs.manifest["mix_auto_case_fenced"] = int(script.state.fenced == 1 << engine)
    script.check()
    repair(script, rng)
    script.fence(fence.AUTO)
    script.check()

    for round_index in range(rounds):
        state = script.state

        # Software request between segments, refused ones among them
        if rng.random() < 0.35:
            value = int(rng.choice([0, 1, 2, 3])) | (fence.AUTO if rng.random() < 0.7 else 0)
            script.fence(value)
            script.check()

        # Repair of bad copies, sometimes with a fault in the fenced engine
        if rng.random() < 0.5 or not state.bank_valid[state.active_bank]:
            repair(script, rng)
            script.check()
            if state.fenced and rng.random() < 0.5:
                script.fence(fence.AUTO)
                script.check()

        # Traffic for this round
        count = int(rng.integers(80, 320))
        pattern, units = random_units(script, rng, count)
        span = unit_span(units)

        # A UE planted by ECC_INJECT in the active bank of one engine, read by an event of
        # the traffic, with AUTO set for it most of the time
        if rng.random() < 0.45:
            engine = int(rng.integers(0, 2))
            bank = state.active_bank
            word = word_read_by(script, units, rng, engine, bank)
            if word is not None:
                if not state.auto and rng.random() < 0.8:
                    script.fence(state.fenced | fence.AUTO)
                lane, memory, address = word
                script.mark(engine, bank, lane, memory, address, fence.ue_bits(memory),
                            inject=True)

        # A swap for an event of the traffic, or for the next event while the active bank is
        # not valid, because no later event can be accepted then
        if not state.armed and state.load is None and rng.random() < 0.3:
            ahead = int(rng.integers(0, 40)) if state.bank_valid[state.active_bank] else 0
            script.arm(script.next_seq() + ahead)

        # Histogram readout against the model, then new settings, now and then
        if rng.random() < 0.25:
            script.hist_write(hist.HIST_CTRL, script.hist_regs.ctrl & ~hist.CTRL_ENABLE)
            script.hist_check()
            script.hist_program(random_settings(scores, rng), clear=rng.random() < 0.7)

        # The segment: fence writes, histogram changes, FENCE_STATUS reads and perhaps a
        # background load of the inactive bank
        writes = random_writes(script, rng, span, int(rng.integers(0, 7)))
        kinds = [str(k) for k in rng.choice(HIST_KINDS, int(rng.integers(0, 4)))]
        reads = []
        for at in sorted(int(r) for r in rng.integers(20, span + 40, int(rng.integers(0, 4)))):
            if not reads or at - reads[-1] >= READ_SPACING:
                reads.append(at)
        holds = hold_window(rng, span, writes) if rng.random() < 0.2 else []
        load_at = None
        if not state.armed and state.load is None and rng.random() < 0.3:
            load_at = int(rng.integers(5, max(6, span // 2)))
            if any(abs(load_at - at) < WRITE_SPACING for at, _ in writes + holds):
                load_at = None
        g.progress(f"round {round_index}: {count} events ({pattern}), {len(writes)} fence "
                   f"writes, {len(kinds)} histogram changes, hold {'yes' if holds else 'no'}, "
                   f"background load {'yes' if load_at is not None else 'no'}")
        script.play_mix(units, writes=writes, hist_kinds=kinds, reads=reads, load_at=load_at,
                        holds=holds)
        if load_at is not None:
            script.marker(1 - state.active_bank)
        script.check()

    # Every bin against the model at the end
    script.hist_write(hist.HIST_CTRL, script.hist_regs.ctrl & ~hist.CTRL_ENABLE)
    script.hist_check()
    script.check()
    script.finish()


# ---------------------------------------------------------------------------
# fence_load_32: background loads under traffic with either engine fenced, timed at 32 lanes


def fence_load_32(g, inputs):
    lanes = inputs.lanes
    load_cycles = 24000 + 1500
    script = mix_models(g, inputs, 2 * (load_cycles // 8) + 2 * (load_cycles // 16) + 800,
                        full_depth=True, same_image=True)
    script.inject_markers = True
    script.config(0, 0)
    script.config(0, 1)
    script.load(0)
    script.marker()
    script.check()

    # Engine 1 fenced with the source at one event per 8 cycles, so every second event is an
    # overrun, then engine 0 fenced with the source at the half-rate limit
    for engine, spacing in ((1, 8), (0, 16)):
        script.fence(1 << engine)
        script.check()
        units = fence.spaced(script.take(load_cycles // spacing), spacing)
        script.play_mix(units, reads=[400, 4000, 12000], load_at=100)
        script.check()

        # Swap to the bank just loaded and unfence: its events must decide as the model does
        target = 1 - script.state.active_bank
        script.marker(target)
        script.arm(script.next_seq() + 5)
        script.play_mix(fence.spaced(script.take(60), 16))
        if script.state.active_bank != target:
            raise SystemExit("gen: no swap to the bank loaded under traffic")
        script.fence(0)
        script.check()
        script.play_mix(fence.spaced(script.take(60), 8))
        script.check()
    inputs.manifest["load_limit"] = 24000
    g.progress(f"fence_load_32: two background loads under traffic at {lanes} lanes")
    script.finish()


def tests(g):
    return {
        "fence_random": lambda inputs: fence_random(g, inputs),
        "fence_load_32": lambda inputs: fence_load_32(g, inputs),
    }
