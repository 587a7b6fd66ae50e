# Second channel model tests

import pathlib
import subprocess
import sys

import numpy as np
import pytest

MODEL_DIR = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL_DIR))

import oph_model as model  # noqa: E402
import oph_pair as pair  # noqa: E402

ACCEPTED = model.OUTCOME_ACCEPTED
OVERRUN = model.OUTCOME_OVERRUN
REJECTED = model.OUTCOME_REJECTED
FRAMING = model.OUTCOME_FRAMING
HERE = pair.make_coord(5000, 7000)


def log(message):
    print(f"test_oph_pair: {message}", file=sys.stderr, flush=True)


def enable(cycle=0, beat=0, tol_x=0, tol_y=0, age=pair.AGE_RESET):
    return [pair.make_write(cycle, "CH2_TOL_X", tol_x), pair.make_write(cycle, "CH2_TOL_Y", tol_y),
            pair.make_write(cycle, "CH2_AGE", age),
            pair.make_write(cycle, "CH2_CTRL", pair.CTRL_ENABLE | beat << pair.CTRL_BEAT_SHIFT)]


def event(first, coord=HERE, outcome=ACCEPTED, decide=None):
    if decide is None:
        decide = first + 7 if outcome != OVERRUN else first
    return pair.MainEvent(first, decide, outcome, coord)


def record(last, coord=HERE, first=None, beats=2, features=None, invalid=0):
    first = last - 1 if first is None else first
    cycles = [first] if beats == 1 else [first] + list(range(last - beats + 2, last + 1))
    features = list(range(16)) if features is None else features
    return pair.Record(cycles, coord, features, invalid)


def ends(result):
    return [(r["end"], r["end_cycle"]) for r in result["records"]]


# ---------------------------------------------------------------------------
# Registers


def test_registers_reset_strobes_and_beat_7():
    regs = pair.Registers()
    assert (regs.ctrl, regs.tol_x, regs.tol_y, regs.age) == (0, 0, 0, 0xFFFF)
    regs.write(pair.CH2_CTRL, 0xFFFF_FFFF)
    assert regs.enable and regs.beat == 6
    assert regs.ctrl == pair.CTRL_ENABLE | 6 << 8
    regs.write(pair.CH2_CTRL, 0x0000_0300, strobe=0x1)
    assert regs.ctrl == 6 << 8
    regs.write(pair.CH2_CTRL, 0x0000_0201, strobe=0x2)
    assert regs.ctrl == 2 << 8
    regs.write(pair.CH2_TOL_X, 0xFFFF_FFFF)
    regs.write(pair.CH2_TOL_Y, 0x1234_5678, strobe=0x4)
    regs.write(pair.CH2_AGE, 0xABCD_EF01)
    assert (regs.tol_x, regs.tol_y, regs.age) == (0xFF_FFFF, 0x34_0000, 0xEF01)


def test_window_without_wrap():
    assert pair.in_window(pair.make_coord(10, 10), pair.make_coord(14, 6), 4, 4)
    assert not pair.in_window(pair.make_coord(10, 10), pair.make_coord(15, 10), 4, 4)
    assert not pair.in_window(pair.make_coord(10, 10), pair.make_coord(10, 15), 4, 4)
    assert not pair.in_window(pair.make_coord(1, 0), pair.make_coord(pair.AXIS_MASK, 0), 4, 4)
    assert pair.in_window(pair.make_coord(pair.AXIS_MASK, 0), pair.make_coord(pair.AXIS_MASK - 4,
                                                                              0), 4, 0)


# ---------------------------------------------------------------------------
# Match timing


@pytest.mark.parametrize("late,found", [(-5, True), (-1, True), (0, True), (1, True),
                                        (2, False), (3, False)])
def test_last_beat_by_f_plus_1(late, found):
    result = pair.pair([event(100)], [record(100 + late)], enable())
    assert (result["events"][0]["record"] == 0) == found
    assert result["events"][0]["matched"] == found
    assert result["events"][0]["missed"] == (not found)


def test_oldest_by_first_beat_and_duplicates():
    records = [record(40, pair.make_coord(5002, 7000)), record(50), record(60)]
    events = [event(100), event(140), event(180)]
    result = pair.pair(events, records, enable(tol_x=2))
    assert [e["record"] for e in result["events"]] == [0, 1, 2]
    assert pair.final_counters(result)["matched"] == 3


def test_selected_record_ends_at_f4_or_d1():
    # Accepted: ends at D + 1; one-beat framing error: ends at F + 4
    result = pair.pair([event(100), event(200, outcome=FRAMING, decide=200)],
                       [record(50), record(150)], enable())
    assert ends(result) == [(pair.END_MATCHED, 108), (pair.END_DISCARDED, 204)]


def test_overrun_runs_no_match_and_disabled_counts_nothing():
    result = pair.pair([event(100, outcome=OVERRUN)], [record(50)], enable(age=100))
    assert not result["events"][0]["ran"]
    assert ends(result) == [(pair.END_EXPIRED, 151)]
    result = pair.pair([event(100)], [], [])
    assert not result["events"][0]["ran"]
    assert pair.final_counters(result)["missed"] == 0


def test_dr32_framing_error_discards_its_record():
    a = pair.make_coord(100, 0)
    b = pair.make_coord(103, 0)
    events = [event(100, a, FRAMING, decide=103), event(120, b)]
    result = pair.pair(events, [record(40, a), record(50, b)], enable(tol_x=4))
    assert result["events"][0]["record"] == 0
    assert result["events"][1]["record"] == 1
    totals = pair.check_totals(result)
    assert totals["discarded"] == 1 and totals["matched"] == 1


# ---------------------------------------------------------------------------
# Expiry


@pytest.mark.parametrize("lead", [118, 119, 120, 121, 122])
def test_lead_and_age(lead):
    result = pair.pair([event(1000, decide=1060)], [record(1000 - lead)], enable(age=120))
    assert (result["events"][0]["record"] == 0) == (lead <= 120)
    totals = pair.check_totals(result)
    assert totals["expired"] == int(lead > 120)


def test_expiry_held_in_f1_to_f3():
    # A record elsewhere due in F + 2 expires in F + 4, one due in F + 5 in F + 5
    elsewhere = pair.make_coord(1, 1)
    records = [record(100 - 120 + 1, elsewhere), record(100 - 120 + 4, elsewhere)]
    result = pair.pair([event(100)], records, enable(-100, age=120))
    assert ends(result) == [(pair.END_EXPIRED, 104), (pair.END_EXPIRED, 105)]
    # Without the match it expires when due
    result = pair.pair([], records[:1], enable(-100, age=120))
    assert ends(result) == [(pair.END_EXPIRED, 102)]


def test_age_write_lowers_and_enable_clear_expires():
    records = [record(100), record(150)]
    writes = enable(age=1000) + [pair.make_write(200, "CH2_AGE", 60)]
    result = pair.pair([], records, writes)
    assert ends(result) == [(pair.END_EXPIRED, 200), (pair.END_EXPIRED, 211)]
    writes = enable(age=1000) + [pair.make_write(200, "CH2_CTRL", 0)]
    result = pair.pair([], records, writes)
    assert ends(result) == [(pair.END_EXPIRED, 200), (pair.END_EXPIRED, 200)]


def test_enable_clear_spares_the_selected_record():
    writes = enable() + [pair.make_write(101, "CH2_CTRL", 0)]
    result = pair.pair([event(100)], [record(60), record(70, pair.make_coord(9, 9))], writes)
    assert result["events"][0]["record"] == 0
    assert ends(result) == [(pair.END_MATCHED, 108), (pair.END_EXPIRED, 104)]


@pytest.mark.parametrize("offset,ran", [(-1, False), (0, False), (1, True), (7, True)])
def test_settings_taken_at_first_beat(offset, ran):
    writes = enable(beat=2) + [pair.make_write(100 + offset, "CH2_CTRL", 5 << 8)]
    result = pair.pair([event(100)], [record(60)], writes)
    info = result["events"][0]
    assert info["ran"] == ran
    if ran:
        assert info["beat"] == 2 and info["record"] == 0


# ---------------------------------------------------------------------------
# Arrival, framing and the entry limit


def test_framing_and_drops_while_arriving():
    records = [record(10, beats=1, first=10), pair.Record([20, 21, 22], HERE, [0] * 16, 0),
               pair.Record([30, 36], HERE, [0] * 16, 0)]
    writes = enable() + [pair.make_write(33, "CH2_CTRL", 0), pair.make_write(40, "CH2_CTRL", 1)]
    result = pair.pair([], records, writes)
    assert ends(result) == [(pair.END_FRAMING, 10), (pair.END_FRAMING, 21),
                            (pair.END_DROPPED, 33)]
    assert result["cause"] == [10, 21, 33]
    assert pair.cause_at(result, 12) and not pair.cause_at(result, 11)


def test_first_beat_while_disabled_holds_no_entry():
    result = pair.pair([], [record(11)], [pair.make_write(0, "CH2_CTRL", 0)])
    assert result["records"][0]["end"] == pair.END_DROPPED
    assert not result["records"][0]["entry"]


def test_entry_freed_for_the_next_cycle():
    # 32 records wait; the one an event selects ends at D + 1, a record starting then is
    # dropped and one starting a cycle later takes the entry
    coords = [pair.make_coord(1000 + 50 * k, 0) for k in range(32)]
    records = [record(2 * k + 1, coords[k]) for k in range(32)]
    decide = 300
    records += [record(decide + 2, pair.make_coord(1, 1)),
                record(decide + 4, pair.make_coord(2, 2))]
    result = pair.pair([event(200, coords[0], decide=decide)], records, enable(age=5000))
    assert result["records"][0]["end_cycle"] == decide + 1
    assert result["records"][32]["end"] == pair.END_DROPPED
    assert result["records"][33]["entry"]
    assert pair.entries_read(result, 100) == 32


@pytest.mark.parametrize("lead,drops", [(240, 0), (246, 0), (247, 3)])
def test_entry_bound_at_full_rate(lead, drops):
    events = []
    records = []
    for k in range(100):
        f = 1000 + 8 * k
        coord = pair.make_coord(100 * k + 50, 7)
        events.append(event(f, coord))
        records.append(record(f - lead, coord))
    result = pair.pair(events, records, enable(age=lead + 10))
    totals = pair.check_totals(result)
    assert totals["dropped"] == drops and totals["missed"] == drops
    assert totals["matched"] == 100 - drops
    log(f"lead {lead}: {totals}")


def test_counters_visible_two_cycles_after():
    result = pair.pair([event(100)], [record(60)], enable())
    assert pair.counters_at(result, 109)["matched"] == 0
    assert pair.counters_at(result, 110)["matched"] == 1


def clear(cycle, name, strobe=0xF):
    return pair.make_write(cycle, pair.COUNT_CLEAR, 1 << pair.COUNTER_INDEX[name], strobe)


def test_matched_wraps_and_the_others_saturate():
    limit = pair.COUNTER_MAX
    assert pair.counter_step("matched", limit - 1) == limit
    assert pair.counter_step("matched", limit) == 0
    assert pair.counter_step("matched", limit, 3) == 2
    for name in pair.COUNTER_NAMES[1:]:
        assert pair.counter_step(name, limit - 1) == limit
        assert pair.counter_step(name, limit) == limit
        assert pair.counter_step(name, limit - 3, 5) == limit


def test_counter_from_a_deposit_past_its_limit():
    events = [event(100 + 40 * k, pair.make_coord(100 * k, 0)) for k in range(3)]
    records = [record(60 + 40 * k, pair.make_coord(100 * k, 0)) for k in range(3)]
    result = pair.pair(events, records, enable())
    start = pair.COUNTER_MAX - 1
    values = [pair.counter_value(result, "matched", 110 + 40 * k, start, since=50)
              for k in range(3)]
    assert values == [pair.COUNTER_MAX, 0, 1]
    assert pair.counter_value(result, "matched", 109, start, since=50) == start

    # Counts that showed before the deposit are not added again
    assert pair.counter_value(result, "matched", 200, start, since=150) == pair.COUNTER_MAX


def test_several_expiries_in_one_cycle_saturate():
    records = [record(11 + 2 * k, pair.make_coord(100 * k, 0)) for k in range(5)]
    writes = enable(age=1000) + [pair.make_write(60, "CH2_CTRL", 0)]
    result = pair.pair([], records, writes)
    assert result["counts"]["expired"] == [60] * 5
    start = pair.COUNTER_MAX - 2
    assert pair.counter_value(result, "expired", 61, start, since=0) == start
    assert pair.counter_value(result, "expired", 62, start, since=0) == pair.COUNTER_MAX


@pytest.mark.parametrize("offset,after", [(-1, 1), (0, 1), (1, 0)])
def test_clear_at_the_limit_around_an_increment(offset, after):
    # The increment happens at D + 1 = 108 and shows at 110
    result = pair.pair([event(100)], [record(60)], enable())
    assert result["counts"]["matched"] == [108]
    writes = [clear(110 + offset, "matched"), clear(110 + offset, "missed")]
    value = pair.counter_value(result, "matched", 120, pair.COUNTER_MAX, since=50, writes=writes)
    assert value == after
    assert pair.counter_value(result, "missed", 120, pair.COUNTER_MAX, since=50,
                              writes=writes) == 0


def test_clear_takes_its_own_bit_and_byte():
    result = pair.pair([event(100)], [record(60)], enable())
    limit = pair.COUNTER_MAX
    assert pair.counter_value(result, "matched", 120, limit, 50, [clear(105, "missed")]) == 0
    assert pair.counter_value(result, "matched", 120, limit, 50,
                              [clear(105, "matched", strobe=0xB)]) == 0
    assert pair.counter_value(result, "matched", 120, 7, 50,
                              [clear(105, "matched", strobe=0xB)]) == 8
    assert pair.counter_value(result, "matched", 120, 7, 50, [clear(105, "matched")]) == 1


# ---------------------------------------------------------------------------
# Merge, file and command line


def test_merge_replaces_two_beats_or_marks_them_invalid():
    events = model.random_events(3, 2)
    events["coord"] = [HERE, pair.make_coord(1, 1)]
    events["invalid"] = 0
    features = [-(k + 1) * 100 for k in range(16)]
    records = [record(60, features=features, invalid=0x8001)]
    result = pair.pair([event(100), event(200, pair.make_coord(1, 1))], records, enable(beat=3))
    merged = pair.merge(events, records, result)
    assert list(merged["feature"][0][24:40]) == features
    assert int(merged["invalid"][0]) == 0x8001 << 24
    assert list(merged["feature"][0][:24]) == list(events["feature"][0][:24])
    assert int(merged["invalid"][1]) == 0xFFFF << 24
    assert list(pair.matched_flags(result)) == [1, 0]


def test_record_file_round_trip(tmp_path):
    events = model.random_events(5, 50)
    main, records, writes = pair.draw_records(5, events, lead=30, missing=0.2)
    path = tmp_path / "ch2.txt"
    pair.write_record_file(path, main, records, writes)
    main2, records2, writes2 = pair.read_record_file(path)
    assert [(e.first, e.decide, e.outcome) for e in main2] == \
        [(e.first, e.decide, e.outcome) for e in main]
    assert records2 == records and writes2 == writes
    result = pair.pair(pair.with_coords(main2, events), records2, writes2)
    totals = pair.check_totals(result)
    assert totals["matched"] == len(records) and totals["missed"] == 50 - len(records)


def test_merge_command_and_xcheck(tmp_path):
    import onnxruntime  # noqa: F401
    ens = model.random_ensemble(11, num_lanes=2)
    ens_path = tmp_path / "ens.json"
    model.save_ensemble(ens, ens_path)
    events = model.random_events(12, 120, ens)
    events_path = tmp_path / "ev.bin"
    model.write_events(events_path, events)
    records_path = tmp_path / "ch2.txt"
    merged_path = tmp_path / "merged.bin"
    run = [sys.executable, str(MODEL_DIR / "oph_pair.py")]
    subprocess.run(run + ["draw", "--events", str(events_path), "--seed", "3", "--out",
                          str(records_path)], check=True)
    done = subprocess.run(run + ["merge", "--events", str(events_path), "--records",
                                 str(records_path), "--out", str(merged_path)],
                          check=True, capture_output=True, text=True)
    assert "matched" in done.stdout
    merged = model.read_events(merged_path)
    assert not np.array_equal(merged["feature"], events["feature"])
    done = subprocess.run([sys.executable, str(MODEL_DIR / "oph_model.py"), "xcheck",
                           "--ensemble", str(ens_path), "--events", str(merged_path), "--lanes",
                           "2"], capture_output=True, text=True)
    assert done.returncode == 0, done.stdout + done.stderr
    assert "120 events, 0 differ" in done.stdout
