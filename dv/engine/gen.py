#!/usr/bin/env python3
# Engine testbench inputs

import argparse
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))

import oph_model as model  # noqa: E402

INJECT_FILE = "scrub_inject.txt"

# Node levels 0 and 1 are flops, levels 2 and up sit in RAM macros
FIRST_RAM_LEVEL = 2

# Sweep positions 0 to 3 stay clear, because a sweep may pass them before the scrub stops
CLEAR_POSITIONS = 4


def progress(message):
    print(f"gen: {message}", flush=True)


def sweep_position(memory, address):
    """Position of a node word, counted level by level, as the Scrub section gives it."""
    return model.NUM_SLOTS * ((1 << memory) - 1) + address


def injected_lanes(lanes, rng):
    """Every lane of a small build, and the first, a middle and the last lane of a large one."""
    if lanes <= 4:
        return list(range(lanes))
    return [0, int(rng.integers(1, lanes - 1)), lanes - 1]


def draw_word(memory, lane, rng, used):
    """A free word of one node level, with random node data."""
    while True:
        address = int(rng.integers(0, model.memory_depth(memory)))
        position = sweep_position(memory, address)
        if position >= CLEAR_POSITIONS and position not in used:
            used.add(position)
            break
    data = int(model.node_data(int(rng.integers(0, 1 << 16)), int(rng.integers(0, 64)),
                               int(rng.integers(0, 2))))
    return {"lane": lane, "memory": memory, "address": address, "data": data}


def outcome(word, bits):
    """Stored, injected and repaired words, syndrome and status from the reference decoder."""
    width = model.memory_data_width(word["memory"])
    stored = model.ecc_store(word["data"], width)
    mask = sum(1 << bit for bit in bits)
    injected = stored ^ mask
    status, syndrome, used_data = model.ecc_decode(injected, width)
    if status == model.ECC_CLEAN:
        raise ValueError(f"bits {bits} of word 0x{stored:x} decode clean")
    uncorrectable = status == model.ECC_UNCORRECTABLE
    repaired = injected if uncorrectable else model.ecc_store(used_data, width)
    if not uncorrectable and repaired != stored:
        raise ValueError(f"repair of 0x{injected:x} gives 0x{repaired:x}, not 0x{stored:x}")
    return dict(word, first_bit=bits[0], second_bit=bits[1] if len(bits) > 1 else -1,
                stored=stored, injected=injected, syndrome=syndrome,
                uncorrectable=int(uncorrectable), repaired=repaired)


def scrub_injections(lanes, seed):
    """Node-word injections of the scrub test: a CE at level 0 and at a RAM level in each
    injected lane, and one UE at a RAM level."""
    rng = np.random.default_rng([seed, lanes])
    width = model.memory_word_width(0)
    used = set()
    injections = []
    chosen = injected_lanes(lanes, rng)
    for lane in chosen:
        for memory in (0, int(rng.integers(FIRST_RAM_LEVEL, model.DEPTH))):
            word = draw_word(memory, lane, rng, used)
            injections.append(outcome(word, [int(rng.integers(0, width))]))
    lane = chosen[int(rng.integers(0, len(chosen)))]
    word = draw_word(int(rng.integers(FIRST_RAM_LEVEL, model.DEPTH)), lane, rng, used)
    first, second = (int(bit) for bit in rng.choice(width, size=2, replace=False))
    injections.append(outcome(word, [first, second]))
    return injections


def write_injections(path, injections):
    with open(path, "w") as handle:
        handle.write(f"{len(injections)}\n")
        for item in injections:
            handle.write(f"{item['lane']} {item['memory']} {item['address']} {item['first_bit']} "
                         f"{item['second_bit']} {item['data']:x} {item['stored']:x} "
                         f"{item['injected']:x} {item['syndrome']:x} {item['uncorrectable']} "
                         f"{item['repaired']:x}\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the reference inputs of one engine test")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Name the test as the bench does, without the prefix and the lane count
    name = re.sub(r"\d+$", "", re.sub(r"^engine_", "", args.test))
    if name != "scrub":
        progress(f"{args.test} takes no reference inputs")
        return 0

    injections = scrub_injections(args.lanes, args.seed)
    write_injections(out / INJECT_FILE, injections)
    for item in injections:
        progress(f"lane {item['lane']} memory {item['memory']} address {item['address']} "
                 f"bits {item['first_bit']} {item['second_bit']}: stored {item['stored']:x}, "
                 f"injected {item['injected']:x}, syndrome {item['syndrome']:02x}, "
                 f"{'UE' if item['uncorrectable'] else 'CE'}, after the sweep {item['repaired']:x}")
    progress(f"wrote {len(injections)} injections to {out / INJECT_FILE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
