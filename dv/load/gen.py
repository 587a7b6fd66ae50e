#!/usr/bin/env python3
# Loader testbench inputs

import argparse
import pathlib
import random
import re
import struct
import sys
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))

import oph_model as model  # noqa: E402

HEADER_FIELDS = ("magic", "version", "lanes", "slots", "depth", "classes", "regions", "beats")
GEOMETRY_FIELDS = ("lanes", "slots", "depth", "classes", "regions", "beats")
HEADER_FORMAT = "<IBBBBBBIH"

# Word index of each entry of params.hex
PARAM_CRC = 0
PARAM_BEATS = 1
PARAM_BASE_LO = 2
PARAM_BASE_HI = 3
PARAM_ERROR_BURST = 4
PARAM_READBACK_DELAY = 5
PARAM_MISMATCH = 6
PARAM_ECC = 7
PARAM_CORRUPT_BEAT = 8
PARAM_COUNT = 9

NO_VALUE = 0xFFFFFFFF
READBACK_CYCLES_MAX = 2100


def progress(message):
    print(f"gen: {message}", flush=True)


def load_data_width(lanes):
    return max(24 * lanes, 128)


def write_hex(path, values, width):
    digits = width // 4
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def trailer_offset(lanes):
    return (model.image_beats(lanes) - 1) * model.BEAT_BYTES


def set_header(image, lanes, fields):
    """Rewrite header fields and the trailer CRC so that only the header is wrong."""
    names = HEADER_FIELDS + ("reserved",)
    values = dict(zip(names, struct.unpack(HEADER_FORMAT, image[:model.BEAT_BYTES])))
    values.update(fields)
    image = struct.pack(HEADER_FORMAT, *(values[name] for name in names)) + image[model.BEAT_BYTES:]
    body = trailer_offset(lanes)
    return image[:body] + struct.pack("<I", zlib.crc32(image[:body])) + image[body + 4:]


def node_words(arrays, lanes):
    """Load bus data of every node vector, level 0 to 6 in address order."""
    words = []
    for level in range(model.DEPTH):
        for address in range(model.NUM_SLOTS << level):
            slot, path = divmod(address, 1 << level)
            node = (1 << level) - 1 + path
            data = 0
            for lane in range(lanes):
                field = ((int(arrays["threshold"][lane, slot, node]) & 0xFFFF)
                         | (int(arrays["feature"][lane, slot, node]) << 16)
                         | (int(arrays["default_left"][lane, slot, node]) << 22))
                data |= field << (24 * lane)
            words.append(data)
    return words


def leaf_words(arrays, lanes):
    """Load bus data of every leaf vector in address order."""
    words = []
    for address in range(model.LEAF_VECTORS):
        slot, leaf = divmod(address, model.NUM_LEAVES)
        data = 0
        for lane in range(lanes):
            value = int(arrays["leaf"][lane, slot, leaf]) & 0xFFFF
            data |= value << (24 * lane)
        words.append(data)
    return words


def main():
    parser = argparse.ArgumentParser(description="write the loader testbench inputs")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    test = re.sub(r"_[0-9]+$", "", args.test.removeprefix("load_"))
    lanes = args.lanes
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed * 7919 + lanes)

    # Draw and pack an ensemble
    progress(f"test {test}, seed {args.seed}, {lanes} lanes")
    ensemble = model.random_ensemble(args.seed, num_lanes=lanes)
    image = model.pack(ensemble, lanes)
    arrays = model.model_arrays(ensemble, lanes)
    size = len(image)
    bursts = size // (model.BEAT_BYTES * model.BURST_BEATS)

    params = [0] * PARAM_COUNT
    params[PARAM_ERROR_BURST] = NO_VALUE
    params[PARAM_CORRUPT_BEAT] = NO_VALUE
    params[PARAM_READBACK_DELAY] = READBACK_CYCLES_MAX
    base = rng.randrange(0, 1 << 40) & ~0xFF
    base = min(base, (1 << 40) - size) & ~0xFF

    # Apply the test's own change
    if test == "bad_magic":
        if rng.random() < 0.5:
            magic = model.IMAGE_MAGIC ^ (1 << rng.randrange(32))
            image = set_header(image, lanes, {"magic": magic})
        else:
            image = set_header(image, lanes, {"version": rng.choice([0, 2, 0xFF])})
    elif test == "bad_geometry":
        field = rng.choice(GEOMETRY_FIELDS)
        current = struct.unpack(HEADER_FORMAT, image[:model.BEAT_BYTES])[
            HEADER_FIELDS.index(field)]
        wrong = current ^ (1 << rng.randrange(8 if field != "beats" else 16))
        progress(f"header field {field} changed from {current} to {wrong}")
        image = set_header(image, lanes, {field: wrong})
    elif test == "read_error":
        params[PARAM_ERROR_BURST] = rng.randrange(bursts // 4, 3 * bursts // 4)
        progress(f"read error on burst {params[PARAM_ERROR_BURST]} of {bursts}")
    elif test == "crc_error":
        body = trailer_offset(lanes)
        if rng.random() < 0.5:
            beat = rng.randrange(1, body // model.BEAT_BYTES)
            bit = rng.randrange(128)
            data = bytearray(image)
            data[beat * model.BEAT_BYTES + bit // 8] ^= 1 << (bit % 8)
            image = bytes(data)
            params[PARAM_CORRUPT_BEAT] = beat
            progress(f"flipped bit {bit} of beat {beat}")
        else:
            data = bytearray(image)
            data[body + rng.randrange(4)] ^= 1 << rng.randrange(8)
            image = bytes(data)
            params[PARAM_CORRUPT_BEAT] = body // model.BEAT_BYTES
            progress("changed the trailer CRC")
        arrays = model.unpack(image, lanes, check_crc=False)
    elif test == "readback_mismatch":
        params[PARAM_MISMATCH] = rng.choice([1, 2, 3])
        params[PARAM_READBACK_DELAY] = rng.randrange(50, READBACK_CYCLES_MAX + 1)
    elif test in ("readback_ecc", "readback_parity"):
        params[PARAM_ECC] = rng.choice([1, 2, 3])
        params[PARAM_READBACK_DELAY] = rng.randrange(50, READBACK_CYCLES_MAX + 1)
    elif test in ("readback_service", "readback_fenced", "fence_edge", "fence_shadow"):
        params[PARAM_READBACK_DELAY] = rng.randrange(50, READBACK_CYCLES_MAX + 1)
    elif test not in ("good", "misaligned", "start_busy", "drain", "shadow", "shadow_wait",
                      "start_armed", "shadow_error", "ctrl_bits", "release_late",
                      "release_lag"):
        parser.error(f"unknown test {test}")

    # Expected CRC over every beat before the trailer, or before the failed beat
    params[PARAM_CRC] = zlib.crc32(image[:trailer_offset(lanes)])
    if test == "read_error":
        failed_beat = params[PARAM_ERROR_BURST] * model.BURST_BEATS
        params[PARAM_CRC] = zlib.crc32(image[:failed_beat * model.BEAT_BYTES])
    elif test in ("bad_magic", "bad_geometry"):
        params[PARAM_CRC] = 0
    params[PARAM_BEATS] = size // model.BEAT_BYTES
    params[PARAM_BASE_LO] = base & 0xFFFFFFFF
    params[PARAM_BASE_HI] = base >> 32

    # Write the image and the expected load bus contents
    beats = model.image_beat_values(image)
    width = load_data_width(lanes)
    write_hex(out / "image.hex", beats, 128)
    write_hex(out / "exp_bias.hex", beats[1:1 + model.BIAS_BEATS], 128)
    write_hex(out / "exp_tag.hex", beats[1 + model.BIAS_BEATS:1 + model.BIAS_BEATS + lanes], 128)
    write_hex(out / "exp_node.hex", node_words(arrays, lanes), width)
    write_hex(out / "exp_leaf.hex", leaf_words(arrays, lanes), width)
    write_hex(out / "params.hex", params, 32)
    progress(f"wrote {len(beats)} beats at 0x{base:010x}, CRC-32 0x{params[PARAM_CRC]:08x}, "
             f"to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
