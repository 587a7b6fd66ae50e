#!/usr/bin/env python3
# Ophiuroid-BDT reference model

import argparse
import collections
import json
import struct
import sys
import time
import zlib

import numpy as np

# Geometry
NUM_FEATURES = 64
NUM_SLOTS = 16
DEPTH = 7
NUM_NODES = (1 << DEPTH) - 1
NUM_LEAVES = 1 << DEPTH
NUM_CLASSES = 8
NUM_REGIONS = 4
MAX_LANES = 32
BEAT_BYTES = 16
BURST_BEATS = 16

# Arithmetic limits
FEATURE_MIN = -(1 << 15)
FEATURE_MAX = (1 << 15) - 1
SCORE_W = 25
SCORE_MIN = -(1 << (SCORE_W - 1))
SCORE_MAX = (1 << (SCORE_W - 1)) - 1
SCORE_MASK = (1 << SCORE_W) - 1
SEQ_MASK = (1 << 32) - 1
COORD_MASK = (1 << 48) - 1

# Model banks and engines
NUM_BANKS = 2
NUM_ENGINES = 2

# Model memories of a lane: node levels 0 to 6, then the leaf
NUM_MEMORIES = DEPTH + 1
MEMORY_LEAF = DEPTH

# SECDED stored words
ECC_CHECK_W = 6
NODE_DATA_W = 23
LEAF_DATA_W = 16
NODE_WORD_W = NODE_DATA_W + ECC_CHECK_W
LEAF_WORD_W = LEAF_DATA_W + ECC_CHECK_W
ECC_CLEAN = 0
ECC_CORRECTED = 1
ECC_UNCORRECTABLE = 2
ECC_STATUS_NAMES = ("clean", "corrected", "uncorrectable")

# Data bits covered by each check bit, as the interface specification tabulates them
ECC_NODE_ROWS = (
    (0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 20, 21, 22),
    (0, 1, 2, 3, 10, 11, 12, 13, 14, 15, 20, 21, 22),
    (0, 4, 5, 6, 10, 11, 12, 16, 17, 18, 20, 21, 22),
    (1, 4, 7, 8, 10, 13, 14, 16, 17, 19, 20, 21),
    (2, 5, 7, 9, 11, 13, 15, 16, 18, 19, 20, 22),
    (3, 6, 8, 9, 12, 14, 15, 17, 18, 19, 21, 22),
)
ECC_LEAF_ROWS = (
    (0, 1, 2, 3, 4, 5, 6, 7, 8, 9),
    (0, 1, 2, 3, 10, 11, 12, 13, 14, 15),
    (0, 4, 5, 6, 10, 11, 12),
    (1, 4, 7, 8, 10, 13, 14),
    (2, 5, 7, 9, 11, 13, 15),
    (3, 6, 8, 9, 12, 14, 15),
)

# Model image
IMAGE_MAGIC = 0x4F504842
IMAGE_VERSION = 1
NODE_FIELD_BYTES = 3
LEAF_FIELD_BYTES = 2
BIAS_BEATS = 8
NODE_VECTORS = NUM_SLOTS * NUM_NODES
LEAF_VECTORS = NUM_SLOTS * NUM_LEAVES

# Padding node of a shallow tree
PAD_FEATURE = 0
PAD_THRESHOLD = FEATURE_MIN
PAD_DEFAULT_LEFT = 0

# File formats
ENSEMBLE_FORMAT = "ophiuroid-ensemble"
CONFIG_FORMAT = "ophiuroid-config"
FORMAT_VERSION = 1

EVENT_DTYPE = np.dtype([
    ("feature", "<i2", (NUM_FEATURES,)),
    ("invalid", "<u8"),
    ("coord", "<u8"),
    ("region", "u1"),
    ("pad", "u1", (7,)),
])

DECISION_DTYPE = np.dtype([
    ("seq", "<u4"),
    ("coord", "<u8"),
    ("region", "u1"),
    ("class", "u1"),
    ("score", "<i4"),
    ("code", "u1"),
    ("pass", "u1"),
    ("parity_err", "u1"),
    ("bank", "u1"),
    ("scores", "<i4", (NUM_CLASSES,)),
    ("corrected", "u1"),
    ("limited", "u1"),
    ("matched", "u1"),
])

# One walk report: kind 0 for a UE report, 1 for a CE report
REPORT_UE = 0
REPORT_CE = 1
REPORT_DTYPE = np.dtype([
    ("event", "<i8"),
    ("seq", "<i8"),
    ("kind", "u1"),
    ("engine", "u1"),
    ("bank", "u1"),
    ("slot", "u1"),
    ("lane", "u1"),
    ("memory", "u1"),
    ("address", "<u2"),
    ("syndrome", "u1"),
])


def _progress(message):
    print(f"oph_model: {message}", file=sys.stderr, flush=True)


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ---------------------------------------------------------------------------
# Image geometry


def node_vector_beats(num_lanes):
    return -(-(NODE_FIELD_BYTES * 8 * num_lanes) // 128)


def leaf_vector_beats(num_lanes):
    return -(-(LEAF_FIELD_BYTES * 8 * num_lanes) // 128)


def image_beats(num_lanes):
    """Image length in beats, trailer included, padding excluded."""
    return (1 + BIAS_BEATS + num_lanes + NODE_VECTORS * node_vector_beats(num_lanes)
            + LEAF_VECTORS * leaf_vector_beats(num_lanes) + 1)


def padded_image_beats(num_lanes):
    return -(-image_beats(num_lanes) // BURST_BEATS) * BURST_BEATS


def _check_lanes(num_lanes):
    if not 1 <= num_lanes <= MAX_LANES:
        raise ValueError(f"lanes must be 1 to {MAX_LANES}, got {num_lanes}")


# ---------------------------------------------------------------------------
# Ensemble JSON


def _check_int(name, value, low, high):
    if isinstance(value, bool) or not isinstance(value, (int, np.integer)):
        raise ValueError(f"{name} must be an integer, got {value!r}")
    if not low <= value <= high:
        raise ValueError(f"{name} = {value} is outside {low} to {high}")
    return int(value)


def _check_flag(name, value):
    if isinstance(value, bool):
        return int(value)
    return _check_int(name, value, 0, 1)


def _check_bias(bias):
    if len(bias) != NUM_REGIONS or any(len(row) != NUM_CLASSES for row in bias):
        raise ValueError("bias must be 4 rows of 8 values")
    return [[_check_int(f"bias[{r}][{c}]", bias[r][c], SCORE_MIN, SCORE_MAX)
             for c in range(NUM_CLASSES)] for r in range(NUM_REGIONS)]


def _check_tree(index, tree):
    if tree is None:
        return None
    name = f"tree {index}"
    depth = _check_int(f"{name} depth", tree["depth"], 1, DEPTH)
    nodes = (1 << depth) - 1
    checked = {
        "model": _check_int(f"{name} model", tree["model"], 0, NUM_REGIONS - 1),
        "class": _check_int(f"{name} class", tree["class"], 0, NUM_CLASSES - 1),
        "enabled": bool(_check_flag(f"{name} enabled", tree["enabled"])),
        "depth": depth,
    }
    for key, length in (("feature", nodes), ("threshold", nodes), ("default_left", nodes),
                        ("leaf", 1 << depth)):
        if len(tree[key]) != length:
            raise ValueError(f"{name} {key} has {len(tree[key])} entries, needs {length}")
    checked["feature"] = [_check_int(f"{name} feature", v, 0, NUM_FEATURES - 1)
                          for v in tree["feature"]]
    checked["threshold"] = [_check_int(f"{name} threshold", v, FEATURE_MIN, FEATURE_MAX)
                            for v in tree["threshold"]]
    checked["default_left"] = [_check_flag(f"{name} default_left", v)
                               for v in tree["default_left"]]
    checked["leaf"] = [_check_int(f"{name} leaf", v, FEATURE_MIN, FEATURE_MAX)
                       for v in tree["leaf"]]
    return checked


def check_ensemble(ens):
    """Validate an ensemble dict and return a normalised copy."""
    if ens.get("format") != ENSEMBLE_FORMAT:
        raise ValueError(f"format must be {ENSEMBLE_FORMAT!r}")
    if ens.get("version") != FORMAT_VERSION:
        raise ValueError(f"unsupported ensemble version {ens.get('version')!r}")
    trees = ens["trees"]
    if len(trees) > NUM_SLOTS * MAX_LANES:
        raise ValueError(f"{len(trees)} trees exceed {NUM_SLOTS * MAX_LANES}")
    return {
        "format": ENSEMBLE_FORMAT,
        "version": FORMAT_VERSION,
        "bias": _check_bias(ens["bias"]),
        "trees": [_check_tree(t, tree) for t, tree in enumerate(trees)],
    }


def load_ensemble(path):
    with open(path) as handle:
        return check_ensemble(json.load(handle))


def save_ensemble(ens, path):
    ens = check_ensemble(ens)

    # Write one tree per line to keep diffs readable
    lines = ["{",
             f'  "format": {json.dumps(ENSEMBLE_FORMAT)},',
             f'  "version": {FORMAT_VERSION},',
             f'  "bias": {json.dumps(ens["bias"])},',
             '  "trees": [']
    trees = [json.dumps(tree) for tree in ens["trees"]]
    lines += [f"    {text}," for text in trees[:-1]]
    lines += [f"    {text}" for text in trees[-1:]]
    lines += ["  ]", "}"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def random_ensemble(seed, num_lanes=32, depth_min=1, depth_max=7, disabled_fraction=0.1,
                    full_scale=None, bias=None, num_trees=None, regions=(0, 1, 2, 3),
                    classes=tuple(range(NUM_CLASSES)), extreme_fraction=0.02):
    """Random integer-coded ensemble. full_scale and bias take None, 'max' or 'min'."""
    _check_lanes(num_lanes)
    if not 1 <= depth_min <= depth_max <= DEPTH:
        raise ValueError("depths must satisfy 1 <= depth_min <= depth_max <= 7")
    rng = np.random.default_rng(seed)
    if num_trees is None:
        num_trees = NUM_SLOTS * num_lanes
    if num_trees > NUM_SLOTS * num_lanes:
        raise ValueError(f"{num_trees} trees do not fit {num_lanes} lanes")

    # Draw the bias table
    if bias == "max":
        bias_table = [[SCORE_MAX] * NUM_CLASSES for _ in range(NUM_REGIONS)]
    elif bias == "min":
        bias_table = [[SCORE_MIN] * NUM_CLASSES for _ in range(NUM_REGIONS)]
    elif bias is None:
        bias_table = rng.integers(-(1 << 15), 1 << 15, (NUM_REGIONS, NUM_CLASSES)).tolist()
    else:
        bias_table = [list(row) for row in bias]

    trees = []
    for _ in range(num_trees):
        depth = int(rng.integers(depth_min, depth_max + 1))
        nodes = (1 << depth) - 1

        # Draw thresholds with some at the rails
        threshold = rng.integers(FEATURE_MIN, FEATURE_MAX + 1, nodes)
        extreme = rng.random(nodes)
        threshold[extreme < extreme_fraction] = FEATURE_MIN
        threshold[extreme > 1 - extreme_fraction] = FEATURE_MAX

        # Draw leaves
        if full_scale == "max":
            leaf = np.full(1 << depth, FEATURE_MAX)
        elif full_scale == "min":
            leaf = np.full(1 << depth, FEATURE_MIN)
        elif full_scale is None:
            leaf = rng.integers(FEATURE_MIN, FEATURE_MAX + 1, 1 << depth)
        else:
            raise ValueError(f"full_scale must be None, 'max' or 'min', got {full_scale!r}")

        trees.append({
            "model": int(rng.choice(regions)),
            "class": int(rng.choice(classes)),
            "enabled": bool(rng.random() >= disabled_fraction),
            "depth": depth,
            "feature": rng.integers(0, NUM_FEATURES, nodes).tolist(),
            "threshold": threshold.tolist(),
            "default_left": rng.integers(0, 2, nodes).tolist(),
            "leaf": leaf.tolist(),
        })
    return check_ensemble({"format": ENSEMBLE_FORMAT, "version": FORMAT_VERSION,
                           "bias": bias_table, "trees": trees})


# ---------------------------------------------------------------------------
# Depth-7 model arrays


def model_arrays(ens, num_lanes=32):
    """Padded depth-7 tables per lane and slot, as the image holds them."""
    _check_lanes(num_lanes)
    ens = check_ensemble(ens)
    trees = ens["trees"]
    if len(trees) > NUM_SLOTS * num_lanes:
        raise ValueError(f"{len(trees)} trees do not fit {num_lanes} lanes")
    shape = (num_lanes, NUM_SLOTS)
    arrays = {
        "bias": np.array(ens["bias"], dtype=np.int64),
        "enable": np.zeros(shape, dtype=bool),
        "model": np.zeros(shape, dtype=np.uint8),
        "class": np.zeros(shape, dtype=np.uint8),
        "feature": np.zeros(shape + (NUM_NODES,), dtype=np.uint8),
        "threshold": np.zeros(shape + (NUM_NODES,), dtype=np.int16),
        "default_left": np.zeros(shape + (NUM_NODES,), dtype=bool),
        "leaf": np.zeros(shape + (NUM_LEAVES,), dtype=np.int16),
    }
    for t, tree in enumerate(trees):
        if tree is None:
            continue
        lane, slot = divmod(t, NUM_SLOTS)
        depth = tree["depth"]
        nodes = (1 << depth) - 1
        arrays["enable"][lane, slot] = tree["enabled"]
        arrays["model"][lane, slot] = tree["model"]
        arrays["class"][lane, slot] = tree["class"]

        # Fill the levels below the tree with always-right nodes
        feature = np.full(NUM_NODES, PAD_FEATURE)
        threshold = np.full(NUM_NODES, PAD_THRESHOLD)
        default_left = np.full(NUM_NODES, PAD_DEFAULT_LEFT)
        feature[:nodes] = tree["feature"]
        threshold[:nodes] = tree["threshold"]
        default_left[:nodes] = tree["default_left"]
        arrays["feature"][lane, slot] = feature
        arrays["threshold"][lane, slot] = threshold
        arrays["default_left"][lane, slot] = default_left.astype(bool)

        # Repeat each leaf over its padded subtree, so every path below it gives the same value
        arrays["leaf"][lane, slot] = np.repeat(tree["leaf"], 1 << (DEPTH - depth))
    return arrays


# ---------------------------------------------------------------------------
# Model image


def pack(ens, num_lanes=32):
    arrays = model_arrays(ens, num_lanes)
    nv = node_vector_beats(num_lanes)
    lv = leaf_vector_beats(num_lanes)
    beats = image_beats(num_lanes)

    # Header
    header = struct.pack("<IBBBBBBIH", IMAGE_MAGIC, IMAGE_VERSION, num_lanes, NUM_SLOTS,
                         DEPTH, NUM_CLASSES, NUM_REGIONS, beats, 0)

    # Bias table, sign-extended to 32 bits
    bias = arrays["bias"].reshape(-1).astype("<i4").tobytes()

    # Slot tags
    tags = (arrays["enable"].astype(np.uint8) | (arrays["model"] << 1)
            | (arrays["class"] << 3)).astype(np.uint8).tobytes()

    # Node vectors, level by level, address slot x 2^k + path
    fields = ((arrays["threshold"].astype(np.int64) & 0xFFFF)
              | (arrays["feature"].astype(np.int64) << 16)
              | (arrays["default_left"].astype(np.int64) << 22))
    levels = []
    for k in range(DEPTH):
        level = fields[:, :, (1 << k) - 1:(1 << (k + 1)) - 1]
        levels.append(level.reshape(num_lanes, NUM_SLOTS << k).T)
    vectors = np.concatenate(levels)
    node_bytes = np.zeros((NODE_VECTORS, nv * BEAT_BYTES), dtype=np.uint8)
    for b in range(NODE_FIELD_BYTES):
        node_bytes[:, b:NODE_FIELD_BYTES * num_lanes:NODE_FIELD_BYTES] = (vectors >> (8 * b)) & 0xFF

    # Leaf vectors, address slot x 128 + leaf
    leaves = np.ascontiguousarray(arrays["leaf"].reshape(num_lanes, LEAF_VECTORS).T, dtype="<i2")
    leaf_bytes = np.zeros((LEAF_VECTORS, lv * BEAT_BYTES), dtype=np.uint8)
    leaf_bytes[:, :LEAF_FIELD_BYTES * num_lanes] = leaves.view(np.uint8).reshape(LEAF_VECTORS, -1)

    # CRC trailer and burst padding
    body = header + bias + tags + node_bytes.tobytes() + leaf_bytes.tobytes()
    assert len(body) == (beats - 1) * BEAT_BYTES
    trailer = struct.pack("<I", zlib.crc32(body)) + bytes(12)
    padding = bytes((padded_image_beats(num_lanes) - beats) * BEAT_BYTES)
    return body + trailer + padding


def unpack(image, num_lanes=32, check_crc=True):
    """Parse an image back into the depth-7 arrays of model_arrays, plus header and CRC."""
    _check_lanes(num_lanes)
    beats = image_beats(num_lanes)
    if len(image) < beats * BEAT_BYTES:
        raise ValueError(f"image has {len(image)} bytes, needs {beats * BEAT_BYTES}")
    data = np.frombuffer(bytes(image), dtype=np.uint8)
    nv = node_vector_beats(num_lanes)
    lv = leaf_vector_beats(num_lanes)

    # Header
    magic, version, lanes, slots, depth, classes, regions, length, _ = struct.unpack(
        "<IBBBBBBIH", bytes(data[:BEAT_BYTES]))
    header = {"magic": magic, "version": version, "lanes": lanes, "slots": slots,
              "depth": depth, "classes": classes, "regions": regions, "beats": length}
    if magic != IMAGE_MAGIC or version != IMAGE_VERSION:
        raise ValueError(f"bad header magic 0x{magic:08x} version {version}")
    expected = (num_lanes, NUM_SLOTS, DEPTH, NUM_CLASSES, NUM_REGIONS, beats)
    if (lanes, slots, depth, classes, regions, length) != expected:
        raise ValueError(f"image geometry {header} does not match {num_lanes} lanes")

    # CRC trailer
    crc_offset = (beats - 1) * BEAT_BYTES
    crc = struct.unpack("<I", bytes(data[crc_offset:crc_offset + 4]))[0]
    computed = zlib.crc32(bytes(data[:crc_offset]))
    if check_crc and crc != computed:
        raise ValueError(f"CRC trailer 0x{crc:08x} differs from computed 0x{computed:08x}")
    offset = BEAT_BYTES

    # Bias table, bits 24:0 of each field
    fields = data[offset:offset + BIAS_BEATS * BEAT_BYTES].view("<u4").astype(np.int64)
    bias = ((fields & SCORE_MASK) ^ (1 << (SCORE_W - 1))) - (1 << (SCORE_W - 1))
    offset += BIAS_BEATS * BEAT_BYTES

    # Slot tags
    tags = data[offset:offset + num_lanes * BEAT_BYTES].reshape(num_lanes, BEAT_BYTES)
    offset += num_lanes * BEAT_BYTES

    # Node vectors
    size = NODE_VECTORS * nv * BEAT_BYTES
    node_bytes = data[offset:offset + size].reshape(NODE_VECTORS, nv * BEAT_BYTES)
    offset += size
    vectors = np.zeros((NODE_VECTORS, num_lanes), dtype=np.int64)
    for b in range(NODE_FIELD_BYTES):
        vectors |= node_bytes[:, b:NODE_FIELD_BYTES * num_lanes:NODE_FIELD_BYTES].astype(
            np.int64) << (8 * b)
    node_fields = np.zeros((num_lanes, NUM_SLOTS, NUM_NODES), dtype=np.int64)
    start = 0
    for k in range(DEPTH):
        count = NUM_SLOTS << k
        level = vectors[start:start + count].T.reshape(num_lanes, NUM_SLOTS, 1 << k)
        node_fields[:, :, (1 << k) - 1:(1 << (k + 1)) - 1] = level
        start += count

    # Leaf vectors
    size = LEAF_VECTORS * lv * BEAT_BYTES
    leaf_bytes = data[offset:offset + size].reshape(LEAF_VECTORS, lv * BEAT_BYTES)
    leaves = np.ascontiguousarray(leaf_bytes[:, :LEAF_FIELD_BYTES * num_lanes]).view("<i2")

    return {
        "header": header,
        "crc": crc,
        "bias": bias.reshape(NUM_REGIONS, NUM_CLASSES),
        "enable": (tags & 1).astype(bool),
        "model": ((tags >> 1) & 3).astype(np.uint8),
        "class": ((tags >> 3) & 7).astype(np.uint8),
        "feature": ((node_fields >> 16) & 0x3F).astype(np.uint8),
        "threshold": (node_fields & 0xFFFF).astype(np.uint16).view(np.int16),
        "default_left": ((node_fields >> 22) & 1).astype(bool),
        "leaf": leaves.T.reshape(num_lanes, NUM_SLOTS, NUM_LEAVES).copy(),
    }


def image_beat_values(image):
    """The image as a list of 128-bit integers, beat 0 first."""
    return [int.from_bytes(image[i:i + BEAT_BYTES], "little")
            for i in range(0, len(image), BEAT_BYTES)]


def write_image_hex(path, image):
    with open(path, "w") as handle:
        for value in image_beat_values(image):
            handle.write(f"{value:032x}\n")


# ---------------------------------------------------------------------------
# Event file


def read_events(path):
    data = np.fromfile(path, dtype=np.uint8)
    if data.size % EVENT_DTYPE.itemsize:
        raise ValueError(f"{path}: {data.size} bytes is not a whole number of events")
    events = data.view(EVENT_DTYPE).copy()
    if np.any(events["region"] >= NUM_REGIONS):
        raise ValueError(f"{path}: region above {NUM_REGIONS - 1}")
    events["coord"] &= np.uint64(COORD_MASK)
    return events


def write_events(path, events):
    events = np.asarray(events, dtype=EVENT_DTYPE).copy()
    events["coord"] &= np.uint64(COORD_MASK)
    events["pad"] = 0
    events.tofile(path)


def make_events(count):
    return np.zeros(count, dtype=EVENT_DTYPE)


def _ensemble_thresholds(ens):
    """Thresholds of the real nodes of enabled trees, per feature."""
    found = [[] for _ in range(NUM_FEATURES)]
    for tree in ens["trees"]:
        if tree is None or not tree["enabled"]:
            continue
        for feature, threshold in zip(tree["feature"], tree["threshold"]):
            found[feature].append(threshold)
    return [np.unique(np.array(values, dtype=np.int64)) for values in found]


def random_events(seed, count, ens=None, invalid_fraction=0.02, threshold_hit_fraction=0.2,
                  all_invalid_fraction=0.01, regions=(0, 1, 2, 3), extreme_fraction=0.02):
    rng = np.random.default_rng(seed)
    events = make_events(count)
    if count == 0:
        return events

    # Draw features with some at the rails
    feature = rng.integers(FEATURE_MIN, FEATURE_MAX + 1, (count, NUM_FEATURES))
    extreme = rng.random((count, NUM_FEATURES))
    feature[extreme < extreme_fraction] = FEATURE_MIN
    feature[extreme > 1 - extreme_fraction] = FEATURE_MAX

    # Put some features exactly on a threshold of the ensemble
    if ens is not None:
        thresholds = _ensemble_thresholds(check_ensemble(ens))
        hit = rng.random((count, NUM_FEATURES)) < threshold_hit_fraction
        for f in range(NUM_FEATURES):
            rows = np.nonzero(hit[:, f])[0]
            if thresholds[f].size and rows.size:
                feature[rows, f] = rng.choice(thresholds[f], rows.size)

    # Draw invalid flags, and whole events with every feature invalid
    flags = rng.random((count, NUM_FEATURES)) < invalid_fraction
    all_invalid = rng.random(count) < all_invalid_fraction
    if all_invalid_fraction > 0 and not all_invalid.any():
        all_invalid[rng.integers(count)] = True
    flags[all_invalid] = True
    weights = np.uint64(1) << np.arange(NUM_FEATURES, dtype=np.uint64)
    events["invalid"] = (flags.astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)

    events["feature"] = feature
    events["coord"] = rng.integers(0, 1 << 48, count, dtype=np.uint64)
    events["region"] = rng.choice(np.array(regions, dtype=np.uint8), count)
    return events


def invalid_matrix(events):
    """Invalid flags as an (n, 64) boolean array."""
    shifts = np.arange(NUM_FEATURES, dtype=np.uint64)
    return ((events["invalid"][:, None] >> shifts) & np.uint64(1)).astype(bool)


# ---------------------------------------------------------------------------
# Scores


def _walk(node_words, words, leaf):
    """Leaf values of every tree for every event, as an (events, trees) array.

    A feature word holds value + 2^15 in bits 15:0 and the invalid flag in bit 16. A node
    word holds threshold + 2^15 in bits 15:0, the feature in bits 21:16 and default-left in
    bit 22, so one gather fetches each.
    """
    count = words.shape[0]
    trees = np.arange(leaf.size // NUM_LEAVES, dtype=np.int32)[None, :]
    node_base = trees * NUM_NODES
    row_base = (np.arange(count, dtype=np.int32) * NUM_FEATURES)[:, None]
    words = words.reshape(-1)
    node = np.repeat(node_base, count, axis=0)
    for _ in range(DEPTH):
        node_word = node_words[node]
        feature_word = words[row_base + ((node_word >> 16) & 0x3F)]
        right = feature_word >= (node_word & 0xFFFF)

        # Invalid features take the default side
        right &= ((feature_word >> 16) & (node_word >> 22)) == 0

        # Step to child 2i+1 or 2i+2 of heap node i
        node = 2 * node - node_base + 1 + right

    # Heap nodes 127 to 254 of a tree are its leaves
    return leaf[node - NUM_NODES + trees]


def feature_words(events):
    """Per event and feature, value + 2^15 in bits 15:0 and the invalid flag in bit 16."""
    events = np.asarray(events, dtype=EVENT_DTYPE)
    return ((events["feature"].astype(np.int32) - FEATURE_MIN)
            | (invalid_matrix(events).astype(np.int32) << 16))


def array_sums(arrays, events, chunk_elements=1 << 17):
    """Exact class sums with the bias, before saturation, from depth-7 arrays."""
    events = np.asarray(events, dtype=EVENT_DTYPE)
    count = len(events)
    words = feature_words(events)
    regions = events["region"].astype(np.int64)
    sums = np.zeros((count, NUM_CLASSES), dtype=np.int64)

    enable = arrays["enable"].reshape(-1)
    model = arrays["model"].reshape(-1)
    tree_class = arrays["class"].reshape(-1)
    all_words = ((arrays["threshold"].astype(np.int32) - FEATURE_MIN)
                 | (arrays["feature"].astype(np.int32) << 16)
                 | (arrays["default_left"].astype(np.int32) << 22)).reshape(-1, NUM_NODES)
    for r in range(NUM_REGIONS):
        rows = np.nonzero(regions == r)[0]
        selected = np.nonzero(enable & (model == r))[0]
        if rows.size == 0 or selected.size == 0:
            continue

        # Group the region's trees by class for one reduction per chunk
        selected = selected[np.argsort(tree_class[selected], kind="stable")]
        classes = tree_class[selected]
        starts = np.nonzero(np.r_[True, classes[1:] != classes[:-1]])[0]
        group_classes = classes[starts]
        node_words = all_words[selected].reshape(-1)
        leaf = arrays["leaf"].reshape(-1, NUM_LEAVES)[selected].reshape(-1).astype(np.int64)

        # Walk in chunks to bound memory
        step = max(1, chunk_elements // selected.size)
        for begin in range(0, rows.size, step):
            chunk = rows[begin:begin + step]
            leaves = _walk(node_words, words[chunk], leaf)
            sums[chunk[:, None], group_classes[None, :]] += np.add.reduceat(leaves, starts, axis=1)

    sums += arrays["bias"][regions]
    return sums


def array_scores(arrays, events, chunk_elements=1 << 17):
    """Saturated class scores from depth-7 arrays (model_arrays or unpack)."""
    return np.clip(array_sums(arrays, events, chunk_elements), SCORE_MIN, SCORE_MAX)


def scores(ens, events, num_lanes=32):
    return array_scores(model_arrays(ens, num_lanes), events)


def image_scores(image, events, num_lanes=32):
    return array_scores(unpack(image, num_lanes), events)


# ---------------------------------------------------------------------------
# Decision configuration


def default_config():
    return {"class_en": [0xFF] * NUM_REGIONS,
            "thresh": [[0] * NUM_CLASSES for _ in range(NUM_REGIONS)],
            "code": [[0] * NUM_CLASSES for _ in range(NUM_REGIONS)]}


def check_config(config):
    if "format" in config and config["format"] != CONFIG_FORMAT:
        raise ValueError(f"format must be {CONFIG_FORMAT!r}")
    if "version" in config and config["version"] != FORMAT_VERSION:
        raise ValueError(f"unsupported config version {config['version']!r}")
    class_en = config["class_en"]
    thresh = config["thresh"]
    code = config["code"]
    if len(class_en) != NUM_REGIONS or len(thresh) != NUM_REGIONS or len(code) != NUM_REGIONS:
        raise ValueError("class_en, thresh and code need one entry per region")
    if any(len(row) != NUM_CLASSES for row in list(thresh) + list(code)):
        raise ValueError("thresh and code rows need one entry per class")
    return {
        "class_en": [_check_int(f"class_en[{r}]", class_en[r], 0, 0xFF)
                     for r in range(NUM_REGIONS)],
        "thresh": [[_check_int(f"thresh[{r}][{c}]", thresh[r][c], SCORE_MIN, SCORE_MAX)
                    for c in range(NUM_CLASSES)] for r in range(NUM_REGIONS)],
        "code": [[_check_int(f"code[{r}][{c}]", code[r][c], 0, 15)
                  for c in range(NUM_CLASSES)] for r in range(NUM_REGIONS)],
    }


def load_config(path):
    with open(path) as handle:
        return check_config(json.load(handle))


def save_config(config, path):
    config = check_config(config)
    with open(path, "w") as handle:
        handle.write("{\n")
        handle.write(f'  "format": {json.dumps(CONFIG_FORMAT)},\n')
        handle.write(f'  "version": {FORMAT_VERSION},\n')
        handle.write(f'  "class_en": {json.dumps(config["class_en"])},\n')
        handle.write(f'  "thresh": {json.dumps(config["thresh"])},\n')
        handle.write(f'  "code": {json.dumps(config["code"])}\n')
        handle.write("}\n")


def config_registers(config):
    """(offset, value) pairs of the decision registers for a configuration."""
    config = check_config(config)
    writes = []
    for r in range(NUM_REGIONS):
        writes.append((0x100 + 4 * r, config["class_en"][r]))
    for r in range(NUM_REGIONS):
        writes.append((0x140 + 4 * r, sum(v << (4 * c) for c, v in enumerate(config["code"][r]))))
    for r in range(NUM_REGIONS):
        for c in range(NUM_CLASSES):
            writes.append((0x200 + 32 * r + 4 * c, config["thresh"][r][c] & SCORE_MASK))
    return writes


# ---------------------------------------------------------------------------
# Decision


def decide(scores, regions, config):
    config = check_config(config)
    scores = np.asarray(scores, dtype=np.int64).reshape(-1, NUM_CLASSES)
    regions = np.asarray(regions, dtype=np.int64).reshape(-1)
    class_en = np.array(config["class_en"], dtype=np.int64)[regions]
    enabled = ((class_en[:, None] >> np.arange(NUM_CLASSES)) & 1).astype(bool)

    # Pick the highest enabled score, argmax keeps the lowest index on a tie
    masked = np.where(enabled, scores, np.int64(SCORE_MIN) - 1)
    winner = np.argmax(masked, axis=1)
    any_enabled = enabled.any(axis=1)
    winner = np.where(any_enabled, winner, 0)
    score = np.where(any_enabled, scores[np.arange(len(scores)), winner], 0)

    threshold = np.array(config["thresh"], dtype=np.int64)[regions, winner]
    passed = any_enabled & (score >= threshold)
    code = np.where(passed, np.array(config["code"], dtype=np.int64)[regions, winner], 0)
    return {"class": winner.astype(np.int64), "score": score.astype(np.int64),
            "pass": passed, "code": code.astype(np.int64)}


def expect(ens, events, config=None, num_lanes=32, first_seq=0, bank=0):
    """Expected decisions of the accepted events, in order, all decided in one bank."""
    events = np.asarray(events, dtype=EVENT_DTYPE)
    class_scores = scores(ens, events, num_lanes)
    return decisions_from_scores(class_scores, events, config, first_seq, bank)


def _check_bank(bank):
    return _check_int("bank", bank, 0, NUM_BANKS - 1)


def bank_of_events(count, swap_seqs=(), active_bank=0, first_seq=0):
    """Bank of each of count accepted events, numbered from first_seq.

    Each entry of swap_seqs is a swap: the event with that sequence number and every later
    event use the other bank. A sequence number that no event carries swaps nothing.
    """
    bank = _check_bank(active_bank)
    seqs = (first_seq + np.arange(count, dtype=np.int64)) & SEQ_MASK
    banks = np.full(count, bank, dtype=np.uint8)
    for swap in swap_seqs:
        hits = np.nonzero(seqs == (int(swap) & SEQ_MASK))[0]
        if hits.size:
            banks[hits[0]:] ^= 1
    return banks


def _model_scores(bank_model, events, num_lanes):
    """Class scores of a bank's model, given as an ensemble or as a packed image."""
    if isinstance(bank_model, (bytes, bytearray, memoryview)):
        return image_scores(bytes(bank_model), events, num_lanes)
    return scores(bank_model, events, num_lanes)


def expect_swap(recipes, events, swap_seqs=(), active_bank=0, num_lanes=32, first_seq=0):
    """Expected decisions across swaps between model banks.

    recipes holds one (model, config) pair per bank, the model as an ensemble or a packed
    image and the config as for expect (None for the reset values). Every event is taken as
    accepted and is decided with the model and configuration of its bank (bank_of_events).
    """
    if len(recipes) != NUM_BANKS:
        raise ValueError(f"recipes need one entry per bank, got {len(recipes)}")
    events = np.asarray(events, dtype=EVENT_DTYPE)
    banks = bank_of_events(len(events), swap_seqs, active_bank, first_seq)
    decisions = np.zeros(len(events), dtype=DECISION_DTYPE)
    for bank, (bank_model, config) in enumerate(recipes):
        rows = np.nonzero(banks == bank)[0]
        if rows.size == 0:
            continue
        class_scores = _model_scores(bank_model, events[rows], num_lanes)
        decisions[rows] = decisions_from_scores(class_scores, events[rows], config, 0, bank)
    decisions["seq"] = (first_seq + np.arange(len(events), dtype=np.int64)) & SEQ_MASK
    return decisions


def decisions_from_scores(class_scores, events, config=None, first_seq=0, bank=0):
    config = default_config() if config is None else config
    outcome = decide(class_scores, events["region"], config)
    decisions = np.zeros(len(events), dtype=DECISION_DTYPE)
    decisions["seq"] = (first_seq + np.arange(len(events), dtype=np.int64)) & SEQ_MASK
    decisions["coord"] = events["coord"] & np.uint64(COORD_MASK)
    decisions["region"] = events["region"]
    decisions["class"] = outcome["class"]
    decisions["score"] = outcome["score"]
    decisions["code"] = outcome["code"]
    decisions["pass"] = outcome["pass"]
    decisions["parity_err"] = 0
    decisions["corrected"] = 0
    decisions["bank"] = _check_bank(bank)
    decisions["scores"] = class_scores
    return decisions


def _error_flags(d):
    """Field 8 of an expected line: bit 0 uncorrectable, bit 1 corrected."""
    return int(bool(d["parity_err"])) | int(bool(d["corrected"])) << 1


def _decision_line(d):
    fields = [f"{int(d['seq']):08x}", f"{int(d['coord']):012x}", f"{int(d['region']):x}",
              f"{int(d['class']):x}", f"{int(d['score']) & SCORE_MASK:07x}",
              f"{int(d['code']):x}", f"{int(d['pass']):x}", f"{_error_flags(d):x}",
              f"{int(d['bank']):x}"]
    fields += [f"{int(s) & SCORE_MASK:07x}" for s in d["scores"]]
    fields += [f"{int(bool(d['limited'])):x}", f"{int(bool(d['matched'])):x}"]
    return " ".join(fields)


def write_expected(path, decisions):
    with open(path, "w") as handle:
        for d in decisions:
            handle.write(_decision_line(d) + "\n")


def read_expected(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            # Lines of version 1.4 and earlier end after the scores
            if len(fields) not in (17, 19):
                raise ValueError(f"{path}:{number}: expected 19 fields, got {len(fields)}")
            values = [int(v, 16) for v in fields] + [0, 0]
            rows.append((values[0], values[1], values[2], values[3],
                         _signed(values[4], SCORE_W), values[5], values[6], values[7] & 1,
                         values[8], [_signed(v, SCORE_W) for v in values[9:17]],
                         values[7] >> 1 & 1, values[17], values[18]))
    return np.array(rows, dtype=DECISION_DTYPE)


def record_beats(decision):
    """The three 128-bit record beats of one decision."""
    beat0 = ((int(decision["seq"]) & SEQ_MASK)
             | (int(decision["coord"]) & COORD_MASK) << 32
             | (int(decision["region"]) & 0x3) << 80
             | (int(bool(decision["matched"]))) << 83
             | (int(decision["class"]) & 0x7) << 84
             | (int(decision["bank"]) & 0x1) << 87
             | (int(decision["code"]) & 0xF) << 88
             | (int(bool(decision["pass"]))) << 92
             | (int(bool(decision["parity_err"]))) << 93
             | (int(bool(decision["corrected"]))) << 94
             | (int(bool(decision["limited"]))) << 95
             | (int(decision["score"]) & 0xFFFFFFFF) << 96)
    words = [int(s) & 0xFFFFFFFF for s in decision["scores"]]
    beat1 = sum(w << (32 * i) for i, w in enumerate(words[:4]))
    beat2 = sum(w << (32 * i) for i, w in enumerate(words[4:]))
    return beat0, beat1, beat2


# ---------------------------------------------------------------------------
# SECDED code


def _ecc_rows(width):
    if width == NODE_DATA_W:
        return ECC_NODE_ROWS
    if width == LEAF_DATA_W:
        return ECC_LEAF_ROWS
    raise ValueError(f"data width must be {NODE_DATA_W} or {LEAF_DATA_W}, got {width}")


def ecc_row_masks(width=NODE_DATA_W):
    """The data bits of each check bit, as one mask per check bit."""
    return tuple(sum(1 << bit for bit in row) for row in _ecc_rows(width))


def ecc_column(bit, width=NODE_DATA_W):
    """The check bits that cover one data bit, as a 6-bit value."""
    return sum(1 << j for j, row in enumerate(_ecc_rows(width)) if bit in row)


def ecc_columns(width=NODE_DATA_W):
    return tuple(ecc_column(bit, width) for bit in range(width))


def _check_data(data, width):
    data = int(data)
    if not 0 <= data < 1 << width:
        raise ValueError(f"data 0x{data:x} does not fit {width} bits")
    return data


def ecc_encode(data, width=NODE_DATA_W):
    """Check bits of a data word: check bit j is the XOR of the data bits in row j."""
    data = _check_data(data, width)
    check = 0
    for j, mask in enumerate(ecc_row_masks(width)):
        check |= (bin(data & mask).count("1") & 1) << j
    return check


def ecc_store(data, width=NODE_DATA_W):
    """Stored word: data in the low bits, check bits above them."""
    data = _check_data(data, width)
    return data | ecc_encode(data, width) << width


def ecc_split(word, width=NODE_DATA_W):
    """(data, check) of a stored word."""
    word = int(word)
    if not 0 <= word < 1 << (width + ECC_CHECK_W):
        raise ValueError(f"word 0x{word:x} does not fit {width + ECC_CHECK_W} bits")
    return word & ((1 << width) - 1), word >> width


def ecc_syndrome(data, check, width=NODE_DATA_W):
    return (int(check) & ((1 << ECC_CHECK_W) - 1)) ^ ecc_encode(data, width)


def ecc_classify(syndrome, width=NODE_DATA_W):
    syndrome = int(syndrome)
    if syndrome == 0:
        return ECC_CLEAN
    if syndrome in ecc_columns(width):
        return ECC_CORRECTED
    if bin(syndrome).count("1") == 1:
        return ECC_CORRECTED
    return ECC_UNCORRECTABLE


def ecc_flip_mask(syndrome, width=NODE_DATA_W):
    """Data bits that the decoder inverts: the data bit whose column equals the syndrome."""
    columns = ecc_columns(width)
    return 1 << columns.index(syndrome) if syndrome and syndrome in columns else 0


def ecc_decode(word, width=NODE_DATA_W):
    """(status, syndrome, data used) of one stored word."""
    data, check = ecc_split(word, width)
    syndrome = ecc_syndrome(data, check, width)
    return ecc_classify(syndrome, width), syndrome, data ^ ecc_flip_mask(syndrome, width)


_ECC_TABLES = {}


def _ecc_table(width):
    """Status and flip mask of every syndrome, from the scalar rules."""
    if width not in _ECC_TABLES:
        syndromes = range(1 << ECC_CHECK_W)
        _ECC_TABLES[width] = (
            np.array([ecc_classify(s, width) for s in syndromes], dtype=np.uint8),
            np.array([ecc_flip_mask(s, width) for s in syndromes], dtype=np.int64))
    return _ECC_TABLES[width]


def ecc_encode_array(data, width=NODE_DATA_W):
    data = np.asarray(data, dtype=np.int64)
    check = np.zeros(data.shape, dtype=np.int64)
    for j, mask in enumerate(ecc_row_masks(width)):
        check |= (np.bitwise_count(data & mask).astype(np.int64) & 1) << j
    return check


def ecc_decode_array(words, width=NODE_DATA_W):
    """Arrays of status, syndrome and data used for an array of stored words."""
    words = np.asarray(words, dtype=np.int64)
    data = words & ((1 << width) - 1)
    syndrome = ((words >> width) & ((1 << ECC_CHECK_W) - 1)) ^ ecc_encode_array(data, width)
    status, flips = _ecc_table(width)
    return status[syndrome], syndrome, data ^ flips[syndrome]


def ecc_vectors(seed=1, words=64):
    """Decoder test vectors: (kind, width, stored, error, syndrome, status, flip, corrected).

    Kind 0 is a stored word with an error pattern: none, every single bit, every pair of
    bits and every triple of check bits. Kind 1 is a bare syndrome, all 64 of them.
    """
    rng = np.random.default_rng(seed)
    vectors = []
    for width in (NODE_DATA_W, LEAF_DATA_W):
        if words < width + 2:
            raise ValueError(f"words must be at least {width + 2}")

        # Draw all-zero, all-one, walking-one and random data words
        data_words = [0, (1 << width) - 1] + [1 << bit for bit in range(width)]
        data_words += [int(v) for v in rng.integers(0, 1 << width, words - len(data_words))]
        stored_width = width + ECC_CHECK_W
        patterns = [0] + [1 << bit for bit in range(stored_width)]
        patterns += [(1 << a) | (1 << b) for a in range(stored_width)
                     for b in range(a + 1, stored_width)]
        patterns += [(1 << width) * ((1 << a) | (1 << b) | (1 << c))
                     for a in range(ECC_CHECK_W) for b in range(a + 1, ECC_CHECK_W)
                     for c in range(b + 1, ECC_CHECK_W)]
        for data in data_words:
            stored = ecc_store(data, width)
            for error in patterns:
                status, syndrome, corrected = ecc_decode(stored ^ error, width)
                flip = ecc_flip_mask(syndrome, width)
                vectors.append((0, width, stored, error, syndrome, status, flip, corrected))
        for syndrome in range(1 << ECC_CHECK_W):
            vectors.append((1, width, 0, 0, syndrome, ecc_classify(syndrome, width),
                            ecc_flip_mask(syndrome, width), 0))
    return vectors


def write_ecc_vectors(path, seed=1, words=64):
    """The vectors of ecc_vectors, a count line first, then eight hex fields a line."""
    vectors = ecc_vectors(seed, words)
    with open(path, "w") as handle:
        handle.write(f"{len(vectors)}\n")
        for vector in vectors:
            handle.write(" ".join(f"{v:x}" for v in vector) + "\n")
    return len(vectors)


# ---------------------------------------------------------------------------
# Model memories


def memory_depth(memory):
    """Words in a memory: 16 x 2^k at node level k, 2,048 in the leaf memory."""
    memory = _check_int("memory", memory, 0, MEMORY_LEAF)
    return NUM_SLOTS << memory if memory < MEMORY_LEAF else LEAF_VECTORS


def memory_data_width(memory):
    return LEAF_DATA_W if _check_int("memory", memory, 0, MEMORY_LEAF) == MEMORY_LEAF \
        else NODE_DATA_W


def memory_word_width(memory):
    return memory_data_width(memory) + ECC_CHECK_W


def memory_slot(memory, address):
    """Slot of the tree that owns an address: address div 2^k, or div 128 for the leaf."""
    return int(address) >> (DEPTH if memory == MEMORY_LEAF else int(memory))


def memory_path(memory, address):
    """Path bits taken before the read, the address within the slot's part."""
    shift = DEPTH if memory == MEMORY_LEAF else int(memory)
    return int(address) & ((1 << shift) - 1)


def node_data(threshold, feature, default_left):
    """Node data word: [15:0] threshold, [21:16] feature index, [22] default-left."""
    return ((np.asarray(threshold, dtype=np.int64) & 0xFFFF)
            | (np.asarray(feature, dtype=np.int64) << 16)
            | (np.asarray(default_left, dtype=np.int64) << 22))


def _arrays_of(bank_model, num_lanes):
    if isinstance(bank_model, (bytes, bytearray, memoryview)):
        return unpack(bytes(bank_model), num_lanes)
    if isinstance(bank_model, dict) and "leaf" in bank_model and "threshold" in bank_model:
        return bank_model
    return model_arrays(bank_model, num_lanes)


def stored_memories(bank_model, num_lanes=32):
    """Clean stored words of one bank, one (lanes, depth) array per memory.

    The model is an ensemble, a packed image or depth-7 arrays. Node level k holds the
    node of path p of slot s at address s x 2^k + p, the leaf memory leaf j at s x 128 + j.
    """
    arrays = _arrays_of(bank_model, num_lanes)
    lanes = arrays["leaf"].shape[0]
    data = node_data(arrays["threshold"], arrays["feature"], arrays["default_left"])
    memories = []
    for k in range(DEPTH):
        level = data[:, :, (1 << k) - 1:(1 << (k + 1)) - 1].reshape(lanes, NUM_SLOTS << k)
        memories.append(level | ecc_encode_array(level, NODE_DATA_W) << NODE_DATA_W)
    leaf = arrays["leaf"].astype(np.int64).reshape(lanes, LEAF_VECTORS) & 0xFFFF
    memories.append(leaf | ecc_encode_array(leaf, LEAF_DATA_W) << LEAF_DATA_W)
    return memories


def read_addresses(bank_model, events, num_lanes=32):
    """Address that every event reads in every memory of every tree of a clean model.

    Returns an (events, lanes, slots, memories) array. It grows with the event count times
    the tree count, so pass a few hundred events at a time.
    """
    arrays = _arrays_of(bank_model, num_lanes)
    events = np.asarray(events, dtype=EVENT_DTYPE)
    lanes = arrays["leaf"].shape[0]
    trees = lanes * NUM_SLOTS
    values = events["feature"].astype(np.int64)
    invalid = invalid_matrix(events)
    feature = arrays["feature"].reshape(trees, NUM_NODES).astype(np.int64)
    threshold = arrays["threshold"].reshape(trees, NUM_NODES).astype(np.int64)
    default_left = arrays["default_left"].reshape(trees, NUM_NODES)
    slots = np.arange(trees) % NUM_SLOTS
    columns = np.arange(trees)[None, :]
    path = np.zeros((len(events), trees), dtype=np.int64)
    addresses = np.zeros((len(events), trees, NUM_MEMORIES), dtype=np.int64)
    for k in range(DEPTH):
        addresses[:, :, k] = (slots[None, :] << k) + path
        node = (1 << k) - 1 + path
        index = feature[columns, node]
        right = np.take_along_axis(values, index, axis=1) >= threshold[columns, node]
        missing = np.take_along_axis(invalid, index, axis=1)
        right = np.where(missing, ~default_left[columns, node], right)
        path = 2 * path + right
    addresses[:, :, MEMORY_LEAF] = (slots[None, :] << DEPTH) + path
    return addresses.reshape(len(events), lanes, NUM_SLOTS, NUM_MEMORIES)


class ModelMemories:
    """Stored words of every model memory, per engine, bank, lane, memory and address."""

    def __init__(self, num_lanes=32):
        _check_lanes(num_lanes)
        self.num_lanes = num_lanes
        self.words = [[None] * NUM_BANKS for _ in range(NUM_ENGINES)]
        self.arrays = [None] * NUM_BANKS

    def load(self, bank, bank_model):
        """Write one model into a bank of both engines, as a load does."""
        bank = _check_bank(bank)
        arrays = _arrays_of(bank_model, self.num_lanes)
        if arrays["leaf"].shape[0] != self.num_lanes:
            raise ValueError(f"model has {arrays['leaf'].shape[0]} lanes, not {self.num_lanes}")
        memories = stored_memories(arrays)
        self.arrays[bank] = arrays
        for engine in range(NUM_ENGINES):
            self.words[engine][bank] = [m.copy() for m in memories]

    def _memory(self, engine, bank, memory):
        words = self.words[engine][bank]
        if words is None:
            raise ValueError(f"bank {bank} holds no model")
        return words[memory]

    def read(self, engine, bank, lane, memory, address):
        return int(self._memory(engine, bank, memory)[lane, address])

    def decode(self, engine, bank, lane, memory, address):
        """(status, syndrome, data used) of one stored word."""
        return ecc_decode(self.read(engine, bank, lane, memory, address),
                          memory_data_width(memory))

    def flip(self, engine, bank, lane, memory, address, mask):
        """Invert stored bits without new check bits, as an injection does."""
        self._memory(engine, bank, memory)[lane, address] ^= int(mask)

    def apply(self, flip):
        flip = check_error_flip(flip, self.num_lanes)
        self.flip(flip.engine, flip.bank, flip.lane, flip.memory, flip.address,
                  error_flip_mask(flip))

    def tree_words(self, engine, bank, lane, slot):
        """Copies of the words of one tree, indexed by the path bits, per memory."""
        result = []
        for memory in range(NUM_MEMORIES):
            size = 1 << (DEPTH if memory == MEMORY_LEAF else memory)
            result.append(self._memory(engine, bank, memory)[lane, slot * size:(slot + 1) * size]
                          .copy())
        return result


# ---------------------------------------------------------------------------
# Error plan


# One planned error: stored bits of one word inverted from first_seq to last_seq. second_bit
# is None for a single bit and last_seq None for a flip without end.
ErrorFlip = collections.namedtuple(
    "ErrorFlip", ("engine", "bank", "lane", "memory", "address", "first_bit", "second_bit",
                  "first_seq", "last_seq"), defaults=(None, 0, None))


def check_error_flip(flip, num_lanes=MAX_LANES):
    if isinstance(flip, dict):
        flip = ErrorFlip(**flip)
    elif not isinstance(flip, ErrorFlip):
        flip = ErrorFlip(*flip)
    engine = _check_int("engine", flip.engine, 0, NUM_ENGINES - 1)
    bank = _check_bank(flip.bank)
    lane = _check_int("lane", flip.lane, 0, num_lanes - 1)
    memory = _check_int("memory", flip.memory, 0, MEMORY_LEAF)
    address = _check_int("address", flip.address, 0, memory_depth(memory) - 1)
    width = memory_word_width(memory)
    first_bit = _check_int("first bit", flip.first_bit, 0, width - 1)
    second_bit = flip.second_bit
    if second_bit is not None and int(second_bit) < 0:
        second_bit = None
    if second_bit is not None:
        second_bit = _check_int("second bit", second_bit, 0, width - 1)
        if second_bit == first_bit:
            raise ValueError(f"second bit equals first bit {first_bit}")
    first_seq = _check_int("first sequence number", flip.first_seq, 0, SEQ_MASK)
    last_seq = flip.last_seq
    if last_seq is not None and int(last_seq) < 0:
        last_seq = None
    if last_seq is not None:
        last_seq = _check_int("last sequence number", last_seq, first_seq, SEQ_MASK)
    return ErrorFlip(engine, bank, lane, memory, address, first_bit, second_bit, first_seq,
                     last_seq)


def check_error_plan(plan, num_lanes=MAX_LANES):
    return [check_error_flip(flip, num_lanes) for flip in plan]


def error_flip_mask(flip):
    mask = 1 << flip.first_bit
    if flip.second_bit is not None:
        mask |= 1 << flip.second_bit
    return mask


def error_flip_active(flip, seqs):
    """Whether the flip is in effect for each sequence number (-1 for none)."""
    seqs = np.asarray(seqs, dtype=np.int64)
    active = seqs >= flip.first_seq
    if flip.last_seq is not None:
        active &= seqs <= flip.last_seq
    return active


def read_error_plan(path, num_lanes=MAX_LANES):
    plan = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) not in (8, 9):
                raise ValueError(f"{path}:{number}: expected 8 or 9 fields, got {len(fields)}")
            try:
                values = [int(v, 10) for v in fields]
            except ValueError:
                raise ValueError(f"{path}:{number}: fields must be decimal integers") from None
            try:
                plan.append(check_error_flip(values, num_lanes))
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from None
    return plan


def error_plan_line(flip):
    values = [-1 if v is None else int(v) for v in flip]
    return " ".join(str(v) for v in values)


def write_error_plan(path, plan):
    with open(path, "w") as handle:
        for flip in check_error_plan(plan):
            handle.write(error_plan_line(flip) + "\n")


# ---------------------------------------------------------------------------
# Decisions with errors


def engine_of_seq(seq):
    """Engine of an accepted event: the engines alternate from engine 0 after reset."""
    return np.asarray(seq, dtype=np.int64) & 1


def banks_of_seqs(seqs, swap_seqs=(), active_bank=0):
    """Bank of each event from its sequence number (-1 for an event without one).

    As bank_of_events, for sequence numbers that need not be consecutive.
    """
    seqs = np.asarray(seqs, dtype=np.int64)
    banks = np.full(len(seqs), _check_bank(active_bank), dtype=np.uint8)
    for swap in swap_seqs:
        hits = np.nonzero(seqs == (int(swap) & SEQ_MASK))[0]
        if hits.size:
            banks[hits[0]:] ^= 1
    return banks


def _walk_stored_tree(words, feature_word, slot):
    """Walk one tree over its stored words for every event, decoding each read.

    Each read uses the corrected data of a CE and the stored data of a UE. Returns the leaf
    value used and, per event and memory, the status, syndrome and address of the read.
    """
    count = feature_word.shape[0]
    rows = np.arange(count)
    path = np.zeros(count, dtype=np.int64)
    status = np.zeros((count, NUM_MEMORIES), dtype=np.uint8)
    syndrome = np.zeros((count, NUM_MEMORIES), dtype=np.int64)
    address = np.zeros((count, NUM_MEMORIES), dtype=np.int64)
    for k in range(DEPTH):
        address[:, k] = (slot << k) + path
        status[:, k], syndrome[:, k], data = ecc_decode_array(words[k][path], NODE_DATA_W)
        threshold = ((data & 0xFFFF) ^ 0x8000) - 0x8000
        feature = feature_word[rows, (data >> 16) & 0x3F]
        value = (feature & 0xFFFF) + FEATURE_MIN
        invalid = (feature >> 16) & 1
        right = np.where(invalid == 1, ((data >> 22) & 1) == 0, value >= threshold)
        path = 2 * path + right
    address[:, MEMORY_LEAF] = (slot << DEPTH) + path
    status[:, MEMORY_LEAF], syndrome[:, MEMORY_LEAF], data = ecc_decode_array(
        words[MEMORY_LEAF][path], LEAF_DATA_W)
    leaf = ((data & 0xFFFF) ^ 0x8000) - 0x8000
    return leaf, status, syndrome, address


def _tree_reports(status, syndrome, address):
    """Per event, the lane's report for the tree: its first UE, otherwise its first CE.

    Returns kind (-1 for none), memory, syndrome and address arrays.
    """
    count = status.shape[0]
    ue = status == ECC_UNCORRECTABLE
    ce = status == ECC_CORRECTED
    kind = np.where(ue.any(axis=1), REPORT_UE, np.where(ce.any(axis=1), REPORT_CE, -1))
    memory = np.where(kind == REPORT_UE, np.argmax(ue, axis=1), np.argmax(ce, axis=1))
    rows = np.arange(count)
    return kind, memory, syndrome[rows, memory], address[rows, memory]


def expect_with_errors(recipes, events, error_plan=(), swap_seqs=(), active_bank=0,
                       num_lanes=32, first_seq=0, seqs=None, engines=None, banks=None):
    """Expected decisions and walk reports with planned errors in the stored words.

    recipes, swap_seqs and active_bank are as for expect_swap. Each event takes its sequence
    number from first_seq upwards, or from seqs, where -1 marks an event that the plan does
    not apply to. An event of sequence number n runs on engine n mod 2, in its bank, and
    sees every flip of that engine and bank in effect at n. engines and banks, one entry per
    event, replace the engine and bank of each event where an engine was fenced or the banks
    come from an ingest run (see ingest). Returns the decisions, with parity_err set on events
    with a UE and corrected on events with a CE, and the reports as a REPORT_DTYPE array
    ordered by event, slot and kind.
    """
    if len(recipes) != NUM_BANKS:
        raise ValueError(f"recipes need one entry per bank, got {len(recipes)}")
    events = np.asarray(events, dtype=EVENT_DTYPE)
    count = len(events)
    plan = check_error_plan(error_plan, num_lanes)
    if seqs is None:
        seqs = (first_seq + np.arange(count, dtype=np.int64)) & SEQ_MASK
    else:
        seqs = np.asarray(seqs, dtype=np.int64)
        if seqs.shape != (count,):
            raise ValueError(f"seqs has {seqs.size} entries for {count} events")
    if banks is None:
        banks = banks_of_seqs(seqs, swap_seqs, active_bank)
    else:
        banks = np.asarray(banks, dtype=np.int64)
        if banks.shape != (count,) or ((banks < 0) | (banks >= NUM_BANKS)).any():
            raise ValueError(f"banks needs one bank 0 to {NUM_BANKS - 1} per event")
        banks = banks.astype(np.uint8)
    if engines is None:
        engines = engine_of_seq(seqs)
    else:
        engines = np.asarray(engines, dtype=np.int64)
        if engines.shape != (count,):
            raise ValueError(f"engines has {engines.size} entries for {count} events")
        engines = np.where(seqs >= 0, engines, 0)
        if ((engines < 0) | (engines >= NUM_ENGINES)).any():
            raise ValueError(f"engines must be 0 to {NUM_ENGINES - 1}")
    with_seq = seqs >= 0

    # Clean sums of each bank's events
    memories = ModelMemories(num_lanes)
    sums = np.zeros((count, NUM_CLASSES), dtype=np.int64)
    for bank, (bank_model, _) in enumerate(recipes):
        memories.load(bank, bank_model)
        rows = np.nonzero(banks == bank)[0]
        if rows.size:
            sums[rows] = array_sums(memories.arrays[bank], events[rows])

    # Group the flips by the tree that owns the word
    trees = {}
    for flip in plan:
        key = (flip.engine, flip.bank, flip.lane, memory_slot(flip.memory, flip.address))
        trees.setdefault(key, []).append(flip)

    # Walk each tree with errors over the events that see one of its flips
    words = feature_words(events)
    regions = events["region"].astype(np.int64)
    ue = np.zeros(count, dtype=bool)
    ce = np.zeros(count, dtype=bool)
    found = []
    for (engine, bank, lane, slot), flips in sorted(trees.items()):
        candidates = with_seq & (banks == bank) & (engines == engine)
        active = np.stack([candidates & error_flip_active(flip, seqs) for flip in flips], axis=1)
        rows = np.nonzero(active.any(axis=1))[0]
        if rows.size == 0:
            continue
        clean = memories.tree_words(engine, bank, lane, slot)
        clean_leaf = _walk_stored_tree(clean, words[rows], slot)[0]
        arrays = memories.arrays[bank]
        tree_class = int(arrays["class"][lane, slot])
        contributes = bool(arrays["enable"][lane, slot]) & (
            regions[rows] == int(arrays["model"][lane, slot]))
        patterns, inverse = np.unique(active[rows], axis=0, return_inverse=True)
        inverse = inverse.reshape(-1)
        for p, pattern in enumerate(patterns):
            members = np.nonzero(inverse == p)[0]
            group = rows[members]
            tree = [w.copy() for w in clean]
            for flip, on in zip(flips, pattern):
                if on:
                    tree[flip.memory][memory_path(flip.memory, flip.address)] ^= \
                        error_flip_mask(flip)
            leaf, status, syndrome, address = _walk_stored_tree(tree, words[group], slot)
            delta = np.where(contributes[members], leaf - clean_leaf[members], 0)
            sums[group, tree_class] += delta
            ue[group] |= (status == ECC_UNCORRECTABLE).any(axis=1)
            ce[group] |= (status == ECC_CORRECTED).any(axis=1)
            kind, memory, report_syndrome, report_address = _tree_reports(status, syndrome,
                                                                           address)
            hit = kind >= 0
            for column in zip(group[hit], kind[hit], memory[hit], report_address[hit],
                              report_syndrome[hit]):
                found.append((int(column[0]), slot, int(column[1]), lane) + tuple(
                    int(v) for v in column[2:]))

    # Keep the lowest lane per event, slot and kind
    found.sort()
    reports = []
    previous = None
    for event, slot, kind, lane, memory, address, syndrome in found:
        if (event, slot, kind) == previous:
            continue
        previous = (event, slot, kind)
        reports.append((event, int(seqs[event]), kind, int(engines[event]), int(banks[event]),
                        slot, lane, memory, address, syndrome))
    reports = np.array(reports, dtype=REPORT_DTYPE)

    # Decide every event with its bank's registers
    class_scores = np.clip(sums, SCORE_MIN, SCORE_MAX)
    decisions = np.zeros(count, dtype=DECISION_DTYPE)
    for bank, (_, config) in enumerate(recipes):
        rows = np.nonzero(banks == bank)[0]
        if rows.size:
            decisions[rows] = decisions_from_scores(class_scores[rows], events[rows], config, 0,
                                                    bank)
    decisions["seq"] = np.where(with_seq, seqs, 0) & SEQ_MASK
    decisions["parity_err"] = ue
    decisions["corrected"] = ce
    return decisions, reports


# ---------------------------------------------------------------------------
# Ingest: event outcomes, engine choice and fencing

# Outcomes, in the codes of the testbench's event files
OUTCOME_ACCEPTED = 0
OUTCOME_OVERRUN = 1
OUTCOME_REJECTED = 2
OUTCOME_FRAMING = 3
OUTCOME_NAMES = ("accepted", "overrun", "rejected", "framing")

# Cycle rules of the interface specification
BEATS_PER_EVENT = 8
EVENT_SLOT_CYCLES = 8
HALF_RATE_GAP = 9
LATENCY = 74
UE_REPORT_DELAY = 46

# Load error codes that a readback can give
LOAD_OK = 0
LOAD_READBACK = 5
LOAD_ECC = 6

# FENCE_CTRL values
FENCE_NONE = 0
FENCE_BOTH = 3

# One change at the registers or loader, by the cycle in which it happens: the BVALID cycle of
# a register write, the report cycle of a scrub UE, the end cycle E of a load
IngestOp = collections.namedtuple("IngestOp", ("cycle", "kind", "args"))


def op_fence(cycle, fence, auto=0):
    """FENCE_CTRL write with byte 0 enabled: FENCE and AUTO as written."""
    return IngestOp(int(cycle), "fence", {"fence": int(fence) & 3, "auto": int(bool(auto))})


def op_hold(cycle, hold):
    return IngestOp(int(cycle), "hold", {"hold": int(bool(hold))})


def op_load_start(cycle, background=False):
    return IngestOp(int(cycle), "load_start", {"background": bool(background)})


def op_load_end(cycle, rb_fail=0, rb_code=LOAD_ECC, error=LOAD_OK):
    """End E of the running load. rb_fail has a bit per engine whose readback found an error
    of kind rb_code, and error is an error code that ends the load before its readback."""
    return IngestOp(int(cycle), "load_end", {"rb_fail": int(rb_fail) & 3, "rb_code": int(rb_code),
                                             "error": int(error)})


def op_arm(cycle, swap_seq):
    """SWAP_SEQ written and SWAP_CTRL.ARM with its BVALID in the cycle given."""
    return IngestOp(int(cycle), "arm", {"seq": int(swap_seq) & SEQ_MASK})


def op_cancel(cycle):
    return IngestOp(int(cycle), "cancel", {})


def op_scrub_ue(cycle, engine, bank):
    """A scrub read of an engine that finds a UE in a bank, in the cycle given."""
    return IngestOp(int(cycle), "scrub_ue", {"engine": _check_int("engine", engine, 0, 1),
                                             "bank": _check_bank(bank)})


class IngestState:
    """Register and loader state that the ingest sees, as it stands after reset."""

    def __init__(self):
        self.fenced = FENCE_NONE
        self.auto = 0
        self.bank_valid = [0] * NUM_BANKS
        self.copy_valid = [[0] * NUM_BANKS for _ in range(NUM_ENGINES)]
        self.bank_ue = [[0] * NUM_BANKS for _ in range(NUM_ENGINES)]
        self.active_bank = 0
        self.armed = False
        self.swap_seq = 0
        self.next_seq = 0
        self.last_engine = NUM_ENGINES - 1
        self.hold = 0
        self.load = None

        # FENCE_STATUS flags and the two fence causes, set until software clears them
        self.auto_engine = 0
        self.refused = 0
        self.auto_fenced = 0

        # Framing at the port and closures of the ingest, kept across calls of ingest
        self.current = None
        self.previous_first = None
        self.last_end = None
        self.closures = []
        self.hold_from = None
        self.load_closed_from = None

    @classmethod
    def loaded(cls, banks=(0,)):
        """State after good loads of the given banks with both engines in service."""
        state = cls()
        for bank in banks:
            state.bank_valid[bank] = 1
            for engine in range(NUM_ENGINES):
                state.copy_valid[engine][bank] = 1
        return state

    def fence_status(self):
        """FENCE_STATUS with no engine busy."""
        return (self.fenced | int(self.fenced != FENCE_NONE) << 4 | self.refused << 8
                | self.auto_fenced << 9 | self.auto_engine << 12)

    def copy_status(self):
        value = 0
        for engine in range(NUM_ENGINES):
            for bank in range(NUM_BANKS):
                value |= self.copy_valid[engine][bank] << (2 * engine + bank)
                value |= self.bank_ue[engine][bank] << (8 + 2 * engine + bank)
        return value

    def in_service(self):
        return [engine for engine in range(NUM_ENGINES) if not self.fenced >> engine & 1]

    def swap_bank(self):
        return 1 - self.active_bank

    def bank_ue_in_service(self, bank):
        """SCRUB_STATUS.BANK_UE of a bank: the OR over the engines in service."""
        return int(any(self.bank_ue[e][bank] for e in self.in_service()))

    def may_return(self, engine):
        """An engine may return when its copy of every valid bank is valid and has no UE."""
        return all(self.copy_valid[engine][b] and not self.bank_ue[engine][b]
                   for b in range(NUM_BANKS) if self.bank_valid[b])


def _closed_between(closures, low, high):
    return any(begin <= high and end > low for begin, end in closures)


def ingest(beats, ops=(), state=None, ue_slots=None, end_cycle=None):
    """Outcome, engine, sequence number and bank of every event of a beat stream.

    beats lists the beats at the feature port in order as (cycle, tlast) pairs, one beat
    per cycle at most. ops lists IngestOp changes (op_fence and the others). state is the
    IngestState before the first beat (reset values when None) and is updated in place.
    ue_slots(first_beat, engine, bank) gives the slots whose UE report an accepted event
    sends, first_beat being the index of its first beat in beats. The model runs cycle by
    cycle to end_cycle, or until every report and trigger has left.

    Returns a dict: "events", one dict per event with first_beat, first, last (its TLAST
    beat's cycle, None while open), decide, outcome, engine (None for an overrun), bank, seq
    and trigger (None unless accepted); "fenced", the FENCED value from each cycle on where
    it changes; "requests", every fence request checked, with its cycle, source, value and
    result; "loads", the result of every load end; "arms"; "reports", the UE reports; and the
    counter totals. A request's cycle is the cycle in which it is checked, so a granted one
    changes FENCED from the next cycle, and FENCE_STATUS and its cause show it from the cycle
    after that.
    """
    state = IngestState() if state is None else state
    beats = [(int(c), bool(t)) for c, t in beats]
    for k in range(1, len(beats)):
        if beats[k][0] <= beats[k - 1][0]:
            raise ValueError(f"beat {k} at cycle {beats[k][0]} is not after the one before")
    ops = sorted(ops, key=lambda op: op.cycle)
    cycles = [c for c, _ in beats] + [op.cycle for op in ops]
    if not cycles:
        return {"events": [], "fenced": [], "requests": [], "loads": [], "arms": [],
                "reports": [], "totals": {n: 0 for n in OUTCOME_NAMES}}
    start = min(cycles)
    last_input = max(cycles)
    if end_cycle is None:
        end_cycle = last_input + LATENCY + NUM_SLOTS + UE_REPORT_DELAY + 8

    beat_at = {c: (k, t) for k, (c, t) in enumerate(beats)}
    ops_at = collections.defaultdict(list)
    for op in ops:
        ops_at[op.cycle].append(op)

    events = []
    fenced_log = [(start, state.fenced)]
    requests = []
    loads = []
    arms = []
    reports = []
    scheduled = collections.defaultdict(list)
    report_at = collections.defaultdict(list)
    software_at = {}
    arm_at = {}

    def schedule(cycle, action):
        scheduled[cycle].append(action)

    def request_software(cycle, value, pending):
        wanted = value
        if wanted == pending:
            result = "none"
        elif wanted == FENCE_BOTH or wanted ^ pending == FENCE_BOTH:
            result = "refused"
        elif pending == FENCE_NONE:
            result = "granted"
        elif state.may_return(pending.bit_length() - 1):
            result = "granted"
        else:
            result = "refused"
        requests.append({"cycle": cycle, "source": "software", "value": wanted,
                         "result": result})
        if result == "refused":
            state.refused = 1
        return wanted if result == "granted" else pending

    def request_auto(cycle, engine, pending):
        if pending >> engine & 1:
            result = "none"
        elif pending:
            result = "refused"
        else:
            result = "granted"
        requests.append({"cycle": cycle, "source": "auto", "value": 1 << engine,
                         "result": result})
        if result == "refused":
            state.refused = 1
        elif result == "granted":
            state.auto_fenced = 1
            state.auto_engine = engine
        return (1 << engine) if result == "granted" else pending

    for cycle in range(start, end_cycle + 1):
        # Changes that take effect in this cycle
        for action in scheduled.pop(cycle, []):
            action()

        # Register writes and loader events with their BVALID or end in this cycle
        for op in ops_at.get(cycle, []):
            args = op.args
            if op.kind == "fence":
                software_at[cycle + 1] = args["fence"]
                # AUTO is in effect from the write's BVALID cycle, like every register
                state.auto = args["auto"]
            elif op.kind == "hold":
                if args["hold"] and state.hold_from is None:
                    state.hold_from = cycle
                elif not args["hold"] and state.hold_from is not None:
                    state.closures.append((state.hold_from, cycle))
                    state.hold_from = None
                state.hold = args["hold"]
            elif op.kind == "load_start":
                if state.load is not None or state.armed:
                    loads.append({"cycle": cycle, "kind": "start", "result": "ignored"})
                    continue
                bank = state.active_bank if not args["background"] else 1 - state.active_bank
                state.load = {"bank": bank, "background": args["background"]}
                if not args["background"]:
                    state.load_closed_from = cycle

                def clear(bank=bank):
                    state.bank_valid[bank] = 0
                    for engine in range(NUM_ENGINES):
                        state.copy_valid[engine][bank] = 0
                        state.bank_ue[engine][bank] = 0
                schedule(cycle + 1, clear)
                loads.append({"cycle": cycle, "kind": "start", "bank": bank,
                              "result": "started"})
            elif op.kind == "load_end":
                if state.load is None:
                    raise ValueError(f"load end at cycle {cycle} with no load running")
                bank = state.load["bank"]
                in_service = sum(1 << e for e in state.in_service())
                if args["error"] != LOAD_OK:
                    code = args["error"]
                elif args["rb_fail"] & in_service:
                    code = args["rb_code"]
                else:
                    code = LOAD_OK
                state.bank_valid[bank] = int(code == LOAD_OK)
                for engine in range(NUM_ENGINES):
                    state.copy_valid[engine][bank] = int(
                        code == LOAD_OK and not args["rb_fail"] >> engine & 1)
                if state.load_closed_from is not None:
                    state.closures.append((state.load_closed_from, cycle))
                    state.load_closed_from = None
                state.load = None
                loads.append({"cycle": cycle, "kind": "end", "bank": bank, "result": code,
                              "rb_fail": args["rb_fail"]})
            elif op.kind == "arm":
                arm_at[cycle + 1] = args["seq"]
            elif op.kind == "cancel":
                schedule(cycle + 1, lambda: setattr(state, "armed", False))
            elif op.kind == "scrub_ue":
                report_at[cycle].append((args["engine"], args["bank"], "scrub"))
            else:
                raise ValueError(f"unknown ingest change {op.kind}")

        # UE reports of last cycle, which count from this cycle for arms and unfences
        reported = report_at.pop(cycle - 1, [])
        for engine, bank, _ in reported:
            state.bank_ue[engine][bank] = 1

        # Arm checked against this cycle's state
        if cycle in arm_at:
            seq = arm_at.pop(cycle)
            inactive = 1 - state.active_bank
            behind = ((seq - state.next_seq) & SEQ_MASK) >= 1 << 31
            refused = (state.armed or not state.bank_valid[inactive]
                       or state.bank_ue_in_service(inactive) or state.load is not None or behind)
            if not refused:
                state.armed = True
                state.swap_seq = seq
            arms.append({"cycle": cycle, "seq": seq, "result": "refused" if refused else "armed"})

        # Fence requests: automatic ones from last cycle's reports, engine 0 first, then software
        pending = state.fenced
        for engine in range(NUM_ENGINES):
            mine = [r for r in reported if r[0] == engine]
            if not state.auto:
                continue
            if any(bank == state.active_bank or (state.armed and bank == state.swap_bank())
                   for _, bank, _ in mine):
                pending = request_auto(cycle, engine, pending)
        if cycle in software_at:
            pending = request_software(cycle, software_at.pop(cycle), pending)
        if pending != state.fenced:
            schedule(cycle + 1, lambda value=pending: setattr(state, "fenced", value))
            fenced_log.append((cycle + 1, pending))

        # Beat at the port
        if cycle not in beat_at:
            continue
        index, tlast = beat_at[cycle]
        current = state.current
        if current is None:
            overrun = (state.previous_first is not None
                       and cycle - state.previous_first < EVENT_SLOT_CYCLES)
            if state.fenced and state.last_end is not None \
                    and cycle - state.last_end < HALF_RATE_GAP:
                overrun = True
            state.previous_first = cycle
            current = {"first_beat": index, "first": cycle, "last": None, "decide": None,
                       "outcome": None, "engine": None, "bank": None, "seq": None,
                       "trigger": None, "beats": 0}
            state.current = current
            events.append(current)
            if overrun:
                current["outcome"] = OUTCOME_OVERRUN
                current["decide"] = cycle
            elif state.fenced:
                current["engine"] = state.in_service()[0]
            else:
                current["engine"] = 1 - state.last_engine
        current["beats"] += 1
        count = current["beats"]
        if current["outcome"] is None and ((tlast and count < BEATS_PER_EVENT)
                                           or count == BEATS_PER_EVENT):
            engine = current["engine"]
            swapping = state.armed and state.next_seq == state.swap_seq
            bank = state.swap_bank() if swapping else state.active_bank
            closed = (_closed_between(state.closures, current["first"], cycle)
                      or state.hold_from is not None or state.load_closed_from is not None)
            current["decide"] = cycle
            current["bank"] = bank
            if closed or not state.copy_valid[engine][bank]:
                current["outcome"] = OUTCOME_REJECTED
            elif count < BEATS_PER_EVENT or not tlast:
                current["outcome"] = OUTCOME_FRAMING
            else:
                current["outcome"] = OUTCOME_ACCEPTED
                current["seq"] = state.next_seq
                current["trigger"] = cycle + LATENCY
                state.next_seq = (state.next_seq + 1) & SEQ_MASK
                state.last_engine = engine
                if swapping:
                    def swap(bank=bank):
                        state.active_bank = bank
                        state.armed = False
                    schedule(cycle + 1, swap)
                for slot in sorted(set(ue_slots(current["first_beat"], engine, bank))
                                   if ue_slots else ()):
                    when = cycle + int(slot) + UE_REPORT_DELAY
                    report_at[when].append((engine, bank, "walk"))
                    reports.append({"cycle": when, "engine": engine, "bank": bank,
                                    "slot": int(slot), "seq": current["seq"],
                                    "first_beat": current["first_beat"]})
        if tlast:
            current["last"] = cycle
            if current["outcome"] != OUTCOME_OVERRUN:
                state.last_end = cycle
            state.current = None

    totals = {name: sum(1 for e in events if e["outcome"] == code)
              for code, name in enumerate(OUTCOME_NAMES)}
    return {"events": events, "fenced": fenced_log, "requests": requests, "loads": loads,
            "arms": arms, "reports": reports, "totals": totals}


def fenced_at(fenced_log, cycle):
    """FENCED in a cycle, from the "fenced" list that ingest returns."""
    value = fenced_log[0][1] if fenced_log else FENCE_NONE
    for start, fenced in fenced_log:
        if start <= cycle:
            value = fenced
    return value


# ---------------------------------------------------------------------------
# Logs, counters and causes


def where_value(engine, bank, lane, memory, address):
    """UE_WHERE, CE_WHERE or SCRUB_LOG_WHERE of one report."""
    return (int(engine) | int(bank) << 1 | int(lane) << 8 | int(memory) << 16
            | int(address) << 20)


def log_status_value(valid, overflow, syndrome, ue=0):
    """UE_STATUS, CE_STATUS or SCRUB_LOG_STATUS (ue for the scrub log only)."""
    return int(bool(valid)) | int(bool(overflow)) << 1 | int(bool(ue)) << 2 | int(syndrome) << 8


def walk_log(reports, kind):
    """Expected walk log of one kind after the given reports, from a clear log.

    The interface specification fixes the capture order only within one engine and slot,
    so every report of the first reporting event, and of the event after it, which runs on
    the other engine at the same time, is a candidate for the capture.
    """
    picked = np.asarray(reports, dtype=REPORT_DTYPE)
    picked = picked[picked["kind"] == kind]
    if picked.size == 0:
        return {"valid": 0, "overflow": 0, "candidates": picked}
    first = picked[np.argmin(picked["event"])]
    next_seq = (int(first["seq"]) + 1) & SEQ_MASK
    near = (picked["event"] == first["event"]) | (picked["seq"] == next_seq)
    return {"valid": 1, "overflow": int(picked.size > 1), "candidates": picked[near]}


def error_totals(decisions, reports):
    """Counter increments, causes and BANK_UE bits that the events' errors produce."""
    reports = np.asarray(reports, dtype=REPORT_DTYPE)
    ue_reports = reports[reports["kind"] == REPORT_UE]
    ce_reports = reports[reports["kind"] == REPORT_CE]
    return {
        "uncorrectable": int(np.count_nonzero(decisions["parity_err"])),
        "corrected": int(np.count_nonzero(decisions["corrected"])),
        "ue_reports": int(ue_reports.size),
        "ce_reports": int(ce_reports.size),
        "irq_ecc_ue": int(ue_reports.size > 0),
        "irq_ecc_ce": int(ce_reports.size > 0),
        "bank_ue": sum(1 << int(b) for b in np.unique(ue_reports["bank"])),
    }


def write_reports(path, reports):
    """One line per report: event seq kind engine bank slot lane memory address syndrome
    where, all decimal."""
    with open(path, "w") as handle:
        for r in np.asarray(reports, dtype=REPORT_DTYPE):
            where = where_value(r["engine"], r["bank"], r["lane"], r["memory"], r["address"])
            handle.write(f"{int(r['event'])} {int(r['seq'])} {int(r['kind'])} "
                         f"{int(r['engine'])} {int(r['bank'])} {int(r['slot'])} "
                         f"{int(r['lane'])} {int(r['memory'])} {int(r['address'])} "
                         f"{int(r['syndrome'])} {where}\n")


def read_reports(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 11:
                raise ValueError(f"{path}:{number}: expected 11 fields, got {len(fields)}")
            rows.append(tuple(int(v) for v in fields[:10]))
    return np.array(rows, dtype=REPORT_DTYPE)


# ---------------------------------------------------------------------------
# onnxruntime cross-check


def onnx_region_model(ens, region):
    """TreeEnsembleRegressor graph of one region model, with the region's bias."""
    import onnx
    from onnx import TensorProto, helper

    ens = check_ensemble(ens)
    attrs = {key: [] for key in (
        "nodes_treeids", "nodes_nodeids", "nodes_featureids", "nodes_values", "nodes_modes",
        "nodes_truenodeids", "nodes_falsenodeids", "nodes_missing_value_tracks_true",
        "target_treeids", "target_nodeids", "target_ids", "target_weights")}

    def add_node(tree_id, node_id, feature, value, mode, true_id, false_id, missing_true):
        attrs["nodes_treeids"].append(tree_id)
        attrs["nodes_nodeids"].append(node_id)
        attrs["nodes_featureids"].append(feature)
        attrs["nodes_values"].append(float(value))
        attrs["nodes_modes"].append(mode)
        attrs["nodes_truenodeids"].append(true_id)
        attrs["nodes_falsenodeids"].append(false_id)
        attrs["nodes_missing_value_tracks_true"].append(missing_true)

    def add_target(tree_id, node_id, target, weight):
        attrs["target_treeids"].append(tree_id)
        attrs["target_nodeids"].append(node_id)
        attrs["target_ids"].append(target)
        attrs["target_weights"].append(float(weight))

    # Add every enabled tree of the model at its own depth, left as the true branch
    tree_id = 0
    for tree in ens["trees"]:
        if tree is None or not tree["enabled"] or tree["model"] != region:
            continue
        nodes = (1 << tree["depth"]) - 1
        for i in range(nodes):
            add_node(tree_id, i, tree["feature"][i], tree["threshold"][i], "BRANCH_LT",
                     2 * i + 1, 2 * i + 2, tree["default_left"][i])
        for j, weight in enumerate(tree["leaf"]):
            add_node(tree_id, nodes + j, 0, 0.0, "LEAF", 0, 0, 0)
            add_target(tree_id, nodes + j, tree["class"], weight)
        tree_id += 1

    # Add a one-leaf tree of zero weight on every class. onnxruntime outputs 0 instead of
    # the base value for a target that no reached leaf names, and this tree also keeps a
    # model without trees valid.
    add_node(tree_id, 0, 0, 0.0, "LEAF", 0, 0, 0)
    for c in range(NUM_CLASSES):
        add_target(tree_id, 0, c, 0.0)

    node = helper.make_node(
        "TreeEnsembleRegressor", ["X"], ["Y"], domain="ai.onnx.ml",
        n_targets=NUM_CLASSES, aggregate_function="SUM", post_transform="NONE",
        base_values=[float(b) for b in ens["bias"][region]], **attrs)
    graph = helper.make_graph(
        [node], f"ophiuroid_region{region}",
        [helper.make_tensor_value_info("X", TensorProto.FLOAT, [None, NUM_FEATURES])],
        [helper.make_tensor_value_info("Y", TensorProto.FLOAT, [None, NUM_CLASSES])])
    model = helper.make_model(graph, opset_imports=[
        helper.make_opsetid("", 17), helper.make_opsetid("ai.onnx.ml", 3)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    return model


def onnx_scores(ens, events, threads=2):
    import onnxruntime

    events = np.asarray(events, dtype=EVENT_DTYPE)
    features = events["feature"].astype(np.float32)
    features[invalid_matrix(events)] = np.nan
    result = np.zeros((len(events), NUM_CLASSES), dtype=np.float64)
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = threads
    options.inter_op_num_threads = 1
    for r in range(NUM_REGIONS):
        rows = np.nonzero(events["region"] == r)[0]
        if rows.size == 0:
            continue
        model = onnx_region_model(ens, r)
        session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                               providers=["CPUExecutionProvider"])
        result[rows] = session.run(["Y"], {"X": features[rows]})[0]
    return result


def xcheck(ens, events, num_lanes=32, out=None, limit=None):
    """Compare the model with onnxruntime, returning the indices of events that differ."""
    out = sys.stdout if out is None else out
    model = scores(ens, events, num_lanes)

    # Saturate onnxruntime's float sums to the score range before comparing
    reference = np.clip(onnx_scores(ens, events), SCORE_MIN, SCORE_MAX)
    differ = np.nonzero((model != reference).any(axis=1))[0]
    for shown, i in enumerate(differ):
        if limit is not None and shown >= limit:
            print(f"... {differ.size - shown} more", file=out)
            break
        listed = [int(v) if float(v).is_integer() else float(v) for v in reference[i]]
        print(f"event {i} region {int(events['region'][i])}: model {model[i].tolist()} "
              f"onnxruntime {listed}", file=out)
    return differ


# ---------------------------------------------------------------------------
# Command line


def _command_pack(args):
    ens = load_ensemble(args.ensemble)
    _progress(f"packing {args.ensemble} for {args.lanes} lanes")
    image = pack(ens, args.lanes)
    with open(args.out, "wb") as handle:
        handle.write(image)
    if args.hex:
        write_image_hex(args.hex, image)
    crc = struct.unpack("<I", image[(image_beats(args.lanes) - 1) * BEAT_BYTES:][:4])[0]
    _progress(f"wrote {args.out}: {len(image) // BEAT_BYTES} beats, CRC-32 0x{crc:08x}")
    return 0


def _command_xcheck(args):
    ens = load_ensemble(args.ensemble)
    events = read_events(args.events)
    _progress(f"checking {len(events)} events of {args.events} against onnxruntime")
    start = time.monotonic()
    differ = xcheck(ens, events, args.lanes, limit=args.limit)
    _progress(f"done in {time.monotonic() - start:.1f} s")
    print(f"compared {len(events)} events, {differ.size} differ")
    return 1 if differ.size else 0


def _command_random_ensemble(args):
    _progress(f"drawing ensemble seed {args.seed} for {args.lanes} lanes")
    ens = random_ensemble(args.seed, num_lanes=args.lanes, depth_min=args.depth_min,
                          depth_max=args.depth_max, disabled_fraction=args.disabled_fraction,
                          full_scale=args.full_scale, bias=args.bias, num_trees=args.trees,
                          regions=tuple(args.regions))
    save_ensemble(ens, args.out)
    _progress(f"wrote {args.out}: {len(ens['trees'])} trees")
    return 0


def _command_events(args):
    ens = load_ensemble(args.ensemble) if args.ensemble else None
    _progress(f"drawing {args.count} events seed {args.seed}")
    events = random_events(args.seed, args.count, ens, invalid_fraction=args.invalid_fraction,
                           threshold_hit_fraction=args.threshold_hit_fraction,
                           all_invalid_fraction=args.all_invalid_fraction,
                           regions=tuple(args.regions))
    write_events(args.out, events)
    _progress(f"wrote {args.out}")
    return 0


def _command_expect(args):
    ens = load_ensemble(args.ensemble)
    events = read_events(args.events)
    config = load_config(args.config) if args.config else default_config()
    _progress(f"computing {len(events)} decisions for {args.lanes} lanes")
    start = time.monotonic()
    if args.errors_out and not args.error_plan:
        raise ValueError("--errors-out needs --error-plan")
    if args.bank1_ensemble or args.swap:
        if not args.bank1_ensemble:
            raise ValueError("--swap needs --bank1-ensemble")
        bank1 = load_ensemble(args.bank1_ensemble)
        bank1_config = load_config(args.bank1_config) if args.bank1_config else default_config()
        recipes = [(ens, config), (bank1, bank1_config)]
    else:
        recipes = [(ens, config)] * NUM_BANKS
    if args.error_plan:
        plan = read_error_plan(args.error_plan, args.lanes)
        _progress(f"applying {len(plan)} flips of {args.error_plan}")
        decisions, reports = expect_with_errors(recipes, events, plan, args.swap,
                                                args.active_bank, args.lanes, args.first_seq)
        if args.errors_out:
            write_reports(args.errors_out, reports)
        totals = error_totals(decisions, reports)
        _progress(f"{totals['uncorrectable']} events with a UE, {totals['corrected']} with a CE, "
                  f"{totals['ue_reports']} UE and {totals['ce_reports']} CE reports")
    elif args.bank1_ensemble:
        decisions = expect_swap(recipes, events, args.swap, args.active_bank, args.lanes,
                                args.first_seq)
    else:
        decisions = expect(ens, events, config, args.lanes, args.first_seq, args.active_bank)
    write_expected(args.out, decisions)
    _progress(f"wrote {args.out} in {time.monotonic() - start:.1f} s, "
              f"{int(decisions['pass'].sum())} pass, {int(decisions['bank'].sum())} in bank 1")
    return 0


def _command_ecc_vectors(args):
    _progress(f"writing decoder vectors, seed {args.seed}, {args.words} data words per kind")
    count = write_ecc_vectors(args.out, args.seed, args.words)
    _progress(f"wrote {args.out}: {count} vectors")
    return 0


def _command_ecc_word(args):
    width = memory_data_width(args.memory)
    if (args.data is None) == (args.word is None):
        raise ValueError("give exactly one of --data and --word")
    if args.data is not None:
        data = int(args.data, 16)
        print(f"data {data:x} check {ecc_encode(data, width):02x} "
              f"stored {ecc_store(data, width):x}")
        return 0
    word = int(args.word, 16)
    status, syndrome, data = ecc_decode(word, width)
    print(f"stored {word:x} syndrome {syndrome:02x} status {ECC_STATUS_NAMES[status]} "
          f"data {data:x}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="oph_model.py",
                                     description="Ophiuroid-BDT reference model")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("pack", help="pack an ensemble into a model image")
    command.add_argument("--ensemble", required=True)
    command.add_argument("--out", required=True)
    command.add_argument("--lanes", type=int, default=32)
    command.add_argument("--hex", help="also write the image as one hex beat per line")
    command.set_defaults(run=_command_pack)

    command = commands.add_parser("xcheck", help="compare the model with onnxruntime")
    command.add_argument("--ensemble", required=True)
    command.add_argument("--events", required=True)
    command.add_argument("--lanes", type=int, default=32)
    command.add_argument("--limit", type=int, default=None,
                         help="list at most this many differing events")
    command.set_defaults(run=_command_xcheck)

    command = commands.add_parser("random-ensemble", help="draw a random ensemble")
    command.add_argument("--seed", type=int, required=True)
    command.add_argument("--lanes", type=int, default=32)
    command.add_argument("--out", required=True)
    command.add_argument("--depth-min", type=int, default=1)
    command.add_argument("--depth-max", type=int, default=DEPTH)
    command.add_argument("--disabled-fraction", type=float, default=0.1)
    command.add_argument("--full-scale", choices=("max", "min"))
    command.add_argument("--bias", choices=("max", "min"))
    command.add_argument("--trees", type=int)
    command.add_argument("--regions", type=int, nargs="+", default=[0, 1, 2, 3])
    command.set_defaults(run=_command_random_ensemble)

    command = commands.add_parser("events", help="draw a random event file")
    command.add_argument("--seed", type=int, required=True)
    command.add_argument("--count", type=int, required=True)
    command.add_argument("--ensemble")
    command.add_argument("--out", required=True)
    command.add_argument("--invalid-fraction", type=float, default=0.02)
    command.add_argument("--threshold-hit-fraction", type=float, default=0.2)
    command.add_argument("--all-invalid-fraction", type=float, default=0.01)
    command.add_argument("--regions", type=int, nargs="+", default=[0, 1, 2, 3])
    command.set_defaults(run=_command_events)

    command = commands.add_parser("expect", help="write the expected decisions")
    command.add_argument("--ensemble", required=True)
    command.add_argument("--events", required=True)
    command.add_argument("--config")
    command.add_argument("--out", required=True)
    command.add_argument("--lanes", type=int, default=32)
    command.add_argument("--first-seq", type=int, default=0)
    command.add_argument("--bank1-ensemble", help="model of bank 1, needed with --swap")
    command.add_argument("--bank1-config", help="decision registers of bank 1")
    command.add_argument("--active-bank", type=int, default=0, choices=range(NUM_BANKS),
                         help="bank of the first event")
    command.add_argument("--swap", type=int, action="append", default=[],
                         help="sequence number of the first event of the other bank")
    command.add_argument("--error-plan", help="stored-bit flips, one a line")
    command.add_argument("--errors-out", help="write the walk reports of the error plan")
    command.set_defaults(run=_command_expect)

    command = commands.add_parser("ecc-vectors", help="write the decoder test vectors")
    command.add_argument("--out", required=True)
    command.add_argument("--seed", type=int, default=1)
    command.add_argument("--words", type=int, default=64, help="data words of each kind")
    command.set_defaults(run=_command_ecc_vectors)

    command = commands.add_parser("ecc-word", help="encode or decode one stored word")
    command.add_argument("--memory", type=int, required=True,
                         help="0 to 6 for a node level, 7 for the leaf")
    command.add_argument("--data", help="data word to encode, hex")
    command.add_argument("--word", help="stored word to decode, hex")
    command.set_defaults(run=_command_ecc_word)

    args = parser.parse_args(argv)
    try:
        return args.run(args)
    except (ValueError, OSError, KeyError) as error:
        _progress(f"error: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
