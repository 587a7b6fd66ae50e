# Score histogram reference model

import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import oph_model as model  # noqa: E402

NUM_REGIONS = model.NUM_REGIONS
NUM_CLASSES = model.NUM_CLASSES
NUM_BANKS = model.NUM_BANKS
NUM_BINS = 64
EQUAL_BINS = 62
COUNT_W = 32
SHIFT_MAX = 24
SHIFT_FIELD_MASK = 0x1F
BASE_MASK = model.SCORE_MASK
CLEAR_CYCLES = 256

# Updates of an event triggered in cycle t are written by cycle t + 7
UPDATE_CYCLES = 7

# A HIST_CTRL write that sets CLEAR or clears ENABLE raises BVALID up to this many cycles late
CTRL_HOLD_CYCLES = 8

MODE_WINNER = 0
MODE_ALL = 1

# Register offsets and fields
HIST_CTRL = 0x800
HIST_STATUS = 0x804
HIST_EVENTS = 0x808
HIST_PAGE = 0x80C
HIST_BASE = 0x810
HIST_SHIFT = 0x820
HIST_BIN = 0x900
WINDOW_BASE = 0x800
CTRL_ENABLE = 0x001
CTRL_MODE = 0x002
CTRL_BANKS_SHIFT = 4
CTRL_BANKS = 0x030
CTRL_CLEAR = 0x100
CTRL_RESET = 0x030
CTRL_STORED = CTRL_ENABLE | CTRL_MODE | CTRL_BANKS
STATUS_CLEARING = 0x1
STATUS_SATURATED = 0x2
PAGE_CLASS = 0x007
PAGE_REGION_SHIFT = 8
PAGE_REGION = 0x300

# Outcome of one event
BINNED = "binned"
SKIPPED = "skipped"
SATURATING = "saturating"


def signed_score(value):
    """A 25-bit register field as a signed score."""
    value &= BASE_MASK
    return value - (1 << model.SCORE_W) if value >> (model.SCORE_W - 1) else value


def stored_shift(value):
    """HIST_SHIFT as stored: the 5-bit field, with values above 24 taken as 24."""
    return min(int(value) & SHIFT_FIELD_MASK, SHIFT_MAX)


def word_address(offset):
    """Word address of a register within the histogram window."""
    return (offset - WINDOW_BASE) >> 2


def bin_index(score, base, shift):
    """Bin of a score, or of each score of an array, for one region's base and shift."""
    d = np.asarray(score, dtype=np.int64) - np.int64(base)
    shift = int(shift)
    index = 1 + (d >> shift)
    index = np.where(d < 0, 0, index)
    index = np.where(d >= np.int64(EQUAL_BINS) << shift, NUM_BINS - 1, index)
    if index.ndim == 0:
        return int(index)
    return index.astype(np.int64)


def bin_start(index, base, shift):
    """Lowest score of bin 1 to 63."""
    if not 1 <= index <= NUM_BINS - 1:
        raise ValueError(f"bin {index} has no lower edge")
    return int(base) + (index - 1) * (1 << int(shift))


def edge_bin(threshold, base, shift):
    """Bin i whose lower edge is the threshold, 1 to 63, or None when it is not on an edge."""
    d = int(threshold) - int(base)
    width = 1 << int(shift)
    if d < 0 or d % width != 0 or d // width > EQUAL_BINS:
        return None
    return 1 + d // width


@dataclasses.dataclass
class Settings:
    """HIST_CTRL fields, bases and shifts, as in effect for one event."""

    enable: bool = False
    mode: int = MODE_WINNER
    banks: int = 0x3
    base: tuple = (0,) * NUM_REGIONS
    shift: tuple = (0,) * NUM_REGIONS

    def __post_init__(self):
        self.base = tuple(signed_score(b) for b in self.base)
        self.shift = tuple(stored_shift(k) for k in self.shift)
        if len(self.base) != NUM_REGIONS or len(self.shift) != NUM_REGIONS:
            raise ValueError("base and shift need one entry per region")
        if self.mode not in (MODE_WINNER, MODE_ALL):
            raise ValueError(f"mode {self.mode} is neither WINNER nor ALL")

    def ctrl_value(self, clear=False):
        value = (CTRL_ENABLE if self.enable else 0) | (CTRL_MODE if self.mode else 0)
        value |= (self.banks & 0x3) << CTRL_BANKS_SHIFT
        return value | (CTRL_CLEAR if clear else 0)

    def with_ctrl(self, value):
        return dataclasses.replace(self, enable=bool(value & CTRL_ENABLE),
                                   mode=MODE_ALL if value & CTRL_MODE else MODE_WINNER,
                                   banks=(value & CTRL_BANKS) >> CTRL_BANKS_SHIFT)

    def bins_of(self, region, scores):
        return bin_index(scores, self.base[region], self.shift[region])


@dataclasses.dataclass
class Event:
    """One decided event as the histograms see it."""

    region: int
    bank: int
    winner: int
    score: int
    scores: tuple
    class_en: int
    ue: bool = False


def class_enables(decisions, configs):
    """CLASS_EN of each decision's bank and region; configs holds one config per bank."""
    table = np.array([[int(v) for v in model.check_config(c)["class_en"]] for c in configs],
                     dtype=np.int64)
    return table[decisions["bank"].astype(np.int64), decisions["region"].astype(np.int64)]


def events_from_decisions(decisions, class_en):
    """Events of expected decisions, with the class enables that decide sampled for each."""
    class_en = np.broadcast_to(np.asarray(class_en, dtype=np.int64), (len(decisions),))
    return [Event(int(d["region"]), int(d["bank"]), int(d["class"]), int(d["score"]),
                  tuple(int(s) for s in d["scores"]), int(class_en[i]), bool(d["parity_err"]))
            for i, d in enumerate(decisions)]


def selected(event, settings, clearing=False):
    """The binned predicate, saturation aside."""
    return (settings.enable and bool(settings.banks >> event.bank & 1) and not event.ue
            and (event.class_en & 0xFF) != 0 and not clearing)


def updates(event, settings):
    """(class, bin) pairs that one event adds to in its region."""
    if settings.mode == MODE_WINNER:
        return [(event.winner, settings.bins_of(event.region, event.score))]
    return [(c, settings.bins_of(event.region, event.scores[c]))
            for c in range(NUM_CLASSES) if event.class_en >> c & 1]


class Histograms:
    """Bins of every region and class, HIST_EVENTS and SATURATED."""

    def __init__(self, count_w=COUNT_W):
        if not 1 <= count_w <= COUNT_W:
            raise ValueError(f"count width {count_w} is outside 1 to {COUNT_W}")
        self.count_w = count_w
        self.limit = (1 << count_w) - 1
        self.clear()

    def clear(self):
        self.bins = np.zeros((NUM_REGIONS, NUM_CLASSES, NUM_BINS), dtype=np.int64)
        self.events = 0
        self.saturated = False

    def copy(self):
        other = Histograms(self.count_w)
        other.bins = self.bins.copy()
        other.events = self.events
        other.saturated = self.saturated
        return other

    def add(self, event, settings, clearing=False):
        """Bin one event whole or not at all, and say which."""
        if not selected(event, settings, clearing):
            return SKIPPED
        if self.saturated:
            return SKIPPED
        pairs = updates(event, settings)
        full = self.events >= self.limit
        full |= any(self.bins[event.region, c, b] >= self.limit for c, b in pairs)
        if full:
            self.saturated = True
            return SATURATING
        for c, b in pairs:
            self.bins[event.region, c, b] += 1
        self.events += 1
        return BINNED

    def add_all(self, events, settings):
        return [self.add(event, settings) for event in events]

    def page(self, region, cls):
        return self.bins[region, cls].copy()

    def tail(self, region, cls, first_bin):
        return int(self.bins[region, cls, first_bin:].sum())

    def status(self, clearing=False):
        return (STATUS_CLEARING if clearing else 0) | (STATUS_SATURATED if self.saturated else 0)

    def __eq__(self, other):
        return (isinstance(other, Histograms) and np.array_equal(self.bins, other.bins)
                and self.events == other.events and self.saturated == other.saturated)


def histogram(events, settings, count_w=COUNT_W):
    hist = Histograms(count_w)
    hist.add_all(events, settings)
    return hist


def threshold_tails(hist, settings, thresh):
    """Tail at THRESH[r][c] of every histogram; None where the threshold is not on a bin edge."""
    tails = [[None] * NUM_CLASSES for _ in range(NUM_REGIONS)]
    for r in range(NUM_REGIONS):
        for c in range(NUM_CLASSES):
            first = edge_bin(thresh[r][c], settings.base[r], settings.shift[r])
            if first is not None:
                tails[r][c] = hist.tail(r, c, first)
    return tails


def pass_counts(decisions, ue=None):
    """Passing decisions of each region and winning class, those with a UE left out."""
    counts = np.zeros((NUM_REGIONS, NUM_CLASSES), dtype=np.int64)
    keep = decisions["pass"].astype(bool)
    if ue is not None:
        keep &= ~np.asarray(ue, dtype=bool)
    np.add.at(counts, (decisions["region"][keep].astype(np.int64),
                       decisions["class"][keep].astype(np.int64)), 1)
    return counts


# ---------------------------------------------------------------------------
# Registers and time


class Registers:
    """Writable histogram registers with their strobes, and their read values."""

    def __init__(self):
        self.ctrl = CTRL_RESET
        self.page = 0
        self.base = [0] * NUM_REGIONS
        self.shift = [0] * NUM_REGIONS

    def settings(self):
        return Settings(base=tuple(self.base), shift=tuple(self.shift)).with_ctrl(self.ctrl)

    def write(self, offset, data, strobe=0xF):
        """Apply one write and return True when it requests a clear."""
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        data &= mask

        def merge(old):
            return (old & ~mask) | data

        if offset == HIST_CTRL:
            self.ctrl = merge(self.ctrl) & CTRL_STORED
            return bool(data & CTRL_CLEAR)
        if offset == HIST_PAGE:
            self.page = merge(self.page) & (PAGE_CLASS | PAGE_REGION)
        elif HIST_BASE <= offset < HIST_BASE + 4 * NUM_REGIONS and offset % 4 == 0:
            r = (offset - HIST_BASE) // 4
            self.base[r] = signed_score(merge(self.base[r] & BASE_MASK))
        elif HIST_SHIFT <= offset < HIST_SHIFT + 4 * NUM_REGIONS and offset % 4 == 0:
            r = (offset - HIST_SHIFT) // 4
            self.shift[r] = stored_shift(merge(self.shift[r]))
        return False

    def ctrl_touches(self, data, strobe=0xF):
        """A HIST_CTRL write that sets CLEAR or clears ENABLE, which may wait."""
        clear = bool(strobe >> 1 & 1) and bool(data & CTRL_CLEAR)
        disable = bool(strobe & 1) and not data & CTRL_ENABLE
        return clear or disable

    def ctrl_held(self, offset, data, strobe=0xF):
        """Whether a write may raise BVALID late: HIST_CTRL setting CLEAR or clearing ENABLE."""
        return offset == HIST_CTRL and self.ctrl_touches(data, strobe)

    def page_region_class(self):
        return (self.page & PAGE_REGION) >> PAGE_REGION_SHIFT, self.page & PAGE_CLASS

    def read(self, offset, hist, clearing=False):
        """Read value of any register of the window, bins from the given histograms."""
        if offset == HIST_CTRL:
            return self.ctrl
        if offset == HIST_STATUS:
            return hist.status(clearing)
        if offset == HIST_EVENTS:
            return hist.events
        if offset == HIST_PAGE:
            return self.page
        if HIST_BASE <= offset < HIST_BASE + 4 * NUM_REGIONS:
            return self.base[(offset - HIST_BASE) // 4] & 0xFFFFFFFF
        if HIST_SHIFT <= offset < HIST_SHIFT + 4 * NUM_REGIONS:
            return self.shift[(offset - HIST_SHIFT) // 4]
        if HIST_BIN <= offset < HIST_BIN + 4 * NUM_BINS:
            if clearing:
                return 0
            region, cls = self.page_region_class()
            return int(hist.bins[region, cls, (offset - HIST_BIN) // 4])
        raise ValueError(f"0x{offset:03x} is not a histogram register")


class Timeline:
    """Histograms over cycles: register writes by BVALID cycle, events by trigger cycle.

    Items must be given in cycle order, a write before an event of the same cycle. The
    state a read sees settled is that after every event triggered UPDATE_CYCLES + 1 or
    more cycles before it.
    """

    def __init__(self, count_w=COUNT_W, reset_cycle=0):
        self.registers = Registers()
        self.hist = Histograms(count_w)
        self.clear_from = reset_cycle
        self.cycle = reset_cycle
        self.log = []

    def clearing(self, cycle):
        return self.clear_from <= cycle < self.clear_from + CLEAR_CYCLES

    def _advance(self, cycle):
        if cycle < self.cycle:
            raise ValueError(f"cycle {cycle} is before cycle {self.cycle}")
        self.cycle = cycle

    def write(self, cycle, offset, data, strobe=0xF):
        """A write whose BVALID rises in the cycle given."""
        self._advance(cycle)
        if self.registers.write(offset, data, strobe):
            self.hist.clear()
            self.clear_from = cycle
            self.log.append((cycle, "clear", None))

    def event(self, cycle, event):
        self._advance(cycle)
        outcome = self.hist.add(event, self.registers.settings(), self.clearing(cycle))
        pairs = updates(event, self.registers.settings()) if outcome == BINNED else []
        self.log.append((cycle, outcome, [(event.region, c, b) for c, b in pairs]))
        return outcome

    def reset(self, cycle):
        """Reset ending so that cycle is the first after it."""
        self.cycle = cycle
        self.registers = Registers()
        self.hist.clear()
        self.clear_from = cycle
        self.log.append((cycle, "reset", None))

    def read(self, offset):
        return self.registers.read(offset, self.hist, self.clearing(self.cycle))


def held_write_settled(planned, triggers, value, enabled_before=True, hold=CTRL_HOLD_CYCLES):
    """Whether a HIST_CTRL write bins the same events for every BVALID it may have.

    The write of value is planned for BVALID in cycle p. One that sets CLEAR or clears ENABLE
    may complete in any cycle n from p to p + hold. An event triggered in cycle t uses the new
    settings when t >= n, so after a disable a trigger from p to p + hold - 1 can fall on
    either side. A clear zeros the events before n and skips those up to n + 255, so with
    ENABLE set only a trigger from p + 256 to p + 255 + hold is in doubt.
    """
    planned = int(planned)
    clear = bool(value & CTRL_CLEAR)
    enable = bool(value & CTRL_ENABLE)
    if clear and enable:
        low = planned + CLEAR_CYCLES
    elif not clear and not enable and enabled_before:
        low = planned
    else:
        return True
    high = low + hold - 1
    return not any(low <= int(t) <= high for t in triggers)


def bin_increments(log, region, cls, index, after_cycle):
    """Trigger cycles of binned events after a cycle that add to one bin."""
    return [cycle for cycle, outcome, pairs in log
            if outcome == BINNED and cycle > after_cycle and (region, cls, index) in pairs]


# ---------------------------------------------------------------------------
# Files


def write_pages(path, hist):
    """Every page as one line of 64 counts, region-major, then HIST_EVENTS and SATURATED."""
    with open(path, "w") as handle:
        for r in range(NUM_REGIONS):
            for c in range(NUM_CLASSES):
                handle.write(" ".join(str(int(v)) for v in hist.bins[r, c]) + "\n")
        handle.write(f"{hist.events} {int(hist.saturated)}\n")


def read_pages(path, count_w=COUNT_W):
    hist = Histograms(count_w)
    with open(path) as handle:
        rows = [line.split() for line in handle if line.strip()]
    if len(rows) != NUM_REGIONS * NUM_CLASSES + 1:
        raise ValueError(f"{path}: expected {NUM_REGIONS * NUM_CLASSES + 1} lines")
    for k, row in enumerate(rows[:-1]):
        hist.bins[k // NUM_CLASSES, k % NUM_CLASSES] = [int(v) for v in row]
    hist.events = int(rows[-1][0])
    hist.saturated = bool(int(rows[-1][1]))
    return hist


def summary(hist):
    used = int((hist.bins != 0).sum())
    return (f"{hist.events} events binned, {used} bins in use, "
            f"largest {int(hist.bins.max())}, saturated {int(hist.saturated)}")
