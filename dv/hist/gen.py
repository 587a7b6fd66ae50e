#!/usr/bin/env python3
# Histogram unit testbench inputs

import argparse
import copy
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))

import oph_hist as hist  # noqa: E402
import oph_model as model  # noqa: E402

# The testbench builds a second unit with this count width, and both see the same stimulus
NARROW_W = 6
WIDTHS = (hist.COUNT_W, NARROW_W)

# A held write commits at most this many cycles after it is offered
MAX_HOLD = 8
ALTERNATIVES = MAX_HOLD + 1

# Cycles from a read's issue to its data at most, checked by the testbench
READ_MAX = 16

# A read may see an update from the trigger cycle on, and sees it 8 cycles later at the latest
UPDATE_WINDOW = hist.UPDATE_CYCLES + 1

SPACING = 8
PHASE_BASE_STEP = 100000
DEADLINES = (16, 24, 40, 64, 128, 256, 1024, 8192, 65536)

REG_CTRL = hist.HIST_CTRL
REG_STATUS = hist.HIST_STATUS
REG_EVENTS = hist.HIST_EVENTS
REG_PAGE = hist.HIST_PAGE


def progress(message):
    print(f"gen: {message}", flush=True)


def base_reg(r):
    return hist.HIST_BASE + 4 * r


def shift_reg(r):
    return hist.HIST_SHIFT + 4 * r


def bin_reg(i):
    return hist.HIST_BIN + 4 * i


def page_value(region, cls):
    return region << hist.PAGE_REGION_SHIFT | cls


def ctrl(enable=True, mode=hist.MODE_WINNER, banks=0x3, clear=False):
    return hist.Settings(enable=enable, mode=mode, banks=banks).ctrl_value(clear)


class PlanError(Exception):
    pass


class Plan:
    """Steps of one unit test and the values the reference model expects for them.

    Items of a phase are placed by cycle from the phase start (anchor -1) or from the BVALID
    cycle of an earlier write of the phase (anchor k). A write that may wait is a pivot: the
    model then runs once per possible commit delay, and every later read carries one expected
    value per delay until the alternatives agree again.
    """

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.items = []
        self.write_count = 0
        self.alts = [[hist.Timeline(w, reset_cycle=0) for w in WIDTHS]]
        self.pivot = -1
        self.start = 0
        self.phases = 0
        self.events = 0
        self.reads = 0
        self.seq = 0

    # Items
    def event(self, offset, event, anchor=-1):
        self.items.append({"kind": "E", "anchor": anchor, "offset": offset, "event": event})
        self.events += 1

    def write(self, offset, reg, data, strobe=0xF, anchor=-1):
        regs = hist.Registers()
        may_wait = reg == REG_CTRL and regs.ctrl_touches(data, strobe)
        if may_wait and anchor != -1:
            raise PlanError("a write that may wait is placed from the phase start")
        index = self.write_count
        self.write_count += 1
        self.items.append({"kind": "W", "anchor": anchor, "offset": offset, "reg": reg,
                           "data": data & 0xFFFFFFFF, "strobe": strobe, "pivot": may_wait,
                           "index": index})
        return index

    def read(self, offset, reg, anchor=-1):
        self.items.append({"kind": "R", "anchor": anchor, "offset": offset, "reg": reg})
        self.reads += 1

    def clear_read(self, offset, reg, pivot, mark):
        self.items.append({"kind": "Z", "anchor": -1, "offset": offset, "reg": reg,
                           "pivot_write": pivot, "mark": mark})
        self.reads += 1

    def cover(self, mark, name, low, high):
        self.lines.append(f"V {mark} {name} {low} {high}")

    def race_read(self, offset, reg):
        self.items.append({"kind": "Q", "anchor": -1, "offset": offset, "reg": reg})
        self.reads += 1

    def next_seq(self):
        self.seq += 1
        return self.seq - 1

    # Phases
    def end_phase(self, gap=None, reset_cycles=0):
        if not self.items:
            raise PlanError("empty phase")
        pivots = [item for item in self.items if item["kind"] == "W" and item["pivot"]]
        if len(pivots) > 1:
            raise PlanError("more than one write that may wait in a phase")
        if pivots:
            self.collapse(pivots[0])
        alts = self.alts
        if pivots:
            alts = [copy.deepcopy(alts[0]) for _ in range(ALTERNATIVES)]
            self.pivot = pivots[0]["index"]

        # Resolve and run every alternative
        results = [self.run(d, pair) for d, pair in enumerate(alts)]
        self.alts = alts
        last = max(r["last"] for r in results)
        sweep_end = max(r["sweep_end"] for r in results)
        if gap is None:
            gap = max(16, sweep_end - last + 8)
        elif reset_cycles == 0 and sweep_end > last + gap:
            raise PlanError(f"phase {self.phases} ends inside a clear sweep")

        # Lines of the phase, then its end
        for k, item in enumerate(self.items):
            self.lines.append(self.line(item, [r["values"].get(k) for r in results]))
        if reset_cycles:
            self.lines.append(f"X {gap} {reset_cycles}")
        else:
            self.lines.append(f"P {gap}")
        self.phases += 1
        self.start += PHASE_BASE_STEP
        if reset_cycles:
            for pair in self.alts:
                for tl in pair:
                    tl.reset(self.start)
        self.items = []
        for pair in self.alts:
            for tl in pair:
                tl.log = []
        self.collapse(None)

    def collapse(self, pivot):
        """Bring the alternatives back to one when they agree, or when a clear leads the phase."""
        if len(self.alts) == 1:
            return
        first = self.alts[0]

        def same(pair):
            return all(tl.hist == ref.hist and vars(tl.registers) == vars(ref.registers)
                       for tl, ref in zip(pair, first))

        if all(same(pair) for pair in self.alts[1:]):
            self.alts = [first]
            self.pivot = -1
            return
        if pivot is None:
            return
        leads = all(item is pivot or item["kind"] == "W" or item["anchor"] != -1
                    or item["offset"] > pivot["offset"] + MAX_HOLD + 1 for item in self.items)
        regs = all(vars(pair[0].registers) == vars(first[0].registers) for pair in self.alts)
        if pivot["data"] & hist.CTRL_CLEAR and leads and regs:
            self.alts = [first]
            self.pivot = -1
            return
        raise PlanError("a write that may wait meets alternatives that differ")

    def run(self, delay, pair):
        """Run one alternative over the phase and take every read's expected values."""
        bvalid = {}
        timed = []
        for k, item in enumerate(self.items):
            if item["anchor"] == -1:
                base = self.start
            else:
                if item["anchor"] not in bvalid:
                    raise PlanError(f"anchor {item['anchor']} is not an earlier write of the phase")
                base = bvalid[item["anchor"]]
            cycle = base + item["offset"]
            if item["kind"] == "W":
                held = delay if item["pivot"] else 0
                bvalid[item["index"]] = cycle + 1 + held
                timed.append((cycle + 1 + held, 0, k))
            elif item["kind"] == "E":
                timed.append((cycle, 1, k))
            elif item["kind"] == "Z":
                timed.append((cycle - 1, 3, k))
            else:
                timed.append((cycle - 1, 2, k))
            item.setdefault("cycles", {})[delay] = cycle

        # A read that meets a clear or disable takes the value before the earlier of its issue
        # and the write's BVALID, and the value just after the write
        for k, item in enumerate(self.items):
            if item["kind"] == "Z":
                if item["pivot_write"] not in bvalid:
                    raise PlanError(f"write {item['pivot_write']} is not a write of the phase")
                n = bvalid[item["pivot_write"]]
                item.setdefault("pivot_bvalid", {})[delay] = n
                timed.append((min(item["cycles"][delay], n) - 1, 2, k))
                timed.append((n, 0.5, k))

        # Queue order must follow time in every alternative
        for kinds in ("E", "W", "RQZ"):
            cycles = [item["cycles"][delay] for item in self.items if item["kind"] in kinds]
            if cycles != sorted(cycles):
                raise PlanError(f"{kinds} steps out of time order")
        events = [item["cycles"][delay] for item in self.items if item["kind"] == "E"]
        if any(b - a < SPACING for a, b in zip(events, events[1:])):
            raise PlanError("events closer than 8 cycles")

        # Replay in time order; a read takes the state of the cycle before its issue
        timed.sort()
        values = {}
        log_start = [len(tl.log) for tl in pair]
        holds = []
        for cycle, order, k in timed:
            item = self.items[k]
            if item["kind"] == "W":
                for tl in pair:
                    tl.write(cycle, item["reg"], item["data"], item["strobe"])
                if item["pivot"]:
                    holds.append(cycle)
                item.setdefault("bvalid", {})[delay] = cycle
            elif item["kind"] == "E":
                for tl in pair:
                    tl.event(cycle, item["event"])
            elif item["kind"] == "Z":
                if order == 2:
                    values[k] = self.take_read(item, pair, cycle)
                    values[k]["before"] = values[k].pop("values")
                elif order == 0.5:
                    values[k]["after"] = self.take_read(item, pair, cycle)["values"]
            else:
                values[k] = self.take_read(item, pair, cycle)
        last = max(cycle for cycle, _, _ in timed) + 2
        sweep_end = max(tl.clear_from + hist.CLEAR_CYCLES for tl in pair)

        # Reads are exact only where no change of their word can meet them
        for k, item in enumerate(self.items):
            if item["kind"] == "R":
                values[k]["deadline"] = self.deadline(item, delay, pair, log_start, holds,
                                                      values[k]["page"])
            elif item["kind"] == "Q":
                values[k]["lists"] = self.race_lists(item, delay, pair, log_start,
                                                     values[k]["page"])
            elif item["kind"] == "Z":
                self.quiet_word(item, delay, pair, log_start, values[k]["page"])
        return {"values": values, "last": last, "sweep_end": sweep_end}

    def take_read(self, item, pair, cycle):
        """Value held in the cycle given, the one before the read's issue."""
        values = []
        for tl in pair:
            saved = tl.cycle
            tl.cycle = max(saved, cycle)
            values.append(tl.read(item["reg"]) & 0xFFFFFFFF)
            tl.cycle = saved
        page = pair[0].registers.page_region_class()
        return {"values": values, "page": page}

    def changes(self, item, delay, tl, log_start, holds, page):
        """Cycles in which the word of a read may take a new value, as (first, last) spans."""
        reg = item["reg"]
        is_bin = reg >= hist.HIST_BIN
        index = (reg - hist.HIST_BIN) // 4 if is_bin else None
        spans = []
        for other in self.items:
            if other["kind"] != "W":
                continue
            n = other["bvalid"][delay]
            clears = (other["reg"] == REG_CTRL and bool(other["data"] & hist.CTRL_CLEAR)
                      and bool(other["strobe"] & 0x2))
            if other["reg"] == reg or (clears and reg in (REG_STATUS, REG_EVENTS)) \
                    or (is_bin and (clears or other["reg"] == REG_PAGE)):
                spans.append((n, n))
        if reg == REG_STATUS or is_bin:
            end = tl.clear_from + hist.CLEAR_CYCLES
            spans.append((end, end))
        for cycle, outcome, pairs in tl.log[log_start:]:
            if outcome == hist.BINNED:
                touched = reg == REG_EVENTS
                if is_bin:
                    touched = (page[0], page[1], index) in pairs
                if touched:
                    settled = [n for n in holds if n > cycle]
                    spans.append((cycle + 1, min([cycle + UPDATE_WINDOW] + settled)))
            elif outcome == hist.SATURATING and reg == REG_STATUS:
                spans.append((cycle + 1, cycle + UPDATE_WINDOW))
        return spans

    def deadline(self, item, delay, pair, log_start, holds, page):
        """Latest issue, from the planned one, at which the read still sees one value."""
        issue = item["cycles"][delay]
        spans = []
        for tl, start in zip(pair, log_start):
            spans += self.changes(item, delay, tl, start, holds, page)
        for slack in reversed(DEADLINES):
            high = issue + slack + READ_MAX
            if not any(first <= high and last >= issue for first, last in spans):
                return slack
        raise PlanError(f"read of 0x{item['reg']:03x} at cycle {issue - self.start} of phase "
                        f"{self.phases} meets a change of its word")

    def quiet_word(self, item, delay, pair, log_start, page):
        """Refuse a read that meets a change of its word other than its own clear or disable."""
        issue = item["cycles"][delay]
        first = min(issue, item["pivot_bvalid"][delay])
        reg = item["reg"]
        if reg < hist.HIST_BIN:
            raise PlanError("a read that meets a clear reads a bin")
        index = (reg - hist.HIST_BIN) // 4
        if any(tl.clearing(first - 1) for tl in pair):
            raise PlanError("a read that meets a clear starts inside an earlier sweep")
        for tl, start in zip(pair, log_start):
            for cycle, outcome, pairs in tl.log[start:]:
                if outcome == hist.BINNED and (page[0], page[1], index) in pairs \
                        and first - UPDATE_WINDOW <= cycle <= issue + READ_MAX:
                    raise PlanError(f"read of bin {index} at cycle {issue - self.start} meets "
                                    "an update of it")
        for other in self.items:
            if other["kind"] != "W" or other["index"] == item["pivot_write"]:
                continue
            n = other["bvalid"][delay]
            clears = other["reg"] == REG_CTRL and bool(other["data"] & hist.CTRL_CLEAR)
            if (other["reg"] == REG_PAGE or clears) and issue <= n <= issue + READ_MAX:
                raise PlanError(f"read of bin {index} at cycle {issue - self.start} meets "
                                "another write")

    def race_lists(self, item, delay, pair, log_start, page):
        """Count before the race window and the trigger cycles that add to the word after it."""
        issue = item["cycles"][delay]
        base_cycle = issue - 64
        reg = item["reg"]
        index = (reg - hist.HIST_BIN) // 4 if reg >= hist.HIST_BIN else None
        if pair[0].registers.page_region_class() != page:
            raise PlanError("page changed after a race read")
        lists = []
        for tl, start in zip(pair, log_start):
            after = []
            for cycle, outcome, pairs in tl.log[start:]:
                if outcome in ("clear", "reset") and cycle > base_cycle - UPDATE_WINDOW:
                    raise PlanError("clear inside a race window")
                if outcome != hist.BINNED:
                    continue
                if reg == REG_EVENTS or (index is not None
                                         and (page[0], page[1], index) in pairs):
                    if cycle > base_cycle:
                        after.append(cycle)
            final = tl.hist.events if reg == REG_EVENTS \
                else int(tl.hist.bins[page[0], page[1], index])
            lists.append((final - len(after), [c - self.start for c in after]))
        return lists

    # Lines
    def line(self, item, values):
        anchor = item["anchor"]
        offset = item["offset"]
        if item["kind"] == "E":
            e = item["event"]
            return (f"E {anchor} {offset} {e.region} {e.bank} {e.winner} {e.score} "
                    + " ".join(str(s) for s in e.scores)
                    + f" {e.class_en} {int(e.ue)} {item['junk']}")
        if item["kind"] == "W":
            return (f"W {anchor} {offset} {hist.word_address(item['reg'])} {item['data']} "
                    f"{item['strobe']} {int(item['pivot'])}")
        word = hist.word_address(item["reg"])
        if item["kind"] == "Z":
            # The value after the write is never taken by a read that ends before it
            issue = item["cycles"]
            if all(n > issue[d] + READ_MAX for d, n in item["pivot_bvalid"].items()):
                for v in values:
                    v["after"] = v["before"]
            pairs = {tuple(zip(v["before"], v["after"])) for v in values}
            if len(pairs) != 1:
                raise PlanError("a read that meets a clear has values that depend on its delay")
            text = " ".join(f"{before} {after}" for before, after in pairs.pop())
            return f"Z {anchor} {offset} {word} {item['pivot_write']} {item['mark']} {text}"
        if item["kind"] == "R":
            deadline = min(v["deadline"] for v in values)
            per_width = [[v["values"][w] for v in values] for w in range(len(WIDTHS))]
            if all(len(set(column)) == 1 for column in per_width):
                pivot = -1
                per_width = [[column[0]] for column in per_width]
            else:
                pivot = self.pivot
            flat = " ".join(" ".join(str(v) for v in column) for column in per_width)
            return f"R {anchor} {offset} {word} {pivot} {deadline} {len(per_width[0])} {flat}"
        if len(values) != 1:
            raise PlanError("race read with alternatives")
        lists = values[0]["lists"]
        text = " ".join(f"{before} {len(after)} " + " ".join(str(c) for c in after)
                        for before, after in lists)
        return f"Q {anchor} {offset} {word} {text}"

    def write_files(self, out):
        with open(out / "steps.txt", "w") as handle:
            for line in self.lines:
                handle.write(" ".join(line.split()) + "\n")
        with open(out / "manifest.txt", "w") as handle:
            handle.write(f"events {self.events}\n")
            handle.write(f"reads {self.reads}\n")
            handle.write(f"phases {self.phases}\n")
            handle.write(f"narrow_width {NARROW_W}\n")
        progress(f"{len(self.lines)} steps, {self.events} events, {self.reads} reads, "
                 f"{self.phases} phases")


# ---------------------------------------------------------------------------
# Events


class Source:
    def __init__(self, rng, plan):
        self.rng = rng
        self.plan = plan

    def make(self, region=None, bank=None, scores=None, class_en=None, ue=False):
        rng = self.rng
        region = int(rng.integers(0, 4)) if region is None else region
        bank = int(rng.integers(0, 2)) if bank is None else bank
        if scores is None:
            scores = [int(v) for v in rng.integers(-5000, 5000, 8)]
        scores = [int(np.clip(s, model.SCORE_MIN, model.SCORE_MAX)) for s in scores]
        class_en = int(rng.integers(1, 256)) if class_en is None else class_en
        enabled = [c for c in range(8) if class_en >> c & 1]
        if enabled:
            winner = max(enabled, key=lambda c: (scores[c], -c))
            score = scores[winner]
        else:
            winner, score = 0, 0
        return hist.Event(region, bank, winner, score, tuple(scores), class_en, bool(ue))

    def random(self, settings):
        """An event of random region, bank and enables, with scores near the region's bins."""
        rng = self.rng
        region = int(rng.integers(0, 4))
        base = settings.base[region]
        width = 1 << settings.shift[region]
        scores = []
        for _ in range(8):
            pick = rng.random()
            if pick < 0.05:
                scores.append(model.SCORE_MIN if rng.random() < 0.5 else model.SCORE_MAX)
            elif pick < 0.25:
                scores.append(base + int(rng.integers(-1, 64)) * width + int(rng.integers(-1, 1)))
            else:
                scores.append(base + int(rng.integers(-width * 4, width * 66)))
        en = int(rng.integers(0, 256)) if rng.random() < 0.9 else 0
        if en == 0 and rng.random() < 0.5:
            en = 0xFF
        ue = rng.random() < 0.05
        return self.make(region=region, scores=scores, class_en=en, ue=ue)


def add_event(plan, offset, event, anchor=-1):
    plan.event(offset, event, anchor)
    rng = plan.rng
    plan.items[-1]["junk"] = (f"{plan.next_seq()} {int(rng.integers(0, 1 << 48))} "
                              f"{int(rng.integers(0, 2))} {int(rng.integers(0, 16))} "
                              f"{int(rng.integers(0, 2))}")


def random_settings(rng, mode, banks=0x3):
    base = []
    shift = []
    for _ in range(4):
        k = int(rng.integers(0, 12))
        shift.append(k)
        base.append(int(rng.integers(-3000, 1000)))
    return hist.Settings(enable=True, mode=mode, banks=banks, base=tuple(base), shift=tuple(shift))


def program(plan, settings, offset=0, clear=True):
    """Bases and shifts, then HIST_CTRL; returns the offset after the writes."""
    for r in range(4):
        plan.write(offset, base_reg(r), settings.base[r] & hist.BASE_MASK)
        plan.write(offset + 2, shift_reg(r), settings.shift[r])
        offset += 4
    plan.write(offset, REG_CTRL, settings.ctrl_value(clear=clear))
    return offset + 2


def read_out(plan, pages=None):
    """Every bin of the given pages, HIST_EVENTS and HIST_STATUS, one phase a page."""
    if pages is None:
        pages = [(r, c) for r in range(4) for c in range(8)]
    for region, cls in pages:
        w = plan.write(0, REG_PAGE, page_value(region, cls))
        for i in range(hist.NUM_BINS):
            plan.read(1 + i, bin_reg(i), anchor=w)
        plan.end_phase()
    plan.read(0, REG_EVENTS)
    plan.read(0, REG_STATUS)
    plan.read(0, REG_PAGE)
    plan.end_phase()


def reset_values(plan):
    """Registers in the first cycles after reset, while the bins clear."""
    plan.read(0, REG_STATUS)
    plan.read(0, REG_CTRL)
    plan.read(0, REG_EVENTS)
    plan.read(0, REG_PAGE)
    for r in range(4):
        plan.read(0, base_reg(r))
        plan.read(0, shift_reg(r))
    plan.read(0, bin_reg(0))
    plan.read(0, bin_reg(63))
    plan.end_phase()


# ---------------------------------------------------------------------------
# Tests


def test_rate(plan, rng, count):
    """Events every 8 cycles in both modes, all bins read out after each."""
    src = Source(rng, plan)
    reset_values(plan)
    for mode, banks in ((hist.MODE_WINNER, 0x3), (hist.MODE_ALL, 0x1), (hist.MODE_WINNER, 0x2)):
        settings = random_settings(rng, mode, banks)
        program(plan, settings)
        plan.end_phase()
        for k in range(count):
            add_event(plan, SPACING * k, src.random(settings))
        plan.write(SPACING * count, REG_CTRL, settings.with_ctrl(0).ctrl_value() | banks << 4)
        plan.end_phase()
        read_out(plan)
        progress(f"rate: mode {mode} banks {banks}, {count} events")


def test_hold(plan, rng):
    """Disable and clear offered at every offset around an event's update."""
    src = Source(rng, plan)
    reset_values(plan)
    settings = random_settings(rng, hist.MODE_WINNER)
    width = 1 << settings.shift[2]
    scores = [settings.base[2] + int(v) for v in rng.integers(-width, 40 * width, 8)]
    scores[6] = settings.base[2] + 45 * width + width // 2
    target = src.make(region=2, bank=0, scores=scores, class_en=0xFF)
    region, cls = target.region, target.winner
    for kind in ("disable", "clear"):
        for offset in range(-3, 12):
            # Clear and enable, with the target's page selected
            program(plan, settings)
            plan.write(40, REG_PAGE, page_value(region, cls))
            plan.end_phase()

            # Primers in the target's bin and elsewhere, the target, then the write
            trigger = 40
            add_event(plan, 0, target)
            add_event(plan, 8, src.random(settings))
            add_event(plan, 16, target)
            add_event(plan, trigger, target)
            add_event(plan, trigger + 16, target)
            add_event(plan, trigger + 32, src.random(settings))
            if kind == "disable":
                data = settings.with_ctrl(0).ctrl_value() | 0x30
            else:
                data = settings.ctrl_value(clear=True)
            w = plan.write(trigger + offset, REG_CTRL, data)
            index = settings.bins_of(region, target.score)
            if kind == "disable":
                plan.read(1, bin_reg(index), anchor=w)
                plan.read(1, REG_EVENTS, anchor=w)
            else:
                plan.read(1, bin_reg(index), anchor=w)
                plan.read(1, REG_EVENTS, anchor=w)
                plan.read(1, REG_STATUS, anchor=w)
            plan.end_phase()

            # Settled, and after a clear every bin is zero
            for i in sorted({index, 0, 63, settings.bins_of(region, target.scores[0])}):
                plan.read(0, bin_reg(i))
            plan.read(0, REG_EVENTS)
            plan.read(0, REG_STATUS)
            plan.end_phase()
        progress(f"hold: {kind} at 15 offsets")


def test_read_race(plan, rng):
    """Reads of a bin and of HIST_EVENTS at every offset around its updates."""
    src = Source(rng, plan)
    reset_values(plan)
    for mode in (hist.MODE_WINNER, hist.MODE_ALL):
        settings = hist.Settings(enable=True, mode=mode, banks=0x3, base=(-1000,) * 4,
                                 shift=(10,) * 4)
        program(plan, settings)
        plan.write(40, REG_PAGE, page_value(1, 5))
        plan.end_phase()

        # Class 5 of region 1 wins every event with a score in bin 2
        count = 160
        for k in range(count):
            scores = [int(v) for v in rng.integers(-5000, 0, 8)]
            scores[5] = int(rng.integers(24, 1024))
            add_event(plan, SPACING * k, src.make(region=1, scores=scores, class_en=0xFF))
        for j in range(6, count // 4):
            reg = bin_reg(2) if j % 3 else REG_EVENTS
            plan.race_read(2 * SPACING * j + j % SPACING, reg)

        # Then reads back to back, which must not hold the updates back
        for j in range(count // 2 * SPACING, (count - 4) * SPACING, 3):
            plan.race_read(j, bin_reg(2) if j % 2 else REG_EVENTS)
        plan.end_phase()
        plan.write(0, REG_CTRL, 0x30)
        plan.end_phase()
        plan.read(0, bin_reg(2))
        plan.read(0, REG_EVENTS)
        plan.read(0, REG_STATUS)
        plan.end_phase()
        progress(f"read race: mode {mode}, {count} events in one bin")


def test_sweep(plan, rng):
    """Clear sweep length: events just before and at the end of the sweep."""
    src = Source(rng, plan)
    reset_values(plan)
    settings = random_settings(rng, hist.MODE_WINNER)
    program(plan, settings, clear=False)
    plan.write(30, REG_PAGE, page_value(0, 3))
    plan.end_phase()
    target = src.make(region=0, bank=1, scores=[-9000, 0, 0, 10, 0, 0, 0, 0], class_en=0x08)
    for with_enable in (True, False):
        for edge in (-2, -1, 0, 1, 2):
            data = settings.ctrl_value(clear=True)
            if not with_enable:
                data &= ~hist.CTRL_ENABLE
            w = plan.write(0, REG_CTRL, data)
            plan.read(1, REG_EVENTS, anchor=w)
            plan.read(2, REG_STATUS, anchor=w)
            plan.read(3, bin_reg(settings.bins_of(0, 10)), anchor=w)
            plan.read(200, REG_STATUS, anchor=w)
            add_event(plan, hist.CLEAR_CYCLES + edge - 8, target, anchor=w)
            add_event(plan, hist.CLEAR_CYCLES + edge, target, anchor=w)
            add_event(plan, hist.CLEAR_CYCLES + edge + 8, target, anchor=w)
            plan.end_phase()
            plan.read(0, REG_EVENTS)
            plan.read(0, bin_reg(settings.bins_of(0, 10)))
            plan.read(0, REG_STATUS)
            if not with_enable:
                plan.write(0, REG_CTRL, settings.ctrl_value())
            plan.end_phase()
        progress(f"sweep: clear {'with' if with_enable else 'without'} ENABLE, 5 edges")

    # Reset two cycles after a trigger, with counting on, then the clear that reset starts
    settings = random_settings(rng, hist.MODE_ALL)
    program(plan, settings)
    plan.end_phase()
    for k in range(20):
        add_event(plan, SPACING * k, src.random(settings))
    plan.end_phase(gap=2, reset_cycles=3)
    reset_values(plan)
    plan.read(0, REG_STATUS)
    plan.write(0, REG_PAGE, page_value(1, 2))
    for i in range(hist.NUM_BINS):
        plan.read(2 + 2 * i, bin_reg(i))
    plan.read(200, REG_EVENTS)
    plan.end_phase()
    progress("sweep: reset while counting")


def test_saturate(plan, rng):
    """The narrow unit run to the maximum of one bin, then of HIST_EVENTS alone."""
    src = Source(rng, plan)
    reset_values(plan)
    limit = (1 << NARROW_W) - 1
    settings = hist.Settings(enable=True, mode=hist.MODE_WINNER, banks=0x1,
                             base=(0, -64, 100, 0), shift=(0, 3, 0, 2))

    # One bin: class 4 of region 1 with one score, then events elsewhere and ones not binned
    program(plan, settings)
    plan.write(40, REG_PAGE, page_value(1, 4))
    plan.end_phase()
    one = src.make(region=1, bank=0, scores=[0, 0, 0, 0, 77, 0, 0, 0], class_en=0x10)
    k = 0
    for _ in range(limit):
        add_event(plan, SPACING * k, one)
        k += 1
    # At the maximum: an event with a UE, one of a bank not selected, one with no class
    for extra in (dict(ue=True), dict(bank=1), dict(class_en=0)):
        options = dict(region=1, bank=0, scores=[0, 0, 0, 0, 77, 0, 0, 0], class_en=0x10)
        options.update(extra)
        add_event(plan, SPACING * k, src.make(**options))
        k += 1
    plan.end_phase()
    plan.read(0, REG_STATUS)
    plan.read(0, REG_EVENTS)
    plan.read(0, bin_reg(settings.bins_of(1, 77)))
    plan.end_phase()

    # The event that finds the bin full, and events after it in other bins
    add_event(plan, 0, src.make(region=1, bank=0, scores=[0, 0, 0, 0, 3000, 0, 0, 0],
                                 class_en=0x10))
    add_event(plan, 8, one)
    for j in range(2, 12):
        add_event(plan, SPACING * j, src.random(settings))
    plan.end_phase()
    read_out(plan, [(1, 4), (1, 0), (0, 0), (2, 7)])

    # HIST_EVENTS alone: events spread over many bins in ALL mode
    spread = hist.Settings(enable=True, mode=hist.MODE_ALL, banks=0x3, base=(-640,) * 4,
                           shift=(4,) * 4)
    program(plan, spread)
    plan.end_phase()
    for j in range(limit + 6):
        scores = [int(v) for v in rng.integers(-700, 400, 8)]
        add_event(plan, SPACING * j, src.make(region=j % 4, scores=scores, class_en=0xFF))
    plan.end_phase()
    read_out(plan, [(r, c) for r in range(4) for c in (0, 3, 7)])

    # A clear starts counting again
    program(plan, settings)
    plan.end_phase()
    for j in range(5):
        add_event(plan, SPACING * j, one)
    plan.end_phase()
    plan.read(0, REG_STATUS)
    plan.read(0, REG_EVENTS)
    plan.write(0, REG_PAGE, page_value(1, 4))
    plan.read(10, bin_reg(settings.bins_of(1, 77)))
    plan.end_phase()
    progress(f"saturate: count width {NARROW_W}, limit {limit}")


def test_settings(plan, rng):
    """Registers, and settings changed while counting, each applied from its BVALID cycle."""
    src = Source(rng, plan)
    reset_values(plan)

    # Register fields: reserved bits, strobes, the shift limit, sign extension
    plan.write(0, REG_CTRL, 0xFFFFFEFE)
    plan.write(2, REG_PAGE, 0xFFFFFFFF)
    plan.write(4, base_reg(0), 0x01000000)
    plan.write(6, base_reg(1), 0xFFFFFFFF)
    plan.write(8, base_reg(2), 0x00ABCDEF)
    plan.write(10, base_reg(2), 0xFF123456, strobe=0b1010)
    plan.write(12, shift_reg(0), 31)
    plan.write(14, shift_reg(1), 0xFFFFFFF5)
    plan.write(16, shift_reg(2), 25)
    plan.write(18, shift_reg(3), 0x00000714, strobe=0b0010)
    plan.write(20, REG_STATUS, 0xFFFFFFFF)
    plan.write(22, REG_EVENTS, 0xFFFFFFFF)
    plan.write(24, bin_reg(5), 0xFFFFFFFF)
    for reg in ([REG_CTRL, REG_PAGE, REG_STATUS, REG_EVENTS]
                + [base_reg(r) for r in range(4)] + [shift_reg(r) for r in range(4)]):
        plan.read(40, reg)
    plan.end_phase()
    plan.write(0, REG_CTRL, ctrl(enable=False, clear=False))
    plan.end_phase()

    # Counting with changes at the edges of events
    settings = random_settings(rng, hist.MODE_WINNER)
    program(plan, settings)
    plan.end_phase()
    count = 240
    t = 0
    changes = 0
    for k in range(count):
        add_event(plan, SPACING * k, src.random(settings))
    for k in range(4, count - 4, 3):
        edge = (k // 3) % 3 - 1
        trigger = SPACING * k
        kind = int(rng.integers(0, 5))
        r = int(rng.integers(0, 4))
        if kind == 0:
            reg, data = base_reg(r), int(rng.integers(-4000, 2000)) & hist.BASE_MASK
        elif kind == 1:
            reg, data = shift_reg(r), int(rng.integers(0, 32))
        elif kind == 2:
            reg, data = REG_CTRL, ctrl(mode=int(rng.integers(0, 2)),
                                       banks=int(rng.integers(0, 4)))
        elif kind == 3:
            reg, data = base_reg(r), int(rng.integers(0, 1 << 32))
        else:
            reg, data = REG_PAGE, int(rng.integers(0, 1 << 32))
        strobe = 0xF if rng.random() < 0.8 else int(rng.integers(1, 16))
        if reg == REG_CTRL:
            strobe |= 1
            strobe &= 0xD
        # BVALID in the trigger cycle, one before or one after
        plan.write(trigger + edge - 1, reg, data, strobe)
        changes += 1
        t = trigger
    plan.write(t + 20, REG_CTRL, 0x30)
    plan.end_phase()
    read_out(plan)
    progress(f"settings: {changes} writes at the edges of {count} events")


def test_read_clear(plan, rng):
    """A bin read at every offset around a clear and a disable, after a read of another bin."""
    src = Source(rng, plan)
    reset_values(plan)
    settings = hist.Settings(enable=True, mode=hist.MODE_WINNER, banks=0x3, base=(0,) * 4,
                             shift=(4,) * 4)
    region, cls = 0, 0
    previous, target = 5, 10
    program(plan, settings)
    plan.write(40, REG_PAGE, page_value(region, cls))
    plan.end_phase()

    # Offsets of the read from the BVALID planned for the write; a held write moves them down
    near, far = 10, 10 + MAX_HOLD
    writes = {1: settings.ctrl_value(clear=True), 2: settings.with_ctrl(0).ctrl_value()}
    names = {1: "clear", 2: "disable"}
    for mark in writes:
        plan.cover(mark, names[mark], -near, near)

    def event_in(index, bank):
        score = hist.bin_start(index, settings.base[region], settings.shift[region]) + 3
        return src.make(region=region, bank=bank, scores=[score] + [0] * 7, class_en=1 << cls)

    def one_case(mark, offset, extra=None):
        # Clear and count again, then three events in one bin and one in another
        plan.write(0, REG_CTRL, settings.ctrl_value(clear=True))
        plan.end_phase()
        for k, index in enumerate((previous, previous, previous, target)):
            add_event(plan, SPACING * k, event_in(index, k % 2))

        # Read the other bin, then the target bin around the write's BVALID
        offer = 100
        issue = offer + 1 + offset
        if extra is not None:
            add_event(plan, issue - extra, event_in(previous, 1))
        w = plan.write(offer, REG_CTRL, writes[mark])
        plan.clear_read(issue - 30, bin_reg(previous), w, 0)
        plan.clear_read(issue, bin_reg(target), w, mark)
        plan.end_phase()

    for mark in writes:
        name = names[mark]
        for offset in range(-near, far + 1):
            one_case(mark, offset)
        progress(f"read clear: {name}, reads from {-near} to {far} cycles after BVALID")
        for offset in range(-6, 4):
            for extra in range(1, SPACING + 1):
                one_case(mark, offset, extra)
        progress(f"read clear: {name} with an update of the other bin 1 to 8 cycles before "
                 "the read")

    # Settled after the last clear
    plan.write(0, REG_CTRL, settings.ctrl_value(clear=True))
    plan.end_phase()
    for index in (previous, target):
        plan.read(0, bin_reg(index))
    plan.read(0, REG_STATUS)
    plan.end_phase()


# Bases of the bin edge test: both score extremes and their neighbours, 0 and one each side
EDGE_BASES = (model.SCORE_MIN, model.SCORE_MIN + 1, -5000001, 0, 3141593, model.SCORE_MAX - 1,
              model.SCORE_MAX)


def edge_scores(base, shift):
    """Scores one below, at and one above every bin edge, then the two extremes, by class.

    Classes 0 to 2 take the scores below, at and above the edges of odd bins, classes 3 to 5
    those of even bins, and classes 6 and 7 the lowest and highest score, so that a score put
    one bin off never meets another that would hide it in the same page.
    """
    by_class = [[] for _ in range(hist.NUM_CLASSES)]
    for index in range(1, hist.NUM_BINS):
        edge = hist.bin_start(index, base, shift)
        for step, offset in enumerate((-1, 0, 1)):
            score = edge + offset
            if not model.SCORE_MIN <= score <= model.SCORE_MAX:
                continue

            # Check the model against the bin rule
            expected = index - 1 if offset < 0 else index
            if offset > 0 and shift == 0:
                expected = min(index + 1, hist.NUM_BINS - 1)
            seen = hist.bin_index(score, base, shift)
            if seen != expected:
                raise PlanError(f"model puts score {score} in bin {seen}, not {expected}, "
                                f"for base {base} shift {shift}")
            by_class[step + 3 * (index % 2)].append(score)
    by_class[6].append(model.SCORE_MIN)
    by_class[7].append(model.SCORE_MAX)
    return by_class


def edge_settings():
    """Base and shift of each region for every setting, so that each base meets each shift.

    The pairs are taken four at a time, shift-major, so the four regions of a setting always
    have different bases.
    """
    pairs = [(EDGE_BASES[p % len(EDGE_BASES)], p // len(EDGE_BASES))
             for p in range(len(EDGE_BASES) * (hist.SHIFT_MAX + 1))]
    count = -(-len(pairs) // hist.NUM_REGIONS)
    return [[pairs[(hist.NUM_REGIONS * j + r) % len(pairs)] for r in range(hist.NUM_REGIONS)]
            for j in range(count)]


def test_bin_edges(plan, rng):
    """Scores at, below and above every bin edge and the score extremes, for every shift."""
    src = Source(rng, plan)
    reset_values(plan)
    settings_list = edge_settings()
    for number, pairs in enumerate(settings_list):
        base = tuple(b for b, _ in pairs)
        shift = tuple(k for _, k in pairs)
        scores = [edge_scores(b, k) for b, k in pairs]

        # Play one WINNER event per score, its class above every other enabled class
        events = []
        for region in range(hist.NUM_REGIONS):
            for cls, values in enumerate(scores[region]):
                for score in values:
                    others = [int(v) for v in rng.integers(model.SCORE_MIN, score, 8)] \
                        if score > model.SCORE_MIN else [model.SCORE_MIN] * 8
                    others[cls] = score
                    mask = int(rng.integers(0, 256)) if score > model.SCORE_MIN else 0
                    event = src.make(region=region, scores=others, class_en=mask | 1 << cls)
                    if event.winner != cls or event.score != score:
                        raise PlanError(f"class {cls} does not win with score {score}")
                    events.append(event)
        winner_count = len(events)
        play_edges(plan, rng, events, base, shift, hist.MODE_WINNER)

        # Play ALL events, class c taking list c + turn so that each class meets each list
        turn = number % hist.NUM_CLASSES
        events = []
        for region in range(hist.NUM_REGIONS):
            lists = [scores[region][(c + turn) % hist.NUM_CLASSES]
                     for c in range(hist.NUM_CLASSES)]
            for j in range(max(len(values) for values in lists)):
                row = [int(v) for v in rng.integers(model.SCORE_MIN, model.SCORE_MAX + 1, 8)]
                mask = 0
                for c, values in enumerate(lists):
                    if j < len(values):
                        row[c] = values[j]
                        mask |= 1 << c
                events.append(src.make(region=region, scores=row, class_en=mask))
        play_edges(plan, rng, events, base, shift, hist.MODE_ALL)
        progress(f"bin edges: setting {number + 1} of {len(settings_list)}, bases {base}, "
                 f"shifts {shift}, {winner_count} WINNER and {len(events)} ALL events")


def play_edges(plan, rng, events, base, shift, mode):
    """Clear with the settings given, play the events in random order, disable, read all pages."""
    settings = hist.Settings(enable=True, mode=mode, banks=0x3, base=base, shift=shift)
    program(plan, settings)
    plan.end_phase()
    for k, index in enumerate(rng.permutation(len(events))):
        add_event(plan, SPACING * k, events[int(index)])
    plan.write(SPACING * len(events), REG_CTRL, settings.with_ctrl(0).ctrl_value() | 0x30)
    plan.end_phase()
    read_out(plan)


TESTS = {
    "hist_unit_rate": lambda plan, rng: test_rate(plan, rng, 400),
    "hist_unit_hold": test_hold,
    "hist_unit_read_race": test_read_race,
    "hist_unit_sweep": test_sweep,
    "hist_unit_saturate": test_saturate,
    "hist_unit_settings": test_settings,
    "hist_unit_read_clear": test_read_clear,
    "hist_unit_bin_edges": test_bin_edges,
}

# Random stream of each test, fixed so that a new test leaves the stimulus of the others as it was
STREAMS = {
    "hist_unit_hold": 0,
    "hist_unit_rate": 1,
    "hist_unit_read_clear": 2,
    "hist_unit_read_race": 3,
    "hist_unit_saturate": 4,
    "hist_unit_settings": 5,
    "hist_unit_sweep": 6,
    "hist_unit_bin_edges": 7,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the steps of one histogram unit test")
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    progress(f"test {args.test} seed {args.seed}")
    rng = np.random.default_rng(args.seed * 7919 + STREAMS[args.test])
    plan = Plan(rng)
    try:
        TESTS[args.test](plan, rng)
    except PlanError as error:
        sys.exit(f"gen: {error}")
    plan.write_files(out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
