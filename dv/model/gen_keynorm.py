#!/usr/bin/env python3
# Key normalizer test vectors

import argparse
import os
import random
import struct
import sys

from keynorm import BINARY32, BINARY64, BYTES, SIGNED, UNSIGNED, Column, normalize

ENTRY_BYTES = {0: 16, 1: 32, 2: 64}
SEED = 0x1B5_4E7

F32_SPECIAL = [
    0x0000_0000, 0x8000_0000, 0x3F80_0000, 0xBF80_0000, 0x7F80_0000, 0xFF80_0000,
    0x0000_0001, 0x8000_0001, 0x007F_FFFF, 0x807F_FFFF, 0x0080_0000, 0x7F7F_FFFF,
    0xFF7F_FFFF, 0x7FC0_0000, 0xFFC0_0000, 0x7F80_0001, 0xFF80_0001, 0x7FFF_FFFF,
    0xFFFF_FFFF, 0x7FA0_0000, 0x4020_0000, 0xC020_0000,
]
F64_SPECIAL = [
    0x0000_0000_0000_0000, 0x8000_0000_0000_0000, 0x3FF0_0000_0000_0000,
    0xBFF0_0000_0000_0000, 0x7FF0_0000_0000_0000, 0xFFF0_0000_0000_0000,
    0x0000_0000_0000_0001, 0x8000_0000_0000_0001, 0x000F_FFFF_FFFF_FFFF,
    0x800F_FFFF_FFFF_FFFF, 0x0010_0000_0000_0000, 0x7FEF_FFFF_FFFF_FFFF,
    0xFFEF_FFFF_FFFF_FFFF, 0x7FF8_0000_0000_0000, 0xFFF8_0000_0000_0000,
    0x7FF0_0000_0000_0001, 0xFFF0_0000_0000_0001, 0x7FFF_FFFF_FFFF_FFFF,
    0xFFFF_FFFF_FFFF_FFFF, 0x7FF4_0000_0000_0000, 0x4004_0000_0000_0000,
    0xC004_0000_0000_0000,
]


def integer_specials(width, signed):
    nbits = 8 * width
    top = (1 << nbits) - 1
    if signed:
        return [0, 1, top, 1 << (nbits - 1), (1 << (nbits - 1)) - 1, top - 1, 0x5A & top]
    return [0, 1, top, top - 1, 1 << (nbits - 1), (1 << (nbits - 1)) - 1, 0xA5 & top]


def special_values(col_type, width):
    if col_type == UNSIGNED:
        return integer_specials(width, False)
    if col_type == SIGNED:
        return integer_specials(width, True)
    if col_type == BINARY32:
        return F32_SPECIAL
    if col_type == BINARY64:
        return F64_SPECIAL
    top = (1 << (8 * width)) - 1
    return [0, top, 1, top - 1, int.from_bytes(b"ibsortAZ"[:width], "little")]


def type_widths(col_type):
    return {UNSIGNED: [1, 2, 4, 8], SIGNED: [1, 2, 4, 8], BINARY32: [4], BINARY64: [8],
            BYTES: list(range(1, 9))}[col_type]


def vector_line(esz, cols, entry):
    words = [col.pack() for col in cols] + [0] * (4 - len(cols))
    padded = bytes(entry) + bytes(64 - len(entry))
    key = normalize(padded, cols)
    return "%d %d %s %0128x %033x" % (
        esz, len(cols), " ".join("%08x" % word for word in words),
        int.from_bytes(padded, "little"), key)


def place(entry, col, value, null):
    entry[col.offset : col.offset + col.width] = value.to_bytes(col.width, "little")
    if col.null_en:
        if null:
            entry[col.null_offset] |= 1 << col.null_bit
        else:
            entry[col.null_offset] &= ~(1 << col.null_bit) & 0xFF


def random_layout(rng, esz, num_cols):
    size = ENTRY_BYTES[esz]
    budget = 16
    cols = []
    for index in range(num_cols):
        left = num_cols - index - 1
        choices = [(t, w) for t in (UNSIGNED, SIGNED, BINARY32, BINARY64, BYTES)
                   for w in type_widths(t) if w <= budget - left]
        col_type, width = rng.choice(choices)
        budget -= width
        null_en = rng.random() < 0.5
        cols.append(Column(
            offset=rng.randrange(0, size - width + 1),
            type=col_type,
            width=width,
            desc=rng.randrange(2),
            null_en=int(null_en),
            nulls_last=rng.randrange(2) if null_en else 0,
            null_offset=rng.randrange(size) if null_en else 0,
            null_bit=rng.randrange(8) if null_en else 0,
        ))
    return cols


def random_value(rng, col):
    if rng.random() < 0.4:
        return rng.choice(special_values(col.type, col.width))
    return rng.getrandbits(8 * col.width)


def directed(rng):
    lines = []

    # Sweep every type, width, order and null mode on its own
    # Only 64-byte entries get every special value, to keep the file small.
    for esz, size in ENTRY_BYTES.items():
        for col_type in (UNSIGNED, SIGNED, BINARY32, BINARY64, BYTES):
            for width in type_widths(col_type):
                for desc in (0, 1):
                    for null_mode in ((0, 0), (1, 0), (1, 1)):
                        offset = rng.randrange(0, size - width + 1)
                        null_offset = rng.randrange(size)
                        col = Column(offset=offset, type=col_type, width=width, desc=desc,
                                     null_en=null_mode[0], nulls_last=null_mode[1],
                                     null_offset=null_offset if null_mode[0] else 0,
                                     null_bit=rng.randrange(8) if null_mode[0] else 0)
                        nulls = (False, True) if null_mode[0] else (False,)
                        values = special_values(col_type, width)
                        if esz != 2:
                            values = rng.sample(values, 2)
                        for value in values:
                            for null in nulls:
                                entry = bytearray(rng.randbytes(size))
                                place(entry, col, value, null)
                                lines.append(vector_line(esz, [col], entry))

    # Check columns that end at the last byte of the entry
    for esz, size in ENTRY_BYTES.items():
        for width in (1, 2, 4, 8):
            col = Column(offset=size - width, type=UNSIGNED, width=width, null_en=1,
                         nulls_last=1, null_offset=size - 1, null_bit=7)
            for null in (False, True):
                entry = bytearray(rng.randbytes(size))
                place(entry, col, rng.getrandbits(8 * width), null)
                lines.append(vector_line(esz, [col], entry))

    # Share the null byte with the key bytes
    col = Column(offset=0, type=UNSIGNED, width=8, null_en=1, null_offset=3, null_bit=0)
    for value in (0, 1 << 24, 0xFFFF_FFFF_FFFF_FFFF):
        lines.append(vector_line(0, [col], value.to_bytes(8, "little") + bytes(8)))

    # Fill all 132 key bits with four columns
    layouts = [
        [Column(0, UNSIGNED, 8), Column(8, SIGNED, 4), Column(12, BINARY32, 4)],
        [Column(0, BINARY64, 8, desc=1), Column(8, BYTES, 8, null_en=1, null_offset=15,
                                                null_bit=3)],
        [Column(4, BYTES, 4), Column(0, SIGNED, 4, desc=1), Column(8, UNSIGNED, 4,
                                                                     null_en=1, nulls_last=1),
         Column(12, BINARY32, 4, desc=1, null_en=1, null_offset=12, null_bit=7)],
        [Column(15, UNSIGNED, 1), Column(14, SIGNED, 1, desc=1), Column(0, BINARY64, 8),
         Column(8, BYTES, 6, desc=1)],
    ]
    for cols in layouts:
        for _ in range(40):
            entry = bytearray(rng.randbytes(16))
            for col in cols:
                place(entry, col, random_value(rng, col), col.null_en and rng.random() < 0.3)
            lines.append(vector_line(0, cols, entry))
    return lines


def random_vectors(rng, count):
    lines = []
    for _ in range(count):
        esz = rng.randrange(3)
        cols = random_layout(rng, esz, rng.randint(1, 4))
        entry = bytearray(rng.randbytes(ENTRY_BYTES[esz]))
        for col in cols:
            place(entry, col, random_value(rng, col), col.null_en and rng.random() < 0.25)
        lines.append(vector_line(esz, cols, entry))
    return lines


def self_check():
    entry = struct.pack("<d", 2.5) + bytes(8)
    key = normalize(entry, [Column(0, BINARY64, 8)])
    expected = (1 << 131) | (0xC004_0000_0000_0000 << 67)
    if key != expected:
        sys.exit("FAIL keynorm example from the specification: got %033x" % key)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/keynorm/vectors.txt")
    parser.add_argument("--random", type=int, default=2500)
    args = parser.parse_args()

    self_check()
    rng = random.Random(SEED)
    lines = directed(rng) + random_vectors(rng, args.random)
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("keynorm: wrote %d vectors to %s" % (len(lines), args.out))


if __name__ == "__main__":
    main()
