# Error correction tests of the reference model

import itertools
import pathlib
import subprocess
import sys

import numpy as np
import pytest

MODEL_DIR = pathlib.Path(__file__).resolve().parents[1]
ROOT = MODEL_DIR.parent
sys.path.insert(0, str(MODEL_DIR))

import oph_model as model  # noqa: E402

NODE = model.NODE_DATA_W
LEAF = model.LEAF_DATA_W
WIDTHS = (NODE, LEAF)


def log(message):
    print(f"test_oph_ecc: {message}", file=sys.stderr, flush=True)


def data_words(width, count=40, seed=5):
    rng = np.random.default_rng(seed + width)
    words = [0, (1 << width) - 1] + [1 << bit for bit in range(width)]
    return words + [int(v) for v in rng.integers(0, 1 << width, count)]


def weight(value):
    return bin(value).count("1")


# ---------------------------------------------------------------------------
# Code


def test_columns_are_distinct_odd_and_not_single():
    for width in WIDTHS:
        columns = model.ecc_columns(width)
        assert len(set(columns)) == width
        assert all(weight(c) in (3, 5) for c in columns)
    assert model.ecc_columns(LEAF) == model.ecc_columns(NODE)[:LEAF]


def test_leaf_rows_are_node_rows_below_bit_16():
    for node_row, leaf_row in zip(model.ECC_NODE_ROWS, model.ECC_LEAF_ROWS):
        assert tuple(b for b in node_row if b < LEAF) == leaf_row


def test_node_worked_example():
    # Threshold 0x1234, feature 42, default-left 1 set data bits 2 4 5 9 12 17 19 21 22.
    # Their count in rows 0 to 5 is 6 4 6 4 5 6, so only check bit 4 is 1.
    data = 0x1234 | 42 << 16 | 1 << 22
    assert data == 0x6A1234
    assert model.ecc_encode(data) == 0x10
    stored = model.ecc_store(data)
    assert stored == 0x86A1234

    # Data bit 12 is covered by check bits 1, 2 and 5
    assert model.ecc_decode(stored ^ 1 << 12) == (model.ECC_CORRECTED, 0x26, data)

    # Check bit 4 is stored word bit 27
    assert model.ecc_decode(stored ^ 1 << 27) == (model.ECC_CORRECTED, 0x10, data)

    # Data bits 2 and 12: columns 0x13 and 0x26 give 0x35, and the data is used as stored
    assert model.ecc_decode(stored ^ 1 << 2 ^ 1 << 12) == (model.ECC_UNCORRECTABLE, 0x35,
                                                           0x6A0230)


def test_leaf_worked_example():
    # Leaf -2 sets bits 1 to 15: 9 9 6 7 7 7 in rows 0 to 5, so the check bits are 0x3B
    assert model.ecc_encode(0xFFFE, LEAF) == 0x3B
    stored = model.ecc_store(0xFFFE, LEAF)
    assert stored == 0x3BFFFE
    assert model.ecc_decode(stored, LEAF) == (model.ECC_CLEAN, 0, 0xFFFE)

    # Check bits 2, 3 and 4 give the column of node data bit 16: a UE in a leaf word and a
    # (wrong) correction of bit 16 in a node word
    error = 0b011100 << LEAF
    assert model.ecc_decode(stored ^ error, LEAF) == (model.ECC_UNCORRECTABLE, 0x1C, 0xFFFE)
    node = model.ecc_store(0xFFFE)
    assert model.ecc_decode(node ^ 0b011100 << NODE) == (model.ECC_CORRECTED, 0x1C,
                                                         0xFFFE | 1 << 16)


def test_syndrome_classes():
    for width, corrected in ((NODE, 23 + 6), (LEAF, 16 + 6)):
        status = [model.ecc_classify(s, width) for s in range(64)]
        assert status.count(model.ECC_CLEAN) == 1
        assert status.count(model.ECC_CORRECTED) == corrected
        assert status.count(model.ECC_UNCORRECTABLE) == 64 - 1 - corrected
        for syndrome in range(64):
            mask = model.ecc_flip_mask(syndrome, width)
            assert mask < 1 << width
            if mask:
                assert model.ecc_column(mask.bit_length() - 1, width) == syndrome
    for syndrome in (model.ecc_column(bit) for bit in range(16, 23)):
        assert model.ecc_classify(syndrome, LEAF) == model.ECC_UNCORRECTABLE
        assert model.ecc_flip_mask(syndrome, LEAF) == 0


@pytest.mark.parametrize("width", WIDTHS)
def test_every_single_bit_error_is_corrected(width):
    log(f"single-bit errors of {width}-bit data")
    for data in data_words(width):
        stored = model.ecc_store(data, width)
        for bit in range(width + model.ECC_CHECK_W):
            status, syndrome, used = model.ecc_decode(stored ^ 1 << bit, width)
            assert status == model.ECC_CORRECTED
            assert used == data
            if bit < width:
                assert syndrome == model.ecc_column(bit, width)
            else:
                assert syndrome == 1 << (bit - width)


@pytest.mark.parametrize("width", WIDTHS)
def test_every_double_bit_error_is_uncorrectable(width):
    log(f"double-bit errors of {width}-bit data")
    bits = width + model.ECC_CHECK_W
    for data in data_words(width):
        stored = model.ecc_store(data, width)
        for a, b in itertools.combinations(range(bits), 2):
            received = stored ^ 1 << a ^ 1 << b
            status, syndrome, used = model.ecc_decode(received, width)
            assert status == model.ECC_UNCORRECTABLE
            assert syndrome != 0 and weight(syndrome) % 2 == 0
            assert used == received & ((1 << width) - 1)


@pytest.mark.parametrize("width", WIDTHS)
def test_check_bit_errors(width):
    for data in data_words(width, 8):
        stored = model.ecc_store(data, width)
        for j in range(model.ECC_CHECK_W):
            assert model.ecc_decode(stored ^ 1 << (width + j), width) == (
                model.ECC_CORRECTED, 1 << j, data)
        for i, j in itertools.combinations(range(model.ECC_CHECK_W), 2):
            error = (1 << i | 1 << j) << width
            assert model.ecc_decode(stored ^ error, width) == (
                model.ECC_UNCORRECTABLE, 1 << i | 1 << j, data)


@pytest.mark.parametrize("width", WIDTHS)
def test_array_decode_matches_scalar(width):
    rng = np.random.default_rng(3)
    words = rng.integers(0, 1 << (width + model.ECC_CHECK_W), 3000)
    status, syndrome, data = model.ecc_decode_array(words, width)
    for i, word in enumerate(words):
        assert (int(status[i]), int(syndrome[i]), int(data[i])) == model.ecc_decode(int(word),
                                                                                    width)
    data_only = words & ((1 << width) - 1)
    assert [int(v) for v in model.ecc_encode_array(data_only, width)] == [
        model.ecc_encode(int(v), width) for v in data_only]


def test_encode_refuses_wide_data():
    with pytest.raises(ValueError):
        model.ecc_encode(1 << LEAF, LEAF)
    with pytest.raises(ValueError):
        model.ecc_split(1 << 29)


def test_ecc_vectors_cover_every_pattern(tmp_path):
    path = tmp_path / "vectors.txt"
    count = model.write_ecc_vectors(path, seed=4, words=40)
    lines = path.read_text().splitlines()
    assert int(lines[0]) == count == len(lines) - 1
    seen = {}
    syndromes = {NODE: set(), LEAF: set()}
    for line in lines[1:]:
        kind, width, stored, error, syndrome, status, flip, corrected = (
            int(v, 16) for v in line.split())
        if kind == 1:
            syndromes[width].add(syndrome)
            assert status == model.ecc_classify(syndrome, width)
            assert flip == model.ecc_flip_mask(syndrome, width)
            continue
        data, check = model.ecc_split(stored, width)
        assert check == model.ecc_encode(data, width)
        assert (status, syndrome, corrected) == model.ecc_decode(stored ^ error, width)
        assert corrected == ((stored ^ error) & ((1 << width) - 1)) ^ flip
        seen.setdefault((width, stored), set()).add(error)
    for width in WIDTHS:
        assert syndromes[width] == set(range(64))
        bits = width + model.ECC_CHECK_W
        words = [key for key in seen if key[0] == width]
        assert len(words) >= 38
        assert (width, model.ecc_store(0, width)) in seen
        assert (width, model.ecc_store((1 << width) - 1, width)) in seen
        for key in words:
            errors = seen[key]
            assert all(1 << b in errors for b in range(bits))
            assert all(1 << a | 1 << b in errors for a, b in itertools.combinations(range(bits), 2))
            assert 0 in errors


# ---------------------------------------------------------------------------
# Stored memories


def small_model(seed=11, lanes=2):
    ens = model.random_ensemble(seed, num_lanes=lanes, depth_min=7, depth_max=7,
                                disabled_fraction=0.0)
    return ens, model.random_events(seed, 200, ens, threshold_hit_fraction=0.0)


def test_stored_memories_layout():
    ens, _ = small_model()
    arrays = model.model_arrays(ens, 2)
    memories = model.stored_memories(ens, 2)
    assert [m.shape for m in memories] == [(2, model.memory_depth(k)) for k in range(8)]
    assert memories[7].shape == (2, 2048)
    for lane, slot, k, path in ((0, 0, 0, 0), (1, 5, 3, 6), (1, 15, 6, 63), (0, 9, 6, 17)):
        node = (1 << k) - 1 + path
        word = int(memories[k][lane, slot * (1 << k) + path])
        data = (int(arrays["threshold"][lane, slot, node]) & 0xFFFF
                | int(arrays["feature"][lane, slot, node]) << 16
                | int(arrays["default_left"][lane, slot, node]) << 22)
        assert word == model.ecc_store(data)
        assert model.memory_slot(k, slot * (1 << k) + path) == slot
    word = int(memories[7][1, 3 * 128 + 77])
    assert word == model.ecc_store(int(arrays["leaf"][1, 3, 77]) & 0xFFFF, LEAF)

    # An image gives the same words
    image = model.pack(ens, 2)
    from_image = model.stored_memories(image, 2)
    assert all(np.array_equal(a, b) for a, b in zip(memories, from_image))


def test_model_memories_flip_and_decode():
    ens, _ = small_model()
    memories = model.ModelMemories(2)
    memories.load(1, ens)
    before = memories.read(0, 1, 1, 4, 100)
    memories.apply(model.ErrorFlip(0, 1, 1, 4, 100, 3))
    assert memories.read(0, 1, 1, 4, 100) == before ^ 8
    assert memories.read(1, 1, 1, 4, 100) == before
    status, syndrome, data = memories.decode(0, 1, 1, 4, 100)
    assert status == model.ECC_CORRECTED and syndrome == model.ecc_column(3)
    assert data == before & ((1 << NODE) - 1)
    with pytest.raises(ValueError):
        memories.read(0, 0, 0, 0, 0)


def test_read_addresses_follow_the_walk():
    ens, events = small_model()
    addresses = model.read_addresses(ens, events[:20], 2)
    assert addresses.shape == (20, 2, 16, 8)
    for k in range(7):
        assert ((addresses[:, :, :, k] >> k) == np.arange(16)[None, None, :]).all()
    assert ((addresses[:, :, :, 7] >> 7) == np.arange(16)[None, None, :]).all()
    assert ((addresses[:, :, :, 1] & 1) == (addresses[:, :, :, 7] >> 6 & 1)).all()


def test_clean_stored_walk_matches_the_model_walk():
    ens, events = small_model(13)
    arrays = model.model_arrays(ens, 2)
    memories = model.ModelMemories(2)
    memories.load(0, ens)
    addresses = model.read_addresses(ens, events, 2)
    words = model.feature_words(events)
    for lane in range(2):
        for slot in range(16):
            tree = memories.tree_words(0, 0, lane, slot)
            leaf, status, _, address = model._walk_stored_tree(tree, words, slot)
            assert (status == model.ECC_CLEAN).all()
            assert np.array_equal(address, addresses[:, lane, slot, :])
            assert np.array_equal(leaf, arrays["leaf"][lane, slot][address[:, 7] - slot * 128])


# ---------------------------------------------------------------------------
# Decisions with errors


def expect_plan(ens, events, plan, config=None, **options):
    return model.expect_with_errors([(ens, config)] * 2, events, plan, num_lanes=2, **options)


def test_no_plan_equals_expect():
    ens, events = small_model()
    config = model.default_config()
    decisions, reports = expect_plan(ens, events, [])
    assert reports.size == 0
    assert np.array_equal(decisions, model.expect(ens, events, config, 2))


def test_single_bit_errors_change_no_decision():
    ens, events = small_model()
    clean = model.expect(ens, events, None, 2)
    addresses = model.read_addresses(ens, events, 2)

    # Event 10 runs on engine 0: one flip in every memory it reads in lane 1, slot 4
    target = 10
    plan = []
    for memory in range(8):
        width = model.memory_word_width(memory)
        bit = (3 * memory + 5) % width
        plan.append(model.ErrorFlip(0, 0, 1, memory, int(addresses[target, 1, 4, memory]), bit))
    decisions, reports = expect_plan(ens, events, plan)
    assert np.array_equal(decisions["scores"], clean["scores"])
    assert np.array_equal(decisions["class"], clean["class"])
    assert decisions["parity_err"].sum() == 0
    assert decisions["corrected"][target] == 1
    assert (decisions["corrected"][1::2] == 0).all()
    mine = reports[reports["event"] == target]
    assert mine.size == 1
    report = mine[0]
    assert (report["kind"], report["engine"], report["bank"], report["slot"], report["lane"],
            report["memory"]) == (model.REPORT_CE, 0, 0, 4, 1, 0)
    assert report["address"] == addresses[target, 1, 4, 0] == 4
    assert report["syndrome"] == model.ecc_column(5)
    assert (reports["kind"] == model.REPORT_CE).all()


def test_double_bit_error_uses_stored_data():
    log("UE data against a corrupted copy of the model")
    ens, events = small_model()
    addresses = model.read_addresses(ens, events, 2)
    lane, slot, level = 0, 7, 2
    target = 20
    address = int(addresses[target, lane, slot, level])

    # Threshold bit 15 and feature bit 0 flipped together
    plan = [model.ErrorFlip(0, 0, lane, level, address, 15, 16, first_seq=10, last_seq=40)]
    decisions, reports = expect_plan(ens, events, plan)

    arrays = model.model_arrays(ens, 2)
    node = (1 << level) - 1 + (address - (slot << level))
    arrays["threshold"][lane, slot, node] ^= np.int16(-0x8000)
    arrays["feature"][lane, slot, node] ^= 1
    corrupt = model.array_scores(arrays, events)
    clean = model.scores(ens, events, 2)
    seqs = np.arange(len(events))
    sees = (seqs >= 10) & (seqs <= 40) & (seqs % 2 == 0)
    reads = addresses[:, lane, slot, level] == address
    affected = sees & reads
    assert affected[target]
    assert np.array_equal(decisions["scores"][affected], corrupt[affected])
    assert np.array_equal(decisions["scores"][~affected], clean[~affected])
    assert np.array_equal(decisions["parity_err"].astype(bool), affected)
    assert decisions["corrected"].sum() == 0
    assert reports.size == affected.sum()
    assert (reports["memory"] == level).all() and (reports["lane"] == lane).all()
    syndrome = model.ecc_column(15) ^ model.ecc_column(16)
    assert (reports["syndrome"] == syndrome).all()


def test_ue_hides_a_ce_of_the_same_lane_and_slot():
    ens, events = small_model()
    addresses = model.read_addresses(ens, events, 2)
    target = 4
    slot = 9

    # Two check bits of level 3 keep the path, then a leaf data bit
    plan = [model.ErrorFlip(0, 0, 1, 3, int(addresses[target, 1, slot, 3]), 24, 27,
                            target, target),
            model.ErrorFlip(0, 0, 1, 7, int(addresses[target, 1, slot, 7]), 2, None,
                            target, target),
            model.ErrorFlip(0, 0, 0, 5, int(addresses[target, 0, slot, 5]), 0, None,
                            target, target)]
    decisions, reports = expect_plan(ens, events, plan)
    assert decisions["parity_err"].tolist() == [i == target for i in range(len(events))]
    assert decisions["corrected"].tolist() == [i == target for i in range(len(events))]
    assert np.array_equal(decisions["scores"], model.scores(ens, events, 2))
    assert reports.size == 2
    ue, ce = sorted(reports, key=lambda r: r["kind"])
    assert (ue["kind"], ue["lane"], ue["memory"], ue["slot"]) == (model.REPORT_UE, 1, 3, slot)
    assert ue["syndrome"] == 0b010010
    assert (ce["kind"], ce["lane"], ce["memory"]) == (model.REPORT_CE, 0, 5)


def test_lowest_lane_reports_per_slot():
    ens, events = small_model()
    addresses = model.read_addresses(ens, events, 2)
    target = 7
    plan = [model.ErrorFlip(1, 0, lane, 6, int(addresses[target, lane, 2, 6]), 1, None,
                            target, target) for lane in (1, 0)]
    plan += [model.ErrorFlip(1, 0, 1, 1, int(addresses[target, 1, 3, 1]), 20, 21,
                             target, target),
             model.ErrorFlip(1, 0, 0, 0, 3, 23, None, target, target)]
    _, reports = expect_plan(ens, events, plan)
    listed = [(int(r["slot"]), int(r["kind"]), int(r["lane"]), int(r["memory"]))
              for r in reports]
    assert listed == [(2, model.REPORT_CE, 0, 6), (3, model.REPORT_UE, 1, 1),
                      (3, model.REPORT_CE, 0, 0)]
    assert (reports["engine"] == 1).all() and (reports["seq"] == target).all()


def test_engine_bank_and_window():
    ens_a, events = small_model()
    ens_b = model.random_ensemble(12, num_lanes=2, depth_min=7, depth_max=7,
                                  disabled_fraction=0.0)
    recipes = [(ens_a, None), (ens_b, None)]

    # The root of slot 0 is read by every event: a CE in bank 1, engine 1, from 50 on
    plan = [model.ErrorFlip(1, 1, 0, 0, 0, 0, first_seq=50)]
    decisions, reports = model.expect_with_errors(recipes, events, plan, swap_seqs=[40, 120],
                                                  num_lanes=2)
    seqs = np.arange(len(events))
    want = (seqs >= 50) & (seqs < 120) & (seqs % 2 == 1)
    assert np.array_equal(decisions["corrected"].astype(bool), want)
    assert np.array_equal(reports["event"], np.nonzero(want)[0])
    assert (reports["bank"] == 1).all()
    plain = model.expect_swap(recipes, events, [40, 120], num_lanes=2)
    for field in ("class", "score", "pass", "code", "bank", "scores"):
        assert np.array_equal(decisions[field], plain[field])

    # Explicit sequence numbers, with gaps for events that get none
    seqs = np.where(np.arange(len(events)) % 5 == 0, -1, np.arange(len(events)) + 1000)
    plan = [model.ErrorFlip(0, 0, 1, 0, 1, 4, first_seq=1010, last_seq=1020)]
    decisions, _ = expect_plan(ens_a, events, plan, seqs=seqs)
    want = (seqs >= 1010) & (seqs <= 1020) & (seqs % 2 == 0)
    assert np.array_equal(decisions["corrected"].astype(bool), want)


def test_walk_log_and_totals():
    ens, events = small_model()
    plan = [model.ErrorFlip(0, 0, 0, 0, 0, 0, None, 6, 6),
            model.ErrorFlip(1, 0, 1, 0, 1, 3, 5, 7, 9)]
    decisions, reports = expect_plan(ens, events, plan)
    totals = model.error_totals(decisions, reports)
    assert totals == {"uncorrectable": 2, "corrected": 1, "ue_reports": 2, "ce_reports": 1,
                      "irq_ecc_ue": 1, "irq_ecc_ce": 1, "bank_ue": 1}
    ce_log = model.walk_log(reports, model.REPORT_CE)
    assert ce_log["valid"] == 1 and ce_log["overflow"] == 0
    assert ce_log["candidates"]["seq"].tolist() == [6]
    ue_log = model.walk_log(reports, model.REPORT_UE)
    assert ue_log["overflow"] == 1
    assert ue_log["candidates"]["seq"].tolist() == [7]
    assert model.walk_log(reports[:0], model.REPORT_UE)["valid"] == 0
    assert model.where_value(1, 1, 31, 7, 2047) == 0x7FF7_1F03
    assert model.log_status_value(1, 1, 0x35, 1) == 0x3507


def test_record_carries_both_error_bits(tmp_path):
    ens, events = small_model()
    plan = [model.ErrorFlip(0, 0, 0, 0, 0, 0, None, 0, 0),
            model.ErrorFlip(1, 0, 0, 0, 0, 1, 2, 1, 1)]
    decisions, _ = expect_plan(ens, events[:4], plan)
    bits = [(model.record_beats(d)[0] >> 93) & 3 for d in decisions]
    assert bits == [2, 1, 0, 0]
    path = tmp_path / "x.txt"
    model.write_expected(path, decisions)
    assert [line.split()[7] for line in path.read_text().splitlines()] == ["2", "1", "0", "0"]
    assert np.array_equal(model.read_expected(path), decisions)


# ---------------------------------------------------------------------------
# Files and command line


def test_error_plan_file(tmp_path):
    path = tmp_path / "plan.txt"
    path.write_text("# engine bank lane memory address first second first_seq last_seq\n"
                    "0 1 1 6 1023 28 -1 5 -1\n"
                    "\n"
                    "1 0 0 7 2047 0 21 0 99   # leaf word, two bits\n"
                    "1 0 0 2 63 3 -1 17\n")
    plan = model.read_error_plan(path, 2)
    assert plan == [model.ErrorFlip(0, 1, 1, 6, 1023, 28, None, 5, None),
                    model.ErrorFlip(1, 0, 0, 7, 2047, 0, 21, 0, 99),
                    model.ErrorFlip(1, 0, 0, 2, 63, 3, None, 17, None)]
    copy = tmp_path / "copy.txt"
    model.write_error_plan(copy, plan)
    assert copy.read_text().splitlines()[0] == "0 1 1 6 1023 28 -1 5 -1"
    assert model.read_error_plan(copy, 2) == plan
    for bad in ("0 0 2 0 0 0 -1 0", "0 0 0 6 1024 0 -1 0", "0 0 0 7 0 22 -1 0",
                "0 0 0 0 0 4 4 0", "0 0 0 0 0 4 -1 9 8", "2 0 0 0 0 0 -1 0", "0 0 0 0 0 0",
                "0 0 0 0 0 x -1 0"):
        path.write_text(bad + "\n")
        with pytest.raises(ValueError):
            model.read_error_plan(path, 2)


def test_command_line(tmp_path):
    log("command line with an error plan")
    script = str(MODEL_DIR / "oph_model.py")

    def run(*args):
        return subprocess.run([sys.executable, script, *args], capture_output=True, text=True,
                              cwd=tmp_path)

    ens, events = small_model()
    model.save_ensemble(ens, tmp_path / "e.json")
    model.write_events(tmp_path / "ev.bin", events)
    (tmp_path / "plan.txt").write_text("1 0 0 0 0 2 9 30 33\n0 0 1 0 0 25 -1 0\n")
    result = run("expect", "--ensemble", "e.json", "--events", "ev.bin", "--lanes", "2",
                 "--error-plan", "plan.txt", "--errors-out", "r.txt", "--out", "x.txt")
    assert result.returncode == 0, result.stderr
    decisions = model.read_expected(tmp_path / "x.txt")
    reports = model.read_reports(tmp_path / "r.txt")
    want, want_reports = expect_plan(ens, events, model.read_error_plan(tmp_path / "plan.txt"))
    assert np.array_equal(decisions, want)
    assert np.array_equal(reports, want_reports)
    assert decisions["parity_err"].tolist() == [i in (31, 33) for i in range(len(events))]
    assert decisions["corrected"].sum() == 100
    assert run("expect", "--ensemble", "e.json", "--events", "ev.bin", "--lanes", "2",
               "--errors-out", "r.txt", "--out", "y.txt").returncode == 2

    assert run("ecc-vectors", "--out", "v.txt", "--words", "30").returncode == 0
    assert int((tmp_path / "v.txt").read_text().split()[0]) == 30 * (
        1 + 29 + 406 + 20) + 30 * (1 + 22 + 231 + 20) + 128
    result = run("ecc-word", "--memory", "3", "--data", "6a1234")
    assert result.stdout.split() == ["data", "6a1234", "check", "10", "stored", "86a1234"]
    result = run("ecc-word", "--memory", "7", "--word", "3bfffe")
    assert result.stdout.split()[4:6] == ["status", "clean"]


def test_generator_with_error_plan(tmp_path):
    log("top-level generator with an error plan")
    plan = tmp_path / "plan.txt"
    plan.write_text("0 0 1 0 0 5 -1 0\n1 0 0 3 40 7 8 0\n")
    out = tmp_path / "smoke"
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "top" / "gen.py"), "--test",
                             "smoke", "--lanes", "2", "--out", str(out), "--error-plan",
                             str(plan)], capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr
    manifest = dict(line.split() for line in (out / "manifest.txt").read_text().splitlines())
    assert manifest["error_flips"] == "2"
    assert (out / "errors.txt").read_text() == "0 0 1 0 0 5 -1 0 -1\n1 0 0 3 40 7 8 0 -1\n"
    lines = (out / "ecc_0.txt").read_text().splitlines()
    assert len(lines) == int(manifest["events"])
    fields = [[int(v) for v in line.split()] for line in lines]
    assert all(f[0] == i for i, f in enumerate(fields))
    assert all(f[1] == f[0] % 2 for f in fields)

    # Every engine 0 event corrects the root of slot 0 of lane 1
    assert all(f[3] == 1 - f[1] for f in fields if not f[2])
    assert int(manifest["variant_0_corrected"]) == sum(f[3] for f in fields)
    assert int(manifest["variant_0_uncorrectable"]) == sum(f[2] for f in fields)
    reports = model.read_reports(out / "ecc_reports_0.txt")
    assert len(reports) == sum(f[4] + f[5] for f in fields)
    assert len((out / "expect_0.txt").read_text().splitlines()) == len(lines)
