# Reference model tests

import json
import pathlib
import subprocess
import sys
import zlib

import numpy as np
import pytest

MODEL_DIR = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL_DIR))

import oph_model as model  # noqa: E402

RAIL_HIGH = (1 << 24) - 1
RAIL_LOW = -(1 << 24)


def log(message):
    print(f"test_oph_model: {message}", file=sys.stderr, flush=True)


def crc32_bitwise(data):
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (0xEDB88320 if value & 1 else 0)
        table.append(value)
    crc = 0xFFFFFFFF
    for byte in data:
        crc = (crc >> 8) ^ table[(crc ^ byte) & 0xFF]
    return crc ^ 0xFFFFFFFF


def walk_tree(tree, features, invalid):
    """Walk one unpadded tree in heap order and return its leaf value."""
    node = 0
    nodes = (1 << tree["depth"]) - 1
    while node < nodes:
        f = tree["feature"][node]
        if (invalid >> f) & 1:
            right = not tree["default_left"][node]
        else:
            right = features[f] >= tree["threshold"][node]
        node = 2 * node + 1 + int(right)
    return tree["leaf"][node - nodes]


def walk_scores(ens, events):
    """Per-event class scores from plain tree walks, saturated."""
    result = np.zeros((len(events), 8), dtype=np.int64)
    for i, event in enumerate(events):
        region = int(event["region"])
        features = [int(v) for v in event["feature"]]
        invalid = int(event["invalid"])
        sums = list(ens["bias"][region])
        for tree in ens["trees"]:
            if tree is None or not tree["enabled"] or tree["model"] != region:
                continue
            sums[tree["class"]] += walk_tree(tree, features, invalid)
        result[i] = [min(max(s, RAIL_LOW), RAIL_HIGH) for s in sums]
    return result


def make_tree(depth, feature, threshold, default_left, leaf, model_index=0, class_index=0):
    return {"model": model_index, "class": class_index, "enabled": True, "depth": depth,
            "feature": list(feature), "threshold": list(threshold),
            "default_left": list(default_left), "leaf": list(leaf)}


def make_ensemble(trees, bias=None):
    return {"format": "ophiuroid-ensemble", "version": 1,
            "bias": bias if bias is not None else [[0] * 8 for _ in range(4)],
            "trees": trees}


def beat_ints(image):
    return [int.from_bytes(image[i:i + 16], "little") for i in range(0, len(image), 16)]


def vector_int(beats, first, count):
    return sum(beats[first + i] << (128 * i) for i in range(count))


# ---------------------------------------------------------------------------
# Model image


@pytest.mark.parametrize("lanes", [32, 2])
def test_crc_trailer_equals_zlib(lanes):
    log(f"CRC trailer at {lanes} lanes")
    ens = model.random_ensemble(11, num_lanes=lanes)
    image = model.pack(ens, lanes)
    beats = model.image_beats(lanes)
    body = image[:(beats - 1) * 16]
    trailer = int.from_bytes(image[(beats - 1) * 16:beats * 16], "little")
    assert trailer & 0xFFFFFFFF == zlib.crc32(body)
    assert trailer & 0xFFFFFFFF == crc32_bitwise(body)
    assert trailer >> 32 == 0


def test_crc_error_is_detected():
    ens = model.random_ensemble(12, num_lanes=2)
    image = bytearray(model.pack(ens, 2))
    image[16 * 20 + 3] ^= 0x10
    with pytest.raises(ValueError, match="CRC"):
        model.unpack(bytes(image), 2)


@pytest.mark.parametrize("lanes", [32, 2, 5])
def test_pack_unpack_round_trip(lanes):
    log(f"pack and unpack at {lanes} lanes")
    ens = model.random_ensemble(13, num_lanes=lanes)
    arrays = model.model_arrays(ens, lanes)
    back = model.unpack(model.pack(ens, lanes), lanes)
    for key, value in arrays.items():
        assert np.array_equal(value, back[key]), key


@pytest.mark.parametrize("lanes, beats, padded", [(32, 20426, 20432), (2, 4092, 4096)])
def test_image_length_and_header(lanes, beats, padded):
    log(f"image length and header at {lanes} lanes")
    image = model.pack(model.random_ensemble(14, num_lanes=lanes), lanes)
    assert model.image_beats(lanes) == beats
    assert len(image) == 16 * padded
    assert padded % 16 == 0 and padded - beats < 16
    header = beat_ints(image)[0]
    assert header & 0xFFFFFFFF == 0x4F504842
    assert (header >> 32) & 0xFF == 1
    assert (header >> 40) & 0xFF == lanes
    assert (header >> 48) & 0xFF == 16
    assert (header >> 56) & 0xFF == 7
    assert (header >> 64) & 0xFF == 8
    assert (header >> 72) & 0xFF == 4
    assert (header >> 80) & 0xFFFFFFFF == beats
    assert header >> 112 == 0
    assert not any(image[beats * 16:])


@pytest.mark.parametrize("lanes", [32, 3])
def test_image_fields_by_bit_position(lanes):
    log(f"image field positions at {lanes} lanes")
    ens = model.random_ensemble(15, num_lanes=lanes, depth_min=7)
    image = model.pack(ens, lanes)
    beats = beat_ints(image)
    nv = -(-24 * lanes // 128)
    lv = -(-16 * lanes // 128)
    node_start = 1 + 8 + lanes
    leaf_start = node_start + 2032 * nv
    rng = np.random.default_rng(5)

    # Check the bias fields
    for r in range(4):
        for c in range(8):
            field = 8 * r + c
            value = (beats[1 + field // 4] >> (32 * (field % 4))) & 0x1FFFFFF
            assert value - (1 << 25) * (value >> 24) == ens["bias"][r][c]

    for t, tree in enumerate(ens["trees"]):
        lane, slot = divmod(t, 16)

        # Check the slot tag
        tag = (beats[1 + 8 + lane] >> (8 * slot)) & 0xFF
        assert tag & 1 == int(tree["enabled"])
        assert (tag >> 1) & 3 == tree["model"]
        assert (tag >> 3) & 7 == tree["class"]

        # Check a few nodes at each level
        for k in range(7):
            for path in rng.integers(0, 1 << k, 2):
                address = (16 << k) - 16 + slot * (1 << k) + int(path)
                vector = vector_int(beats, node_start + address * nv, nv)
                field = (vector >> (24 * lane)) & 0xFFFFFF
                heap = (1 << k) - 1 + int(path)
                threshold = field & 0xFFFF
                assert threshold - ((threshold >> 15) << 16) == tree["threshold"][heap]
                assert (field >> 16) & 0x3F == tree["feature"][heap]
                assert (field >> 22) & 1 == tree["default_left"][heap]
                assert field >> 23 == 0

        # Check a few leaves
        for leaf in rng.integers(0, 128, 4):
            vector = vector_int(beats, leaf_start + (slot * 128 + int(leaf)) * lv, lv)
            value = (vector >> (16 * lane)) & 0xFFFF
            assert value - ((value >> 15) << 16) == tree["leaf"][int(leaf)]


def test_missing_trees_are_disabled_slots():
    ens = model.random_ensemble(16, num_lanes=2, num_trees=20, disabled_fraction=0.0)
    arrays = model.unpack(model.pack(ens, 2), 2)
    assert arrays["enable"].reshape(-1)[:20].all()
    assert not arrays["enable"].reshape(-1)[20:].any()
    with pytest.raises(ValueError):
        model.pack(model.random_ensemble(16, num_lanes=3), 2)


# ---------------------------------------------------------------------------
# Scores


@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("lanes", [32, 2])
def test_xcheck_random_ensembles(seed, lanes):
    log(f"xcheck seed {seed} at {lanes} lanes")
    ens = model.random_ensemble(seed, num_lanes=lanes)
    events = model.random_events(seed + 100, 1500, ens)
    reference = model.onnx_scores(ens, events)
    assert np.abs(reference).max() < 1 << 24
    assert np.array_equal(model.scores(ens, events, lanes), reference)
    assert model.xcheck(ens, events, lanes).size == 0


def test_xcheck_reports_a_difference():
    ens = model.random_ensemble(4, num_lanes=2, disabled_fraction=0.0)
    events = model.random_events(5, 500, ens)
    altered = json.loads(json.dumps(ens))
    altered["trees"][0]["leaf"] = [v ^ 1 for v in altered["trees"][0]["leaf"]]
    differ = np.nonzero((model.scores(ens, events, 2)
                         != model.onnx_scores(altered, events)).any(axis=1))[0]
    assert differ.size > 0


def test_scores_match_plain_walk_and_image():
    log("scores against plain tree walks")
    ens = model.random_ensemble(21, num_lanes=32)
    events = model.random_events(22, 120, ens)
    expected = walk_scores(ens, events)
    assert np.array_equal(model.scores(ens, events), expected)
    assert np.array_equal(model.image_scores(model.pack(ens), events), expected)


@pytest.mark.parametrize("depth", [1, 2, 3, 4, 5, 6])
def test_padding_matches_unpadded_walk(depth):
    log(f"padding of depth {depth} trees")
    ens = model.random_ensemble(30 + depth, num_lanes=4, depth_min=depth, depth_max=depth,
                                disabled_fraction=0.0)
    events = model.random_events(40 + depth, 400, ens, invalid_fraction=0.1)
    expected = walk_scores(ens, events)
    assert np.array_equal(model.image_scores(model.pack(ens, 4), events, 4), expected)
    assert np.array_equal(model.scores(ens, events, 4), expected)


def test_padded_leaves_repeat_original_leaf():
    tree = make_tree(3, [0] * 7, [0] * 7, [0] * 7, [10, 20, 30, 40, 50, 60, 70, 80])
    arrays = model.model_arrays(make_ensemble([tree]), 1)
    leaves = arrays["leaf"][0, 0]
    for index in range(128):
        assert leaves[index] == tree["leaf"][index >> 4]


@pytest.mark.parametrize("full_scale, bias, rail", [("max", "max", RAIL_HIGH),
                                                     ("min", "min", RAIL_LOW)])
def test_saturation_at_rails(full_scale, bias, rail):
    log(f"saturation with {full_scale} leaves and {bias} bias")
    ens = model.random_ensemble(50, full_scale=full_scale, bias=bias, regions=(0,),
                                classes=(0,), disabled_fraction=0.0)
    leaf = 32767 if full_scale == "max" else -32768
    assert sum(t["leaf"][0] for t in ens["trees"]) == 512 * leaf
    events = model.random_events(51, 300, ens, regions=(0, 1))
    result = model.scores(ens, events)
    assert (result == rail).all()
    assert np.array_equal(model.image_scores(model.pack(ens), events), result)
    assert model.xcheck(ens, events).size == 0


@pytest.mark.parametrize("full_scale, total", [("max", 512 * 32767), ("min", -(1 << 24))])
def test_full_scale_leaves_without_bias(full_scale, total):
    ens = model.random_ensemble(52, full_scale=full_scale, bias=[[0] * 8] * 4, regions=(0,),
                                classes=(0,), disabled_fraction=0.0)
    events = model.random_events(53, 200, ens, regions=(0,))
    result = model.scores(ens, events)
    assert (result[:, 0] == total).all()
    assert (result[:, 1:] == 0).all()
    assert np.array_equal(model.onnx_scores(ens, events), result)


def test_feature_equal_to_threshold_goes_right():
    trees = [
        make_tree(1, [5], [100], [1], [-7, 11], class_index=3),
        make_tree(1, [6], [-32768], [1], [-1000, 1000], class_index=4),
        make_tree(1, [7], [32767], [0], [-300, 300], class_index=5),
    ]
    ens = make_ensemble(trees)
    events = model.make_events(5)
    events["feature"][:, 5] = [100, 99, 101, -32768, 100]
    events["feature"][:, 6] = [-32768, -32768, 0, 32767, -32768]
    events["feature"][:, 7] = [32767, 32766, -32768, 32767, 32767]
    events["invalid"][4] = (1 << 5) | (1 << 6) | (1 << 7)
    expected = np.zeros((5, 8), dtype=np.int64)
    expected[:, 3] = [11, -7, 11, -7, -7]
    expected[:, 4] = [1000, 1000, 1000, 1000, -1000]
    expected[:, 5] = [300, -300, -300, 300, 300]
    assert np.array_equal(model.scores(ens, events, 1), expected)
    assert np.array_equal(model.image_scores(model.pack(ens, 1), events, 1), expected)
    assert np.array_equal(model.onnx_scores(ens, events), expected)


def test_every_feature_invalid_follows_default_left():
    # Take left at even heap nodes and right at odd ones, so the walk ends at leaf 0101010
    default_left = [int(i % 2 == 0) for i in range(127)]
    leaf = [3 * i - 100 for i in range(128)]
    tree = make_tree(7, [i % 64 for i in range(127)], [0] * 127, default_left, leaf,
                     class_index=6)
    ens = make_ensemble([tree])
    events = model.make_events(2)
    events["feature"] = 32767
    events["invalid"] = (1 << 64) - 1
    events["region"] = 0
    assert (model.scores(ens, events, 1)[:, 6] == leaf[0b0101010]).all()
    assert (model.onnx_scores(ens, events)[:, 6] == leaf[0b0101010]).all()

    # Random ensembles with every feature invalid
    ens = model.random_ensemble(60, num_lanes=8)
    events = model.random_events(61, 100, ens, all_invalid_fraction=1.0)
    assert (events["invalid"] == np.uint64((1 << 64) - 1)).all()
    expected = walk_scores(ens, events)
    assert np.array_equal(model.scores(ens, events, 8), expected)
    assert np.array_equal(model.onnx_scores(ens, events), expected)


def test_disabled_and_other_region_trees_add_nothing():
    trees = [make_tree(1, [0], [0], [0], [5, 5], model_index=1, class_index=2),
             make_tree(1, [0], [0], [0], [7, 7], model_index=2, class_index=2)]
    trees[1]["enabled"] = False
    bias = [[r * 10 + c for c in range(8)] for r in range(4)]
    ens = make_ensemble(trees, bias)
    events = model.make_events(4)
    events["region"] = [0, 1, 2, 3]
    result = model.scores(ens, events, 1)
    expected = np.array(bias, dtype=np.int64)
    expected[1, 2] += 5
    assert np.array_equal(result, expected)


# ---------------------------------------------------------------------------
# Decision


def test_decide_tie_rule_and_enables():
    scores = np.array([
        [5, 9, 9, 1, 9, 0, 0, 0],
        [5, 9, 9, 1, 9, 0, 0, 100],
        [-(1 << 24)] * 8,
        [3, 3, 3, 3, 3, 3, 3, 3],
    ])
    config = model.default_config()
    config["class_en"][0] = 0x7F
    config["class_en"][1] = 0x7D
    config["thresh"][0][1] = 9
    config["code"][0][1] = 0xC
    config["thresh"][1][2] = 10
    config["code"][1][2] = 0x5
    config["thresh"][2][0] = -(1 << 24)
    config["code"][2][0] = 0x3
    config["class_en"][3] = 0x30
    outcome = model.decide(scores, [0, 1, 2, 3], config)
    assert outcome["class"].tolist() == [1, 2, 0, 4]
    assert outcome["score"].tolist() == [9, 9, -(1 << 24), 3]
    assert outcome["pass"].tolist() == [True, False, True, True]
    assert outcome["code"].tolist() == [0xC, 0, 0x3, 0]


def test_decide_no_class_enabled():
    config = model.default_config()
    config["class_en"] = [0, 0xFF, 0, 0]
    config["thresh"] = [[-(1 << 24)] * 8 for _ in range(4)]
    config["code"] = [[0xF] * 8 for _ in range(4)]
    scores = np.array([[50, 60, 70, 80, 90, 100, 110, 120]] * 2)
    outcome = model.decide(scores, [0, 1], config)
    assert outcome["class"].tolist() == [0, 7]
    assert outcome["score"].tolist() == [0, 120]
    assert outcome["pass"].tolist() == [False, True]
    assert outcome["code"].tolist() == [0, 0xF]


def test_default_config_is_reset_values():
    assert model.default_config() == {"class_en": [0xFF] * 4, "thresh": [[0] * 8] * 4,
                                      "code": [[0] * 8] * 4}


def test_config_registers():
    config = model.default_config()
    config["code"][2] = [1, 2, 3, 4, 5, 6, 7, 8]
    config["thresh"][3][7] = -1
    writes = dict(model.config_registers(config))
    assert writes[0x100] == 0xFF
    assert writes[0x148] == 0x87654321
    assert writes[0x200 + 32 * 3 + 28] == 0x1FFFFFF


# ---------------------------------------------------------------------------
# Records and expected output


def test_record_beats_layout():
    decision = np.zeros((), dtype=model.DECISION_DTYPE)
    decision["seq"] = 0x12345678
    decision["coord"] = 0xABCDEF012345
    decision["region"] = 2
    decision["class"] = 5
    decision["code"] = 0xA
    decision["pass"] = 1
    decision["score"] = -3
    decision["scores"] = [1, -1, RAIL_HIGH, RAIL_LOW, 0, 0x123456, -0x123456, 7]
    beats = model.record_beats(decision)
    assert beats[0] == 0xFFFFFFFD_1A52_ABCDEF012345_12345678
    assert beats[1] == 0xFF000000_00FFFFFF_FFFFFFFF_00000001
    assert beats[2] == 0x00000007_FFEDCBAA_00123456_00000000

    decision["region"] = 3
    decision["class"] = 7
    decision["code"] = 0
    decision["pass"] = 0
    decision["parity_err"] = 1
    decision["score"] = RAIL_HIGH
    decision["seq"] = 0xFFFFFFFF
    decision["coord"] = 0
    assert model.record_beats(decision)[0] == 0x00FFFFFF_2073_000000000000_FFFFFFFF

    # Bank in bit 87, beside the class
    decision["bank"] = 1
    assert model.record_beats(decision)[0] == 0x00FFFFFF_20F3_000000000000_FFFFFFFF
    decision["class"] = 0
    decision["region"] = 0
    decision["parity_err"] = 0
    assert model.record_beats(decision)[0] >> 80 == 0x00FFFFFF_0080


def test_expect_and_expected_file(tmp_path):
    ens = model.random_ensemble(70, num_lanes=2)
    events = model.random_events(71, 50, ens)
    config = model.default_config()
    config["thresh"] = [[1000 * c for c in range(8)] for _ in range(4)]
    config["code"] = [[c + 1 for c in range(8)] for _ in range(4)]
    decisions = model.expect(ens, events, config, 2, first_seq=(1 << 32) - 3)
    assert decisions["seq"][:4].tolist() == [(1 << 32) - 3, (1 << 32) - 2, (1 << 32) - 1, 0]
    assert np.array_equal(decisions["coord"], events["coord"])
    assert (decisions["parity_err"] == 0).all()
    assert np.array_equal(decisions["scores"], model.scores(ens, events, 2))
    path = tmp_path / "expected.txt"
    model.write_expected(path, decisions)
    assert np.array_equal(model.read_expected(path), decisions)

    # Check one line against its fields
    line = path.read_text().splitlines()[0].split()
    first = decisions[0]
    assert len(line) == 19
    assert line[8] == "0"
    assert line[17:] == ["0", "0"]
    assert int(line[0], 16) == first["seq"]
    assert int(line[1], 16) == first["coord"] and len(line[1]) == 12
    assert int(line[4], 16) == int(first["score"]) & 0x1FFFFFF and len(line[4]) == 7


# ---------------------------------------------------------------------------
# Model banks and swaps


def plain_decide(scores, region, config):
    """Winner, score, pass and code of one event, written out from the specification."""
    winner = None
    for c in range(8):
        if (config["class_en"][region] >> c) & 1:
            if winner is None or scores[c] > scores[winner]:
                winner = c
    if winner is None:
        return 0, 0, 0, 0
    score = int(scores[winner])
    passed = int(score >= config["thresh"][region][winner])
    return winner, score, passed, config["code"][region][winner] if passed else 0


def two_recipes(seed, lanes=2):
    ens_a = model.random_ensemble(seed, num_lanes=lanes)
    ens_b = model.random_ensemble(seed + 1, num_lanes=lanes, depth_min=3)
    config_a = model.default_config()
    config_b = model.default_config()
    config_a["thresh"] = [[-2000 * c for c in range(8)] for _ in range(4)]
    config_a["code"] = [[c + 1 for c in range(8)] for _ in range(4)]
    config_b["class_en"] = [0x0F, 0xF0, 0x81, 0x3C]
    config_b["thresh"] = [[500 * (c - 3) for c in range(8)] for _ in range(4)]
    config_b["code"] = [[15 - c for c in range(8)] for _ in range(4)]
    return (ens_a, config_a), (ens_b, config_b)


def check_against_walk(decisions, recipes, events, banks):
    """Every decision against a plain walk and decide of its own bank's recipe."""
    for i, d in enumerate(decisions):
        ens, config = recipes[banks[i]]
        want_scores = walk_scores(ens, events[i:i + 1])[0]
        assert int(d["bank"]) == banks[i]
        assert d["scores"].tolist() == want_scores.tolist()
        want = plain_decide(want_scores, int(events[i]["region"]), config)
        assert (int(d["class"]), int(d["score"]), int(d["pass"]), int(d["code"])) == want


def test_bank_of_events():
    assert model.bank_of_events(6).tolist() == [0] * 6
    assert model.bank_of_events(6, [2]).tolist() == [0, 0, 1, 1, 1, 1]
    assert model.bank_of_events(6, [2, 4]).tolist() == [0, 0, 1, 1, 0, 0]
    assert model.bank_of_events(6, [4, 2]).tolist() == [0, 0, 1, 1, 0, 0]
    assert model.bank_of_events(6, [0], active_bank=1).tolist() == [0] * 6
    assert model.bank_of_events(4, [9]).tolist() == [0] * 4

    # Sequence numbers wrap at 2^32, and the swap compare is on the wrapped number
    first = (1 << 32) - 2
    assert model.bank_of_events(5, [1], first_seq=first).tolist() == [0, 0, 0, 1, 1]
    assert model.bank_of_events(5, [(1 << 32) + 1], first_seq=first).tolist() == [0, 0, 0, 1, 1]
    with pytest.raises(ValueError):
        model.bank_of_events(3, active_bank=2)


def test_expect_swap_uses_each_bank_recipe():
    log("swap against plain walks")
    recipes = two_recipes(120)
    events = model.random_events(121, 120, recipes[0][0])
    swap = 47
    decisions = model.expect_swap(recipes, events, [swap], num_lanes=2)
    banks = [0] * swap + [1] * (120 - swap)
    assert decisions["seq"].tolist() == list(range(120))
    check_against_walk(decisions, recipes, events, banks)

    # The same as one bank's expect on each side of the swap
    before = model.expect(recipes[0][0], events, recipes[0][1], 2)
    after = model.expect(recipes[1][0], events, recipes[1][1], 2, bank=1)
    assert np.array_equal(decisions[:swap], before[:swap])
    assert np.array_equal(decisions[swap:], after[swap:])
    assert not np.array_equal(before[swap:], after[swap:])


def test_expect_swap_back_across_wrap_from_images():
    recipes = two_recipes(130)
    events = model.random_events(131, 90, recipes[1][0])
    first = (1 << 32) - 30
    swaps = [(1 << 32) - 10, 25]
    images = [(model.pack(ens, 2), config) for ens, config in recipes]
    decisions = model.expect_swap(images, events, swaps, active_bank=1, num_lanes=2,
                                  first_seq=first)
    banks = [1] * 20 + [0] * 35 + [1] * 35
    assert decisions["bank"].tolist() == banks
    assert decisions["seq"][19] == (1 << 32) - 11 and decisions["seq"][55] == 25
    check_against_walk(decisions, recipes, events, banks)
    assert np.array_equal(decisions, model.expect_swap(recipes, events, swaps, 1, 2, first))


def test_expect_swap_refuses_a_third_bank():
    recipes = two_recipes(140)
    with pytest.raises(ValueError):
        model.expect_swap(list(recipes) * 2, model.random_events(1, 4), num_lanes=2)


def test_expected_file_carries_the_bank(tmp_path):
    recipes = two_recipes(150)
    events = model.random_events(151, 40, recipes[0][0])
    decisions = model.expect_swap(recipes, events, [13], num_lanes=2)
    path = tmp_path / "expected.txt"
    model.write_expected(path, decisions)
    lines = path.read_text().splitlines()
    assert [line.split()[8] for line in lines] == ["0"] * 13 + ["1"] * 27
    assert np.array_equal(model.read_expected(path), decisions)
    for d in decisions[12:14]:
        assert model.record_beats(d)[0] >> 87 & 1 == d["bank"]


# ---------------------------------------------------------------------------
# Files


def test_event_file_round_trip(tmp_path):
    assert model.EVENT_DTYPE.itemsize == 152
    assert model.EVENT_DTYPE.fields["invalid"][1] == 128
    assert model.EVENT_DTYPE.fields["coord"][1] == 136
    assert model.EVENT_DTYPE.fields["region"][1] == 144
    events = model.random_events(80, 64)
    path = tmp_path / "events.bin"
    model.write_events(path, events)
    assert path.stat().st_size == 64 * 152
    back = model.read_events(path)
    assert np.array_equal(back, events)


def test_random_events_corner_cases():
    ens = model.random_ensemble(81, num_lanes=4)
    events = model.random_events(82, 2000, ens)
    thresholds = set()
    for tree in ens["trees"]:
        if tree["enabled"]:
            thresholds.update(zip(tree["feature"], tree["threshold"]))
    hits = sum((f, int(v)) in thresholds for e in events[:200] for f, v in enumerate(e["feature"]))
    assert hits > 200
    assert (events["invalid"] == np.uint64((1 << 64) - 1)).any()
    assert (events["feature"] == -32768).any() and (events["feature"] == 32767).any()
    assert set(events["region"].tolist()) == {0, 1, 2, 3}
    assert (events["coord"] < (1 << 48)).all()


def test_ensemble_file_round_trip(tmp_path):
    ens = model.random_ensemble(90, num_lanes=2, num_trees=25)
    path = tmp_path / "ensemble.json"
    model.save_ensemble(ens, path)
    assert model.load_ensemble(path) == ens
    broken = json.loads(path.read_text())
    broken["trees"][0]["leaf"].append(0)
    path.write_text(json.dumps(broken))
    with pytest.raises(ValueError):
        model.load_ensemble(path)


def test_config_file_round_trip(tmp_path):
    config = model.default_config()
    config["class_en"][1] = 0x0F
    config["thresh"][2][3] = -12345
    path = tmp_path / "config.json"
    model.save_config(config, path)
    assert model.load_config(path) == config


def test_command_line(tmp_path):
    log("command line")
    script = str(MODEL_DIR / "oph_model.py")

    def run(*args):
        return subprocess.run([sys.executable, script, *args], capture_output=True, text=True,
                              cwd=tmp_path)

    assert run("random-ensemble", "--seed", "7", "--lanes", "2", "--out", "e.json").returncode == 0
    assert run("events", "--seed", "7", "--count", "300", "--ensemble", "e.json",
               "--out", "ev.bin").returncode == 0
    assert run("pack", "--ensemble", "e.json", "--out", "e.img", "--lanes", "2",
               "--hex", "e.hex").returncode == 0
    assert (tmp_path / "e.img").stat().st_size == 4096 * 16
    assert len((tmp_path / "e.hex").read_text().splitlines()) == 4096
    result = run("xcheck", "--ensemble", "e.json", "--events", "ev.bin", "--lanes", "2")
    assert result.returncode == 0, result.stdout + result.stderr
    assert "compared 300 events, 0 differ" in result.stdout
    model.save_config(model.default_config(), tmp_path / "c.json")
    assert run("expect", "--ensemble", "e.json", "--events", "ev.bin", "--config", "c.json",
               "--lanes", "2", "--out", "x.txt").returncode == 0
    assert len(model.read_expected(tmp_path / "x.txt")) == 300

    # Two banks with a swap at sequence number 100 and back at 250
    assert run("random-ensemble", "--seed", "8", "--lanes", "2", "--out", "f.json").returncode == 0
    result = run("expect", "--ensemble", "e.json", "--events", "ev.bin", "--config", "c.json",
                 "--bank1-ensemble", "f.json", "--swap", "100", "--swap", "250", "--lanes", "2",
                 "--out", "s.txt")
    assert result.returncode == 0, result.stderr
    swapped = model.read_expected(tmp_path / "s.txt")
    assert swapped["bank"].tolist() == [0] * 100 + [1] * 150 + [0] * 50
    plain = model.read_expected(tmp_path / "x.txt")
    assert np.array_equal(swapped[:100], plain[:100])
    assert np.array_equal(swapped[250:], plain[250:])
    assert run("expect", "--ensemble", "e.json", "--events", "ev.bin", "--swap", "3",
               "--out", "t.txt").returncode == 2

    assert run("xcheck", "--ensemble", "e.json", "--events", "missing.bin").returncode != 0


def test_xcheck_command_lists_differences(tmp_path, monkeypatch, capsys):
    ens = model.random_ensemble(9, num_lanes=2)
    model.save_ensemble(ens, tmp_path / "e.json")
    model.write_events(tmp_path / "ev.bin", model.random_events(9, 40, ens))
    reference = model.onnx_scores

    # Disturb one class score of event 3 on the onnxruntime side
    def disturbed(ens, events):
        result = reference(ens, events)
        result[3, 5] += 1
        return result

    monkeypatch.setattr(model, "onnx_scores", disturbed)
    status = model.main(["xcheck", "--ensemble", str(tmp_path / "e.json"),
                         "--events", str(tmp_path / "ev.bin"), "--lanes", "2"])
    out = capsys.readouterr().out
    assert status == 1
    assert out.startswith("event 3 region ")
    assert "compared 40 events, 1 differ" in out


# ---------------------------------------------------------------------------
# Ingest: outcomes, engine choice and fencing


def event_beats(first_cycles, beats=8, gaps=None):
    """Beats of whole events whose first beats are at the given cycles."""
    stream = []
    for first in first_cycles:
        cycle = first
        for b in range(beats):
            if b and gaps:
                cycle += gaps.get(b, 0)
            stream.append((cycle, b == beats - 1))
            cycle += 1
    return stream


def outcomes(result):
    return [e["outcome"] for e in result["events"]]


def engines(result):
    return [e["engine"] for e in result["events"]]


def test_ingest_full_rate_alternates_from_engine_0():
    result = model.ingest(event_beats(range(0, 80, 8)), state=model.IngestState.loaded())
    assert outcomes(result) == [model.OUTCOME_ACCEPTED] * 10
    assert engines(result) == [0, 1] * 5
    assert [e["seq"] for e in result["events"]] == list(range(10))
    assert [e["trigger"] for e in result["events"]] == [f + 7 + 74 for f in range(0, 80, 8)]


def test_ingest_release_1_outcomes():
    stream = [(0, True)]                               # one-beat event, framing
    stream += [(5 + b, b == 7) for b in range(8)]      # first beat 5 after: overrun
    stream += [(20 + b, b == 7) for b in range(8)]     # accepted
    stream += [(28 + b, b == 9) for b in range(10)]    # no TLAST on the eighth beat
    result = model.ingest(stream, state=model.IngestState.loaded())
    assert outcomes(result) == [model.OUTCOME_FRAMING, model.OUTCOME_OVERRUN,
                                model.OUTCOME_ACCEPTED, model.OUTCOME_FRAMING]
    assert result["events"][0]["decide"] == 0
    assert result["events"][3]["decide"] == 35
    assert result["totals"] == {"accepted": 1, "overrun": 1, "rejected": 0, "framing": 2}


def test_ingest_rejects_without_a_valid_copy_and_while_held():
    result = model.ingest(event_beats([0, 8]))
    assert outcomes(result) == [model.OUTCOME_REJECTED] * 2
    ops = [model.op_hold(15, 1), model.op_hold(30, 0)]
    result = model.ingest(event_beats([10, 24, 40, 48]), ops, model.IngestState.loaded())
    assert outcomes(result) == [model.OUTCOME_REJECTED, model.OUTCOME_REJECTED,
                                model.OUTCOME_ACCEPTED, model.OUTCOME_ACCEPTED]
    assert engines(result) == [0, 0, 0, 1]


def test_ingest_fence_applies_two_cycles_after_bvalid():
    for first in range(16, 24):
        ops = [model.op_fence(20, 0b10)]
        result = model.ingest(event_beats([0, 8, first]), ops, model.IngestState.loaded())
        fenced = first >= 22
        assert model.fenced_at(result["fenced"], 22) == 0b10
        assert model.fenced_at(result["fenced"], 21) == 0
        # Event 2 goes to engine 0 either way, and at half rate its first beat must be 9
        # cycles after the last beat of event 1 (cycle 15)
        want = model.OUTCOME_OVERRUN if fenced and first - 15 < 9 else model.OUTCOME_ACCEPTED
        assert outcomes(result)[2] == want, first
        if want == model.OUTCOME_ACCEPTED:
            assert engines(result)[2] == 0


def test_ingest_half_rate_source_rates():
    state = model.IngestState.loaded()
    state.fenced = 0b10
    result = model.ingest(event_beats(range(0, 160, 8)), state=state)
    assert outcomes(result) == [model.OUTCOME_ACCEPTED, model.OUTCOME_OVERRUN] * 10
    assert all(e == 0 for e, o in zip(engines(result), outcomes(result))
               if o == model.OUTCOME_ACCEPTED)
    state = model.IngestState.loaded()
    state.fenced = 0b01
    result = model.ingest(event_beats(range(0, 320, 16)), state=state)
    assert outcomes(result) == [model.OUTCOME_ACCEPTED] * 20
    assert engines(result) == [1] * 20


def test_ingest_half_rate_counts_from_the_last_beat_of_a_paused_event():
    # Event A paused after beat 6, its last beat at 30; DR17
    state = model.IngestState.loaded()
    state.fenced = 0b10
    a = [(b, False) for b in range(7)] + [(30, True)]
    for offset in range(1, 14):
        b = [(30 + offset + k, k == 7) for k in range(8)]
        result = model.ingest(a + b, state=state)
        want = model.OUTCOME_OVERRUN if offset < 9 else model.OUTCOME_ACCEPTED
        assert outcomes(result) == [model.OUTCOME_ACCEPTED, want], offset
        state = model.IngestState.loaded()
        state.fenced = 0b10


def test_ingest_half_rate_counts_from_the_last_event_not_overrun():
    state = model.IngestState.loaded()
    state.fenced = 0b01
    stream = event_beats([0])                      # accepted, last beat 7
    stream += [(10, True)]                         # overrun (3 cycles after the last beat)
    stream += event_beats([18])                    # 11 after cycle 7, 8 after cycle 10
    result = model.ingest(stream, state=state)
    assert outcomes(result) == [model.OUTCOME_ACCEPTED, model.OUTCOME_OVERRUN,
                                model.OUTCOME_ACCEPTED]
    assert engines(result) == [1, None, 1]


def test_ingest_switch_to_half_rate_too_close_is_an_overrun():
    # Engine 1 free, but the event starts 5 cycles after the last beat of the one before
    ops = [model.op_fence(2, 0b10)]
    result = model.ingest(event_beats([0, 12]), ops, model.IngestState.loaded())
    assert outcomes(result) == [model.OUTCOME_ACCEPTED, model.OUTCOME_OVERRUN]


def test_ingest_unfence_keeps_the_pointer():
    # DR18: A0 on engine 0 at 0, A1 on engine 1 at 8, engine 1 fenced from 10 to 13
    ops = [model.op_fence(8, 0b10), model.op_fence(11, 0)]
    result = model.ingest(event_beats([0, 8, 16, 24]), ops, model.IngestState.loaded())
    assert model.fenced_at(result["fenced"], 10) == 0b10
    assert model.fenced_at(result["fenced"], 13) == 0
    assert outcomes(result) == [model.OUTCOME_ACCEPTED] * 4
    assert engines(result) == [0, 1, 0, 1]


def test_ingest_event_keeps_the_engine_of_its_first_beat():
    # Engine 1 fenced while its event is arriving: the event completes on engine 1
    ops = [model.op_fence(9, 0b10)]
    result = model.ingest(event_beats([0, 8, 30]), ops, model.IngestState.loaded())
    assert engines(result) == [0, 1, 0]
    assert outcomes(result) == [model.OUTCOME_ACCEPTED] * 3


def test_ingest_requests_refused():
    state = model.IngestState.loaded()
    ops = [model.op_fence(0, 3), model.op_fence(10, 1), model.op_fence(20, 2)]
    result = model.ingest([], ops, state, end_cycle=40)
    assert [r["result"] for r in result["requests"]] == ["refused", "granted", "refused"]
    assert state.fenced == 1
    # Unfence refused with an invalid copy, then with a UE, granted once both are clear
    state.copy_valid[0][0] = 0
    model.ingest([], [model.op_fence(50, 0)], state, end_cycle=60)
    assert state.fenced == 1
    state.copy_valid[0][0] = 1
    state.bank_ue[0][0] = 1
    model.ingest([], [model.op_fence(70, 0)], state, end_cycle=80)
    assert state.fenced == 1
    state.bank_ue[0][0] = 0
    result = model.ingest([], [model.op_fence(90, 0)], state, end_cycle=100)
    assert result["requests"][-1]["result"] == "granted" and state.fenced == 0


def test_ingest_unfence_ignores_an_invalid_bank():
    state = model.IngestState.loaded()
    state.fenced = 0b10
    state.bank_ue[1][1] = 1
    result = model.ingest([], [model.op_fence(5, 0)], state, end_cycle=10)
    assert result["requests"][0]["result"] == "granted"


def test_ingest_automatic_fence_timing():
    # UE in slot 3 of the first event on engine 0: its fence applies from d + 3 + 48
    def slots(first_beat, engine, bank):
        return [3, 7] if first_beat == 0 and engine == 0 else []

    state = model.IngestState.loaded()
    state.auto = 1
    d = 7
    firsts = list(range(0, 120, 8))
    result = model.ingest(event_beats(firsts), state=state, ue_slots=slots)
    assert model.fenced_at(result["fenced"], d + 3 + 47) == 0
    assert model.fenced_at(result["fenced"], d + 3 + 48) == 0b01
    auto = [r for r in result["requests"] if r["source"] == "auto"]
    assert [r["result"] for r in auto] == ["granted", "none"]
    assert auto[0]["cycle"] == d + 3 + 47
    assert state.bank_ue[0][0] == 1 and state.auto_engine == 0
    for event in result["events"]:
        if event["first"] >= d + 3 + 48 and event["outcome"] == model.OUTCOME_ACCEPTED:
            assert event["engine"] == 1
    # Up to four more events start on engine 0 after the one that saw the UE
    later = [e for e in result["events"][1:] if e["engine"] == 0]
    assert len(later) == 3


def test_ingest_automatic_fences_of_both_engines_in_one_cycle():
    # DR20: engine 0's slot 10 of event d and engine 1's slot 2 of event d + 8
    def slots(first_beat, engine, bank):
        return {(0, 0): [10], (8, 1): [2]}.get((first_beat, engine), [])

    state = model.IngestState.loaded()
    state.auto = 1
    result = model.ingest(event_beats(range(0, 200, 8)), state=state, ue_slots=slots)
    auto = [r for r in result["requests"] if r["source"] == "auto"]
    assert [(r["value"], r["result"]) for r in auto] == [(1, "granted"), (2, "refused")]
    assert auto[0]["cycle"] == auto[1]["cycle"] == 7 + 10 + 47
    assert state.fenced == 0b01


def test_ingest_software_fence_around_an_automatic_fence():
    def slots(first_beat, engine, bank):
        return [0] if first_beat == 0 else []

    report = 7 + 46
    for offset in range(-3, 4):
        state = model.IngestState.loaded()
        state.auto = 1
        ops = [model.op_fence(report + offset, 0b10, auto=1)]
        result = model.ingest(event_beats([0]), ops, state, ue_slots=slots)
        # The software request is checked in cycle n + 1, the automatic one in r + 1, and the
        # automatic one first when they meet
        if offset < 0:
            assert state.fenced == 0b10, offset
            assert [r["result"] for r in result["requests"]] == ["granted", "refused"]
        else:
            assert state.fenced == 0b01, offset
            assert [r["result"] for r in result["requests"]] == ["granted", "refused"]


def test_ingest_rejects_on_an_invalid_copy_of_the_swap_bank():
    # DR19: an event begins on engine 1 and pauses, engine 1 is fenced, a background load of
    # bank 1 fails its readback in engine 1 only, a swap is armed for the next event
    state = model.IngestState.loaded()
    stream = event_beats([0])
    stream += [(8 + b, False) for b in range(4)]
    stream += [(10000 + b, b == 3) for b in range(4)]
    stream += event_beats([10020, 10036])
    ops = [model.op_fence(100, 0b10), model.op_load_start(200, background=True),
           model.op_load_end(8000, rb_fail=0b10), model.op_arm(9000, 1)]
    result = model.ingest(stream, ops, state)
    assert result["loads"][-1]["result"] == model.LOAD_OK
    assert state.copy_valid == [[1, 1], [1, 0]]
    assert outcomes(result) == [model.OUTCOME_ACCEPTED, model.OUTCOME_REJECTED,
                                model.OUTCOME_ACCEPTED, model.OUTCOME_ACCEPTED]
    assert engines(result) == [0, 1, 0, 0]
    assert [e["bank"] for e in result["events"]] == [0, 1, 1, 1]
    assert [e["seq"] for e in result["events"]] == [0, None, 1, 2]
    assert state.active_bank == 1 and not state.armed


def test_ingest_load_with_a_fenced_engine():
    state = model.IngestState.loaded()
    ops = [model.op_load_start(0), model.op_load_end(100, rb_fail=0b10, rb_code=model.LOAD_ECC)]
    result = model.ingest([], ops, state)
    assert result["loads"][-1]["result"] == model.LOAD_ECC
    assert state.bank_valid[0] == 0 and state.copy_valid == [[0, 0], [0, 0]]
    ops = [model.op_fence(200, 0b10), model.op_load_start(300),
           model.op_load_end(400, rb_fail=0b10)]
    result = model.ingest([], ops, state)
    assert result["loads"][-1]["result"] == model.LOAD_OK
    assert state.bank_valid[0] == 1 and state.copy_valid == [[1, 0], [0, 0]]
    # The fenced engine may not return until a clean load
    ops = [model.op_fence(500, 0), model.op_load_start(600), model.op_load_end(700),
           model.op_fence(800, 0)]
    result = model.ingest([], ops, state)
    assert [r["result"] for r in result["requests"]] == ["refused", "granted"]
    assert state.fenced == 0


def test_ingest_automatic_fence_follows_the_bank_in_use():
    # DR21: a walk UE of the old bank after a swap does not fence
    def slots(first_beat, engine, bank):
        return [15] if bank == 0 and first_beat == 8 else []

    state = model.IngestState.loaded(banks=(0, 1))
    state.auto = 1
    ops = [model.op_arm(0, 2)]
    result = model.ingest(event_beats(range(0, 64, 8)), ops, state, ue_slots=slots)
    assert [e["bank"] for e in result["events"]] == [0, 0] + [1] * 6
    assert result["reports"][0]["bank"] == 0
    assert state.fenced == 0 and state.bank_ue[1][0] == 1
    assert [r["result"] for r in result["requests"]] == []

    # A scrub UE in the armed bank fences; one in the inactive bank without an arm does not
    state = model.IngestState.loaded(banks=(0, 1))
    state.auto = 1
    result = model.ingest([], [model.op_scrub_ue(10, 0, 1)], state)
    assert state.fenced == 0 and state.bank_ue[0][1] == 1
    state = model.IngestState.loaded(banks=(0, 1))
    state.auto = 1
    result = model.ingest([], [model.op_arm(0, 100), model.op_scrub_ue(10, 1, 1)], state)
    assert state.fenced == 0b10 and result["requests"][0]["cycle"] == 11


def test_ingest_arm_refused_with_a_ue_of_an_engine_in_service():
    state = model.IngestState.loaded(banks=(0, 1))
    state.bank_ue[1][1] = 1
    result = model.ingest([], [model.op_arm(0, 5)], state)
    assert result["arms"][0]["result"] == "refused"
    state.fenced = 0b10
    result = model.ingest([], [model.op_arm(10, 5)], state)
    assert result["arms"][0]["result"] == "armed"


def test_expect_with_errors_takes_given_engines():
    ens = model.random_ensemble(11, num_lanes=2, depth_min=7, depth_max=7)
    events = model.random_events(12, 6, ens)
    recipes = [(ens, None)] * model.NUM_BANKS
    plan = [model.ErrorFlip(1, 0, 0, 0, 0, 3)]
    decisions, reports = model.expect_with_errors(recipes, events, plan, num_lanes=2,
                                                  engines=[1, 1, 0, 0, 1, 0])
    assert list(decisions["corrected"]) == [1, 1, 0, 0, 1, 0]
    assert set(reports["engine"]) == {1}
    with pytest.raises(ValueError):
        model.expect_with_errors(recipes, events, plan, num_lanes=2, engines=[2] * 6)


def test_ingest_auto_takes_effect_after_its_write():
    # A report in cycle r is checked in cycle r + 1, with AUTO as it is in that cycle, so set by
    # a write whose BVALID is in cycle r + 1 or earlier
    def slots(first_beat, engine, bank):
        return [4] if first_beat == 0 else []

    report = 7 + 4 + model.UE_REPORT_DELAY
    for offset in range(-3, 3):
        state = model.IngestState.loaded()
        ops = [model.op_fence(report + offset, 0, auto=1)]
        result = model.ingest(event_beats([0]), ops, state, ue_slots=slots)
        assert state.fenced == (0b01 if offset <= 1 else 0), offset
        assert state.bank_ue[0][0] == 1 and state.auto == 1
        assert len(result["requests"]) == 1 + (offset <= 1)


def test_ingest_fence_during_a_load_decides_by_the_end():
    # Engine 1 fenced while its readback fails: the load succeeds; unfenced before the end: fails
    state = model.IngestState.loaded(banks=(0, 1))
    ops = [model.op_load_start(0), model.op_fence(50, 0b10), model.op_load_end(100, rb_fail=0b10)]
    result = model.ingest([], ops, state)
    assert result["loads"][-1]["result"] == model.LOAD_OK
    assert state.copy_valid == [[1, 1], [0, 1]]
    state = model.IngestState.loaded(banks=(0, 1))
    state.fenced = 0b10
    ops = [model.op_load_start(200, background=True), model.op_fence(250, 0),
           model.op_load_end(300, rb_fail=0b10, rb_code=model.LOAD_READBACK)]
    result = model.ingest([], ops, state)
    assert result["requests"][-1]["result"] == "granted"
    assert result["loads"][-1]["result"] == model.LOAD_READBACK
    assert state.bank_valid == [1, 0] and state.copy_valid == [[1, 0], [1, 0]]
