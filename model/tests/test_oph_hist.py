# Score histogram model tests

import pathlib
import sys

import numpy as np
import pytest

MODEL_DIR = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL_DIR))

import oph_hist as hist  # noqa: E402
import oph_model as model  # noqa: E402

RAIL_LOW = model.SCORE_MIN
RAIL_HIGH = model.SCORE_MAX
BASE_LOW = -(1 << 24)


def log(message):
    print(f"test_oph_hist: {message}", file=sys.stderr, flush=True)


# ---------------------------------------------------------------------------
# Bin arithmetic against formulas written out from the specification


def bin_by_division(score, base, shift):
    """Bins with Python's floor division by the bin width instead of a shift."""
    d = score - base
    width = 2 ** shift
    if d < 0:
        return 0
    if d >= 62 * width:
        return 63
    return 1 + d // width


def bin_by_edges(score, base, shift):
    """Bins by comparing the score with every bin's lower and upper edge."""
    width = 2 ** shift
    if score < base:
        return 0
    for i in range(1, 63):
        low = base + (i - 1) * width
        if low <= score < low + width:
            return i
    assert score >= base + 62 * width
    return 63


def random_settings(rng, count):
    bases = rng.integers(RAIL_LOW, RAIL_HIGH + 1, count)
    shifts = rng.integers(0, hist.SHIFT_MAX + 1, count)
    return [(int(b), int(k)) for b, k in zip(bases, shifts)]


def special_settings():
    return [(BASE_LOW, 0), (BASE_LOW, 24), (BASE_LOW, 20), (BASE_LOW, 19), (0, 0), (0, 24),
            (RAIL_HIGH, 0), (RAIL_HIGH, 24), (RAIL_LOW + 1, 7), (-62, 0), (-1, 1)]


def test_bins_match_division_on_random_scores():
    rng = np.random.default_rng(11)
    cases = 0
    for base, shift in random_settings(rng, 400) + special_settings():
        # Scores spread over the range and clustered around the base and the top edge
        top = base + 62 * (1 << shift)
        scores = np.concatenate([
            rng.integers(RAIL_LOW, RAIL_HIGH + 1, 200),
            np.clip(base + rng.integers(-300, 300, 50), RAIL_LOW, RAIL_HIGH),
            np.clip(top + rng.integers(-300, 300, 50), RAIL_LOW, RAIL_HIGH),
        ])
        got = hist.bin_index(scores, base, shift)
        want = [bin_by_division(int(s), base, shift) for s in scores]
        assert list(got) == want, f"base {base} shift {shift}"
        cases += len(scores)
    log(f"{cases} random scores binned as by division")


def test_bins_match_edge_search():
    rng = np.random.default_rng(12)
    cases = 0
    for base, shift in random_settings(rng, 40) + special_settings():
        for s in rng.integers(RAIL_LOW, RAIL_HIGH + 1, 60):
            assert hist.bin_index(int(s), base, shift) == bin_by_edges(int(s), base, shift)
            cases += 1
    log(f"{cases} scores binned as by the bin edges")


@pytest.mark.parametrize("base, shift", special_settings() + [(12345, 3), (-777, 11)])
def test_every_bin_edge(base, shift):
    width = 1 << shift
    for i in range(1, 64):
        edge = base + (i - 1) * width
        for score, want in ((edge, i), (edge - 1, i - 1)):
            if RAIL_LOW <= score <= RAIL_HIGH:
                assert hist.bin_index(score, base, shift) == want, f"score {score}"
                assert bin_by_division(score, base, shift) == want
        if RAIL_LOW <= edge <= RAIL_HIGH:
            assert hist.edge_bin(edge, base, shift) == i
            assert hist.bin_start(i, base, shift) == edge
    if width > 1:
        assert hist.edge_bin(base + 1, base, shift) is None
    assert hist.edge_bin(base - 1, base, shift) is None
    assert hist.edge_bin(base + 63 * width, base, shift) is None


@pytest.mark.parametrize("shift", [0, 1, 12, 19, 20, 23, 24])
def test_rails(shift):
    for base in (BASE_LOW, 0, RAIL_HIGH):
        for score in (RAIL_LOW, RAIL_HIGH):
            assert hist.bin_index(score, base, shift) == bin_by_division(score, base, shift)
    if shift >= 20:
        # From the lowest base the whole score range stays inside bins 1 to 62
        assert hist.bin_index(RAIL_LOW, BASE_LOW, shift) == 1
        assert 1 <= hist.bin_index(RAIL_HIGH, BASE_LOW, shift) <= 62
    else:
        assert hist.bin_index(RAIL_HIGH, BASE_LOW, shift) == 63


def test_shift_zero_resolves_codes():
    base = -31
    scores = np.arange(base - 3, base + 66)
    got = hist.bin_index(scores, base, 0)
    assert list(got[:3]) == [0, 0, 0]
    assert list(got[3:65]) == list(range(1, 63))
    assert list(got[65:]) == [63] * 4


def test_stored_fields():
    assert [hist.stored_shift(v) for v in (0, 24, 25, 31, 32 + 5, 0xFFFFFFE0 | 20)] == \
        [0, 24, 24, 24, 5, 20]
    assert hist.signed_score(0x1000000) == BASE_LOW
    assert hist.signed_score(0xFFFFFF) == RAIL_HIGH
    assert hist.signed_score(0xFE000001) == 1


# ---------------------------------------------------------------------------
# What is counted


def event(region=0, bank=0, winner=0, scores=None, class_en=0xFF, ue=False):
    scores = tuple(scores) if scores is not None else tuple(range(0, 800, 100))
    return hist.Event(region, bank, winner, scores[winner], scores, class_en, ue)


def settings(**fields):
    fields.setdefault("enable", True)
    return hist.Settings(**fields)


def test_winner_mode_adds_one_bin():
    s = settings(base=(0, 100, 0, 0), shift=(4, 2, 0, 0))
    h = hist.Histograms()
    assert h.add(event(region=1, winner=3, class_en=0x0F), s) == hist.BINNED
    want = np.zeros_like(h.bins)
    want[1, 3, 1 + (300 - 100) // 4] = 1
    assert np.array_equal(h.bins, want)
    assert h.events == 1


def test_all_mode_adds_each_enabled_class():
    s = settings(mode=hist.MODE_ALL, base=(-1000,) * 4, shift=(5,) * 4)
    h = hist.Histograms()
    scores = (-2000, -1000, -999, 0, 500, 1000, 983, 1_000_000)
    h.add(event(region=2, winner=7, scores=scores, class_en=0b1011_1101), s)
    want = np.zeros_like(h.bins)
    for c in (0, 2, 3, 4, 5, 7):
        want[2, c, bin_by_division(scores[c], -1000, 5)] = 1
    assert np.array_equal(h.bins, want)
    assert h.events == 1


@pytest.mark.parametrize("change", ["disabled", "bank", "ue", "no_class", "clearing"])
def test_event_not_binned(change):
    s = settings(banks=0b01)
    e = event()
    clearing = False
    if change == "disabled":
        s = settings(enable=False)
    elif change == "bank":
        e = event(bank=1)
    elif change == "ue":
        e = event(ue=True)
    elif change == "no_class":
        e = event(class_en=0)
    else:
        clearing = True
    h = hist.Histograms()
    assert h.add(e, s, clearing) == hist.SKIPPED
    assert h.events == 0 and not h.bins.any() and not h.saturated


def test_bank_mask_both_and_none():
    h = hist.Histograms()
    for banks, binned in ((0b11, 2), (0b00, 0), (0b10, 1)):
        h.clear()
        for bank in (0, 1):
            h.add(event(bank=bank), settings(banks=banks))
        assert h.events == binned


# ---------------------------------------------------------------------------
# Saturation


def test_one_bin_to_its_maximum():
    width = 4
    limit = (1 << width) - 1
    h = hist.Histograms(width)
    s = settings()
    outcomes = [h.add(event(), s) for _ in range(limit)]
    assert outcomes == [hist.BINNED] * limit
    assert h.bins[0, 0, 1] == limit and h.events == limit and not h.saturated

    # The next event is not binned, whichever bin it goes to, and none after it
    assert h.add(event(winner=5), s) == hist.SATURATING
    assert h.saturated
    assert h.add(event(winner=5), s) == hist.SKIPPED
    assert h.bins.sum() == limit and h.events == limit


def test_event_count_to_its_maximum():
    width = 5
    limit = (1 << width) - 1
    h = hist.Histograms(width)
    s = settings(shift=(0,) * 4)
    for k in range(limit):
        score_set = [k] * 8
        assert h.add(event(region=k % 4, winner=k % 8, scores=score_set), s) == hist.BINNED
    assert h.events == limit and h.bins.max() < limit
    assert h.add(event(region=1, winner=1, scores=[99] * 8), s) == hist.SATURATING
    assert h.events == limit and h.bins.sum() == limit


def test_all_mode_event_is_binned_whole():
    width = 3
    h = hist.Histograms(width)
    s_all = settings(mode=hist.MODE_ALL, shift=(24,) * 4)
    s_one = settings(mode=hist.MODE_WINNER, shift=(24,) * 4)

    # Class 6 alone reaches the limit through WINNER events
    for _ in range(6):
        h.add(event(winner=6, class_en=0x40), s_one)
    h.add(event(winner=6, class_en=0x40), s_one)
    assert h.bins[0, 6].sum() == 7 and h.events == 7

    # No room in HIST_EVENTS either; widen the width to isolate the bin
    h = hist.Histograms(4)
    for _ in range(15):
        h.add(event(winner=6, class_en=0x40), s_one)
    before = h.bins.copy()
    assert h.add(event(class_en=0xFF), s_all) == hist.SATURATING
    assert np.array_equal(h.bins, before)


def test_bins_never_pass_event_count():
    rng = np.random.default_rng(21)
    for width in (3, 4, 6):
        h = hist.Histograms(width)
        s = settings(mode=int(rng.integers(0, 2)), base=(-50,) * 4, shift=(3,) * 4)
        for _ in range(300):
            scores = [int(v) for v in rng.integers(-100, 600, 8)]
            en = int(rng.integers(0, 256))
            h.add(event(region=int(rng.integers(0, 4)), winner=int(np.argmax(scores)),
                        scores=scores, class_en=en), s)
            assert h.bins.max() <= h.events <= h.limit
        assert h.saturated


def test_clear_starts_again():
    h = hist.Histograms(2)
    s = settings()
    for _ in range(5):
        h.add(event(), s)
    assert h.saturated
    h.clear()
    assert h.add(event(), s) == hist.BINNED and h.events == 1 and not h.saturated


# ---------------------------------------------------------------------------
# Tails against the decisions of the model


def test_tails_equal_passing_triggers():
    rng = np.random.default_rng(31)
    count = 4000
    events = model.make_events(count)
    events["region"] = rng.integers(0, 4, count)
    scores = rng.integers(-3000, 3000, (count, 8))
    scores[rng.random(count) < 0.01] = RAIL_HIGH
    scores[rng.random(count) < 0.01] = RAIL_LOW
    config = model.default_config()
    config["class_en"] = [0xFF, 0x3C, 0x81, 0x00]
    s = settings(base=(-2000, -1024, 0, -5000), shift=(6, 5, 4, 7))
    for r in range(4):
        for c in range(8):
            edge = int(rng.integers(1, 64))
            config["thresh"][r][c] = hist.bin_start(edge, s.base[r], s.shift[r])
    decisions = model.decisions_from_scores(scores, events, config)
    evs = hist.events_from_decisions(decisions, hist.class_enables(decisions, [config] * 2))
    h = hist.histogram(evs, s)
    tails = hist.threshold_tails(h, s, config["thresh"])
    passes = hist.pass_counts(decisions)
    for r in range(4):
        for c in range(8):
            assert tails[r][c] == passes[r][c], f"region {r} class {c}"
    assert h.events == int((events["region"] != 3).sum())
    log(f"{int(passes.sum())} passing decisions match the tails")


# ---------------------------------------------------------------------------
# Registers and timeline


def test_register_fields():
    regs = hist.Registers()
    assert regs.read(hist.HIST_CTRL, hist.Histograms()) == hist.CTRL_RESET
    assert regs.write(hist.HIST_CTRL, 0xFFFFFFFF)
    assert regs.read(hist.HIST_CTRL, hist.Histograms()) == 0x33
    regs.write(hist.HIST_PAGE, 0xFFFFFFFF)
    assert regs.page == 0x307
    regs.write(hist.HIST_BASE + 4, 0x01000000)
    assert regs.read(hist.HIST_BASE + 4, hist.Histograms()) == 0xFF000000
    regs.write(hist.HIST_BASE + 4, 0x00123456, strobe=0b0001)
    assert regs.base[1] == hist.signed_score(0x01000056)
    regs.write(hist.HIST_SHIFT + 8, 29)
    assert regs.shift[2] == 24
    assert not regs.write(hist.HIST_CTRL, hist.CTRL_CLEAR, strobe=0b0001)
    assert regs.ctrl_touches(hist.CTRL_RESET) and not regs.ctrl_touches(hist.CTRL_ENABLE)
    assert regs.ctrl_touches(hist.CTRL_ENABLE | hist.CTRL_CLEAR)


def test_timeline_windows():
    tl = hist.Timeline(reset_cycle=0)
    e = event()
    assert tl.read(hist.HIST_STATUS) == hist.STATUS_CLEARING
    tl.write(10, hist.HIST_CTRL, hist.CTRL_ENABLE | hist.CTRL_BANKS)
    assert tl.event(255, e) == hist.SKIPPED
    assert tl.event(256, e) == hist.BINNED

    # Clear and enable together: the sweep's last cycle is n + 255
    tl.write(1000, hist.HIST_CTRL, hist.CTRL_ENABLE | hist.CTRL_BANKS | hist.CTRL_CLEAR)
    assert tl.hist.events == 0
    assert tl.event(1255, e) == hist.SKIPPED
    assert tl.event(1256, e) == hist.BINNED

    # A disable applies to an event triggered in its BVALID cycle
    tl.write(1300, hist.HIST_CTRL, hist.CTRL_BANKS)
    assert tl.event(1300, e) == hist.SKIPPED
    assert tl.hist.events == 1
    assert hist.bin_increments(tl.log, 0, 0, 1, 0) == [256, 1256]


def test_pages_round_trip(tmp_path):
    h = hist.Histograms()
    rng = np.random.default_rng(41)
    h.bins[:] = rng.integers(0, 1 << 32, h.bins.shape)
    h.events = 77
    h.saturated = True
    path = tmp_path / "pages.txt"
    hist.write_pages(path, h)
    assert hist.read_pages(path) == h


# ---------------------------------------------------------------------------
# Held HIST_CTRL writes: settled exactly when every allowed BVALID gives the same bins


def held_outcomes(planned, triggers, value):
    """Histograms after the triggers for each BVALID from the planned cycle to the hold."""
    found = []
    for late in range(hist.CTRL_HOLD_CYCLES + 1):
        tl = hist.Timeline(reset_cycle=-1000)
        tl.write(-500, hist.HIST_CTRL, hist.CTRL_ENABLE | hist.CTRL_BANKS)
        items = [(t, 1, k) for k, t in enumerate(triggers)] + [(planned + late, 0, None)]
        for cycle, kind, k in sorted(items):
            if kind == 0:
                tl.write(cycle, hist.HIST_CTRL, value)
            else:
                tl.event(cycle, event(region=k % 4, winner=k % 8))
        found.append(tl.hist.copy())
    return found


HELD_VALUES = [
    hist.CTRL_BANKS,
    hist.CTRL_BANKS | hist.CTRL_CLEAR,
    hist.CTRL_ENABLE | hist.CTRL_BANKS | hist.CTRL_CLEAR,
    hist.CTRL_ENABLE | hist.CTRL_MODE | hist.CTRL_BANKS | hist.CTRL_CLEAR,
]


@pytest.mark.parametrize("value", HELD_VALUES)
def test_held_write_settled_matches_every_bvalid(value):
    rng = np.random.default_rng(97)
    assert hist.Registers().ctrl_held(hist.HIST_CTRL, value)
    checked = [0, 0]
    for _ in range(300):
        planned = 100
        count = int(rng.integers(0, 4))
        triggers = sorted({int(t) for t in rng.integers(80, 400, count)})
        outcomes = held_outcomes(planned, triggers, value)
        same = all(h == outcomes[0] for h in outcomes)
        settled = hist.held_write_settled(planned, triggers, value)
        assert settled == same, (planned, triggers, value)
        checked[int(settled)] += 1
    log(f"held HIST_CTRL 0x{value:03x}: {checked[1]} settled and {checked[0]} unsettled cases")

    # Clear with ENABLE 0 leaves nothing binned whenever it completes
    if value & hist.CTRL_ENABLE or not value & hist.CTRL_CLEAR:
        assert min(checked) > 10
    else:
        assert checked[0] == 0


def test_held_write_edges():
    # A disable: triggers from p to p + 7 are in doubt, p - 1 and p + 8 are not
    disable = hist.CTRL_BANKS
    assert hist.held_write_settled(100, [99, 108], disable)
    assert not hist.held_write_settled(100, [100], disable)
    assert not hist.held_write_settled(100, [107], disable)
    assert hist.held_write_settled(100, [100], disable, enabled_before=False)

    # A clear and enable: only the end of the sweep is in doubt
    clear = hist.CTRL_ENABLE | hist.CTRL_BANKS | hist.CTRL_CLEAR
    assert hist.held_write_settled(100, [100, 107, 355, 364], clear)
    assert not hist.held_write_settled(100, [356], clear)
    assert not hist.held_write_settled(100, [363], clear)

    # A write that keeps ENABLE and sets no CLEAR completes at once
    assert hist.held_write_settled(100, [100], hist.CTRL_ENABLE | hist.CTRL_MODE)
    regs = hist.Registers()
    assert not regs.ctrl_held(hist.HIST_CTRL, hist.CTRL_ENABLE | hist.CTRL_BANKS)
    assert not regs.ctrl_held(hist.HIST_BASE, 0)
