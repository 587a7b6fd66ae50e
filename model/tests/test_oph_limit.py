# Trigger limit model tests

import pathlib
import sys

import numpy as np
import pytest

MODEL_DIR = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL_DIR))

import oph_limit as limit  # noqa: E402
import oph_model as model  # noqa: E402

W = limit.Write


def log(message):
    print(f"test_oph_limit: {message}", file=sys.stderr, flush=True)


def ctrl(cycle, mask):
    return W(cycle, limit.LIMIT_CTRL, mask)


def period(cycle, bucket, value):
    return W(cycle, limit.period_address(bucket), value)


def burst(cycle, bucket, value):
    return W(cycle, limit.burst_address(bucket), value)


def run(triggers, writes, classes=None, passed=None, regions=None, banks=None, end=None,
        limits=None):
    """Decisions of class 0 in region 0 of bank 0 that all pass unless told otherwise."""
    count = len(triggers)
    limits = limit.Limits() if limits is None else limits
    result = limits.run(triggers,
                        [1] * count if passed is None else passed,
                        [0] * count if banks is None else banks,
                        [0] * count if regions is None else regions,
                        [0] * count if classes is None else classes,
                        writes, end)
    return limits, result


# ---------------------------------------------------------------------------
# Rules of Bucket state and Limiting, one case each


def test_map_words():
    assert limit.map_targets(limit.MAP_RESET) == list(range(8))
    targets = [3, None, 0, 7, None, 1, 1, 2]
    assert limit.map_targets(limit.map_value(targets)) == targets
    assert limit.map_value([None] * 8) == 0x88888888
    assert limit.map_address(1, 3) == 0x400 + 0x160 + 12
    assert limit.count_address(7) == 0x0C4
    assert limit.level_address(2) == 0xA68


def test_enable_fills_and_tokens_follow_the_period():
    # Enabled in cycle 10 with burst 2 and period 50: LEVEL(11) = 2, tokens due at 60, 110
    writes = [period(0, 0, 50), burst(2, 0, 2), ctrl(10, 0x01)]
    triggers = [11, 12, 13, 14, 62, 112]
    limits, result = run(triggers, writes, end=200)

    # The decision that reads in cycle 10 sees the bucket disabled
    assert result["limited"].tolist() == [False, False, False, True, False, False]
    assert result["took"].tolist() == [False, True, True, False, True, True]
    assert limits.level_at(0, 10) == 0
    assert limits.level_at(0, 11) == 2
    assert limits.level_at(0, 12) == 1
    assert limits.level_at(0, 13) == 0
    assert limits.level_at(0, 60) == 0
    assert limits.level_at(0, 61) == 1 and limits.level_at(0, 62) == 0
    assert limits.level_at(0, 111) == 1 and limits.level_at(0, 112) == 0
    assert limits.level_at(0, 161) == 1
    assert limits.count_at(0, 14) == 0 and limits.count_at(0, 15) == 1
    assert limits.cause_at(14) == 0 and limits.cause_at(15) == 1


def test_add_and_take_in_one_cycle_leave_level():
    writes = [period(0, 0, 20), burst(1, 0, 3), ctrl(2, 0x01)]
    limits, result = run([23], writes, end=40)
    # Token due at 22, the decision reads in 22 with LEVEL 3 at the burst: no add, one take
    assert limits.level_at(0, 22) == 3 and limits.level_at(0, 23) == 2
    limits, result = run([23, 24], [period(0, 0, 20), burst(1, 0, 3), ctrl(2, 0x01)], end=40)
    limits, result = run([13, 23], [period(0, 0, 20), burst(1, 0, 3), ctrl(2, 0x01)], end=40)
    # LEVEL 2 after the take in 12; the token in 22 and the take in 22 cancel
    assert limits.level_at(0, 13) == 2
    assert limits.level_at(0, 23) == 2
    assert result["took"].all()


def test_burst_written_in_a_token_cycle():
    # LEVEL 4 below a burst of 10; BURST = 4 lands in the cycle a token is due
    writes = [period(0, 0, 100), burst(1, 0, 4), ctrl(2, 0x01), burst(3, 0, 10)]
    limits, _ = run([], writes + [burst(102, 0, 4)], end=1000)
    assert limits.level_at(0, 102) == 4
    assert limits.level_at(0, 103) == 4
    assert max(v for _, v in limits.levels[0].changes()) == 4

    # Burst below LEVEL lowers it; a later larger burst lets tokens add again
    limits, _ = run([], [period(0, 0, 10), burst(1, 0, 6), ctrl(2, 0x01), burst(5, 0, 2),
                         burst(20, 0, 5)], end=60)
    assert limits.level_at(0, 5) == 6 and limits.level_at(0, 6) == 2
    assert limits.level_at(0, 22) == 2 and limits.level_at(0, 23) == 3
    assert limits.level_at(0, 43) == 5 and limits.level_at(0, 53) == 5


def test_period_rewrite_never_delays():
    # Tokens of period 40 from an enable in cycle 5: due at 45, 85, 125, ...
    base = [period(0, 0, 40), burst(1, 0, 1), ctrl(5, 0x01)]
    # Drain the bucket, then rewrite the same period every 30 cycles
    rewrites = [period(c, 0, 40) for c in range(30, 400, 30)]
    triggers = [7] + [47 + 40 * k for k in range(9)]
    limits, result = run(triggers, base + rewrites, end=500)
    assert result["took"].all(), "every token of the schedule must arrive"

    # A larger period keeps the remaining cycles: written at 60 with the token due at 85
    limits, _ = run([7, 47], base + [period(60, 0, 1000)], end=1200)
    assert limits.level_at(0, 85) == 0 and limits.level_at(0, 86) == 1
    limits, _ = run([7, 47, 87], base + [period(60, 0, 1000)], end=1200)
    assert limits.level_at(0, 1085) == 0 and limits.level_at(0, 1086) == 1

    # A smaller period shortens the wait: written at 60, due at 60 + 10
    limits, _ = run([7, 47], base + [period(60, 0, 10)], end=200)
    assert limits.level_at(0, 70) == 0 and limits.level_at(0, 71) == 1

    # A token due in the write's cycle is already given, and the next stays at 85
    limits, _ = run([7], base + [period(45, 0, 100)], end=400)
    assert limits.level_at(0, 46) == 1
    limits, _ = run([7, 47, 87], base + [period(45, 0, 100)], end=400)
    assert limits.level_at(0, 86) == 1 and limits.level_at(0, 88) == 0
    assert limits.level_at(0, 185) == 0 and limits.level_at(0, 186) == 1


def test_period_zero_and_burst_zero():
    # Period 0 gives exactly the burst per enable
    limits, result = run([20 + 8 * k for k in range(10)],
                         [burst(0, 3, 4), ctrl(1, 0x08)], classes=[3] * 10, end=2000)
    assert result["took"].sum() == 4 and result["limited"].sum() == 6
    assert limits.count_at(3, 2000) == 6

    # Period 0 written stops the tokens, a period again starts them from the write
    limits, result = run([], [period(0, 0, 10), ctrl(1, 0x01), burst(2, 0, 9), period(25, 0, 0),
                              period(100, 0, 7)], end=130)
    assert limits.level_at(0, 22) == 2 and limits.level_at(0, 100) == 2
    assert limits.level_at(0, 107) == 2 and limits.level_at(0, 108) == 3

    # Burst 0 limits every passing decision and the tokens never add
    limits, result = run([10 + 8 * k for k in range(20)], [period(0, 5, 1), ctrl(1, 0x20)],
                         classes=[5] * 20, end=400)
    assert result["limited"].all()
    assert all(v == 0 for _, v in limits.levels[5].changes())


def test_disable_meets_a_decision():
    writes = [burst(0, 0, 2), ctrl(1, 0x01), ctrl(30, 0x00)]
    # Reads at 29 and 30 see the bucket enabled, the one at 31 disabled
    limits, result = run([30, 31, 32], writes, end=40)
    assert result["took"].tolist() == [True, True, False]
    assert not result["limited"].any()
    assert limits.level_at(0, 31) == 0
    writes = [burst(0, 0, 1), ctrl(1, 0x01), ctrl(30, 0x00)]
    limits, result = run([20, 31, 32], writes, end=40)
    # LEVEL(30) is 0: the decision reading in the disable's cycle is limited
    assert result["limited"].tolist() == [False, True, False]


def test_enable_of_an_enabled_bucket_changes_nothing():
    writes = [period(0, 2, 30), burst(1, 2, 3), ctrl(2, 0x04), ctrl(20, 0x04)]
    limits, result = run([10, 11, 34], writes, classes=[2, 2, 2], end=100)
    assert limits.level_at(0 + 2, 12) == 1
    assert limits.level_at(2, 21) == 1
    # Token due at 32, still on the schedule of the first enable
    assert limits.level_at(2, 33) == 2


def test_decisions_that_never_take():
    writes = [burst(0, 1, 5), ctrl(1, 0x02)]
    # Not passing, class mapped to a disabled bucket, a class with no bucket
    nomap = [limit.map_value([0, None, 2, 3, 4, 5, 6, 7])]
    limits = limit.Limits()
    limits.preset(limit.map_address(0, 1), nomap[0])
    limits, result = run([10, 18, 26], writes, classes=[1, 0, 1], passed=[0, 1, 1],
                         regions=[0, 0, 1], end=40, limits=limits)
    assert not result["took"].any() and not result["limited"].any()
    assert result["bucket"].tolist() == [1, 0, -1]
    assert limits.level_at(1, 40) == 5


def test_map_of_the_decision_bank_and_region():
    # Region 2's class 3 goes to bucket 6, bank 1 maps class 3 to no bucket
    limits = limit.Limits()
    limits.preset(limit.map_address(0, 2), limit.map_value([0, 1, 2, 6, 4, 5, 6, 7]))
    limits.preset(limit.map_address(1, 0), limit.map_value([0, 1, 2, None, 4, 5, 6, 7]))
    writes = [burst(0, 3, 0), ctrl(1, 0x08)]
    limits, result = run([10, 18, 26], writes, classes=[3, 3, 3], regions=[0, 2, 0],
                         banks=[0, 0, 1], end=40, limits=limits)
    assert result["bucket"].tolist() == [3, 6, -1]
    assert result["limited"].tolist() == [True, False, False]


def test_map_write_settles_after_8_cycles():
    remap = W(100, limit.map_address(0, 0), limit.map_value([5, 1, 2, 3, 4, 5, 6, 7]))
    writes = [burst(0, 0, 0), burst(0, 5, 100), ctrl(1, 0x21), remap]
    limits, result = run([99, 108], writes, end=200)
    assert result["bucket"].tolist() == [0, 5]
    assert result["limited"].tolist() == [True, False]
    for trigger in range(100, 108):
        with pytest.raises(limit.AmbiguousDecision):
            run([trigger], writes, end=200)

    # A decision that does not pass, or whose class the write leaves alone, is not ambiguous
    run([104], writes, passed=[0], end=200)
    run([104], writes, classes=[1], end=200)


def test_reads_one_per_cycle_and_in_order():
    with pytest.raises(ValueError):
        run([10, 10], [])
    limits, _ = run([10], [], end=20)
    with pytest.raises(ValueError):
        limits.run([15], [1], [0], [0], [0])
    with pytest.raises(ValueError):
        limits.level_at(0, 21)


def test_cause_and_its_clear():
    writes = [burst(0, 0, 0), ctrl(1, 0x01), W(40, limit.IRQ_STATUS, 1 << limit.IRQ_LIMIT),
              W(60, limit.IRQ_STATUS, 1 << limit.IRQ_LIMIT)]
    # Limited decisions counted from T + 1 = 21 and 61; the second one meets the second clear
    limits, result = run([20, 60], writes, end=100)
    assert result["limited"].all()
    assert limits.cause_at(20) == 0 and limits.cause_at(21) == 1
    assert limits.cause_at(39) == 1 and limits.cause_at(40) == 0
    assert limits.cause_at(61) == 1 and limits.cause_at(99) == 1


def test_limit_decisions_on_model_decisions():
    ens = model.random_ensemble(5, num_lanes=2)
    events = model.random_events(6, 40, ens)
    config = model.default_config()
    config["code"] = [[c + 1 for c in range(8)] for _ in range(4)]
    config["thresh"] = [[-(1 << 24)] * 8 for _ in range(4)]
    decisions = model.expect(ens, events, config, 2)
    assert decisions["pass"].all()
    triggers = 100 + 8 * np.arange(40)
    writes = [burst(0, b, 1) for b in range(8)] + [ctrl(1, 0xFF)]
    limited, limits, result = limit.limit_decisions(decisions, triggers, writes, end_cycle=600)
    first = {}
    for k, d in enumerate(limited):
        bucket = int(d["class"])
        if bucket not in first:
            first[bucket] = k
            assert d["pass"] and not d["limited"] and d["code"] == bucket + 1
        else:
            assert not d["pass"] and d["limited"] and d["code"] == 0
        assert d["score"] == decisions[k]["score"]
    beat0 = model.record_beats(limited[-1])[0]
    assert beat0 >> 95 & 1 == int(limited[-1]["limited"])
    assert beat0 >> 92 & 1 == int(limited[-1]["pass"])
    assert sum(limits.count_at(b, 600) for b in range(8)) == int(limited["limited"].sum())


# ---------------------------------------------------------------------------
# The model against a plain cycle-by-cycle reference with a down-counter per bucket


class CounterReference:
    """Every cycle in turn, with the period counter of a bucket kept as cycles to run."""

    def __init__(self):
        self.enabled = [0] * 8
        self.period = [0] * 8
        self.burst = [0] * 8
        self.level = [0] * 8
        self.remaining = [None] * 8

    def cycle(self, t, writes, decision):
        due = [self.enabled[b] and self.remaining[b] == 0 for b in range(8)]
        outcome = None
        take = [0] * 8
        if decision is not None:
            passed, bucket = decision
            if passed and bucket is not None and self.enabled[bucket]:
                if self.level[bucket] > 0:
                    take[bucket] = 1
                    outcome = "took"
                else:
                    outcome = "limited"
        add = [int(due[b] and self.level[b] < self.burst[b]) for b in range(8)]

        # Counters move on, then the writes of this cycle
        for b in range(8):
            if self.remaining[b] is not None:
                self.remaining[b] = self.period[b] - 1 if due[b] else self.remaining[b] - 1
        enabled = list(self.enabled)
        burst_next = list(self.burst)
        for address, data in writes:
            if address == limit.LIMIT_CTRL:
                enabled = [data >> b & 1 for b in range(8)]
            elif limit.LIMIT_BURST <= address < limit.LIMIT_BURST + 32:
                burst_next[(address - limit.LIMIT_BURST) // 4] = data & 0xFFFF
            elif limit.LIMIT_PERIOD <= address < limit.LIMIT_PERIOD + 32:
                b = (address - limit.LIMIT_PERIOD) // 4
                if self.enabled[b]:
                    if data == 0:
                        self.remaining[b] = None
                    elif self.remaining[b] is None:
                        self.remaining[b] = data - 1
                    else:
                        self.remaining[b] = min(self.remaining[b] + 1, data) - 1
                self.period[b] = data
        for b in range(8):
            if not enabled[b]:
                self.level[b] = 0
                self.remaining[b] = None
            elif not self.enabled[b]:
                self.level[b] = burst_next[b]
                self.remaining[b] = self.period[b] - 1 if self.period[b] else None
            else:
                self.level[b] = min(self.level[b] + add[b] - take[b], burst_next[b])
        self.enabled = enabled
        self.burst = burst_next
        return outcome


@pytest.mark.parametrize("seed", range(12))
def test_random_against_counter_reference(seed):
    rng = np.random.default_rng(seed)
    length = 3000
    writes = []
    cycle = 0
    while cycle < length:
        cycle += int(rng.integers(1, 60))
        kind = int(rng.integers(0, 3))
        b = int(rng.integers(0, 8))
        if kind == 0:
            data = int(rng.integers(0, 256))
            address = limit.LIMIT_CTRL
        elif kind == 1:
            data = int(rng.choice([0, 1, 2, int(rng.integers(1, 120))]))
            address = limit.period_address(b)
        else:
            data = int(rng.choice([0, 1, int(rng.integers(0, 12)), 0x1_0003]))
            address = limit.burst_address(b)
        writes.append(W(cycle, address, data))
    triggers = np.sort(rng.choice(np.arange(10, length), size=length // 9, replace=False))
    classes = rng.integers(0, 8, len(triggers))
    passed = rng.random(len(triggers)) < 0.8
    limits, result = run(triggers, writes, classes=classes, passed=passed, end=length + 5)

    reference = CounterReference()
    by_cycle = {}
    for w in writes:
        by_cycle.setdefault(w.cycle, []).append((w.address, w.data))
    reads = {int(t) - 1: k for k, t in enumerate(triggers)}
    mismatches = 0
    for t in range(0, length + 4):
        k = reads.get(t)
        decision = None if k is None else (bool(passed[k]), int(classes[k]))
        outcome = reference.cycle(t, by_cycle.get(t, []), decision)
        if k is not None:
            assert (outcome == "limited") == bool(result["limited"][k]), f"decision {k} at {t}"
            assert (outcome == "took") == bool(result["took"][k]), f"decision {k} at {t}"
        for b in range(8):
            if limits.level_at(b, t + 1) != reference.level[b]:
                mismatches += 1
        assert all(reference.level[b] <= reference.burst[b] for b in range(8))
    assert mismatches == 0
    log(f"seed {seed}: {len(writes)} writes, {len(triggers)} decisions, "
        f"{int(result['took'].sum())} took, {int(result['limited'].sum())} limited")
