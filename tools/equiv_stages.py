#!/usr/bin/env python3
"""Append the black-box modules of the equivalence reference to every synthesis stage."""

import argparse
import pathlib
import struct
import sys
import zlib

GZIP_MAGIC = b"\x1f\x8b"
FLAG_HEADER_CRC = 0x02
FLAG_EXTRA = 0x04
FLAG_NAME = 0x08
FLAG_COMMENT = 0x10


def header_length(data):
    """Return the length of a gzip member's header."""
    flags = data[3]
    if flags & FLAG_HEADER_CRC:
        raise ValueError("header CRC present")
    position = 10
    if flags & FLAG_EXTRA:
        position += 2 + struct.unpack("<H", data[position:position + 2])[0]
    for flag in (FLAG_NAME, FLAG_COMMENT):
        if flags & flag:
            position = data.index(b"\0", position) + 1
    return position


def append_packed(path, boxes):
    """Unpack a stage, append the boxes and pack it again as one member with the same header."""
    data = path.read_bytes()
    start = header_length(data)
    inflater = zlib.decompressobj(-zlib.MAX_WBITS)
    text = inflater.decompress(data[start:]) + inflater.flush()
    if len(inflater.unused_data) != 8:
        raise ValueError("not a single gzip member")
    text += boxes

    # Grow the length in the time field with the text
    # Synthesis writes its packed stages in a short form and keeps the length of the expanded
    # text in the header's time field. The checker leaves out a stage whose text runs past it.
    header = bytearray(data[:start])
    expanded = struct.unpack("<I", header[4:8])[0] + len(boxes)
    header[4:8] = struct.pack("<I", expanded & 0xFFFFFFFF)

    deflater = zlib.compressobj(9, zlib.DEFLATED, -zlib.MAX_WBITS)
    body = deflater.compress(text) + deflater.flush()
    trailer = struct.pack("<II", zlib.crc32(text) & 0xFFFFFFFF, len(text) & 0xFFFFFFFF)
    path.write_bytes(bytes(header) + body + trailer)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stages", type=pathlib.Path)
    parser.add_argument("boxes", type=pathlib.Path)
    args = parser.parse_args()

    boxes = args.boxes.read_bytes()
    plain = packed = 0
    for stage in sorted(args.stages.glob("*.v")):
        with open(stage, "rb") as handle:
            magic = handle.read(2)
        try:
            if magic == GZIP_MAGIC:
                append_packed(stage, boxes)
                packed += 1
            else:
                with open(stage, "ab") as handle:
                    handle.write(boxes)
                plain += 1
        except (ValueError, zlib.error) as error:
            print(f"FAIL  equiv: stage {stage} could not take the boxes: {error}", file=sys.stderr)
            return 1
    if plain + packed == 0:
        print(f"FAIL  equiv: no stage in {args.stages}", file=sys.stderr)
        return 1
    print(f"equiv: boxes appended to {plain + packed} stages, {packed} of them packed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
