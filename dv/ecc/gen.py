#!/usr/bin/env python3
# Decoder testbench inputs

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))

import oph_model as model  # noqa: E402

DATA_WORDS = 64


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the decoder vectors of one test")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=32)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    if args.test != "ecc_decoder":
        sys.exit(f"gen: unknown test {args.test}")
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"gen: decoder vectors, seed {args.seed}, {DATA_WORDS} data words per kind",
          flush=True)
    count = model.write_ecc_vectors(out / "ecc_vectors.txt", args.seed, DATA_WORDS)
    print(f"gen: wrote {count} vectors to {out / 'ecc_vectors.txt'}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
