#!/usr/bin/env python3
# Model self-checks

import math
import os
import random
import struct
import sys
import tempfile

import cross_check
import gen_cases
import keynorm
import model
from crc64 import crc64_xz
from image import Memory
from keynorm import BINARY32, BINARY64, BYTES, SIGNED, UNSIGNED, Column, normalize

failures = []


def check(condition, what):
    print("selftest: %-60s %s" % (what, "ok" if condition else "FAIL"))
    if not condition:
        failures.append(what)


def semantic_value(col, raw):
    """Comparable Python value of one non-null column, NaN as +infinity plus one."""
    if col.type == UNSIGNED:
        return int.from_bytes(raw, "little")
    if col.type == SIGNED:
        return int.from_bytes(raw, "little", signed=True)
    if col.type == BYTES:
        return raw
    value = struct.unpack("<f" if col.type == BINARY32 else "<d", raw)[0]
    return (1, 0.0) if math.isnan(value) else (0, value + 0.0)


def order_matches_semantics(rng, col, trials):
    """Compare key order against Python comparison of decoded values."""
    specials = gen_cases.special_values(col.type, col.width)
    for _ in range(trials):
        raws = []
        for _ in range(2):
            value = rng.choice(specials) if rng.random() < 0.5 else rng.getrandbits(8 * col.width)
            raws.append(value.to_bytes(col.width, "little"))
        keys = [normalize(raw + bytes(16 - col.width), [col]) for raw in raws]
        values = [semantic_value(col, raw) for raw in raws]
        if col.type in (BINARY32, BINARY64) and col.desc:
            values = [(nan, -number) for nan, number in values]
        elif col.desc and col.type == BYTES:
            values = [bytes(255 - byte for byte in value) for value in values]
        elif col.desc:
            values = [-value for value in values]
        if (keys[0] < keys[1]) != (values[0] < values[1]):
            return False
        if (keys[0] == keys[1]) != (values[0] == values[1]):
            return False
    return True


def cross_check_catches(mutant, case_name):
    """Generate a case with a broken encoder and expect the cross-check to disagree."""
    saved = keynorm.encode_column
    keynorm.encode_column = mutant(saved)
    try:
        case = gen_cases.SMALL[case_name](case_name)
        with tempfile.TemporaryDirectory() as directory:
            case.write(directory, model.Options())
            _, problems = cross_check.check_case(directory)
    finally:
        keynorm.encode_column = saved
    return bool(problems)


def main():
    rng = random.Random(7)

    # Check the checksum and the specification example
    check(crc64_xz(b"123456789") == 0x995D_C9BB_DF19_39FA, "CRC-64/XZ check value")
    key = normalize(struct.pack("<d", 2.5) + bytes(8), [Column(0, BINARY64, 8)])
    check(key == (1 << 131) | (0xC004_0000_0000_0000 << 67), "binary64 2.5 example key")

    # Check key order against decoded values
    for col_type in (UNSIGNED, SIGNED, BINARY32, BINARY64, BYTES):
        for width in gen_cases.type_widths(col_type):
            for desc in (0, 1):
                col = Column(0, col_type, width, desc=desc)
                check(order_matches_semantics(rng, col, 400),
                      "order of %s%d %s" % (keynorm.TYPE_NAMES[col_type], 8 * width,
                                            "desc" if desc else "asc"))

    # Check null ranks and zero value bits
    for nulls_last in (0, 1):
        for desc in (0, 1):
            col = Column(0, BINARY32, 4, desc=desc, null_en=1, nulls_last=nulls_last,
                         null_offset=4, null_bit=2)
            null = struct.pack("<f", float("nan")) + bytes([4]) + bytes(11)
            values = [struct.pack("<f", v) + bytes(12) for v in (-math.inf, 0.0, math.inf)]
            values.append(struct.pack("<I", 0x7FC0_0000) + bytes(12))
            null_key = normalize(null, [col])
            keys = [normalize(value, [col]) for value in values]
            placed = all(null_key > k for k in keys) if nulls_last else all(null_key < k
                                                                           for k in keys)
            check(placed and null_key & ((1 << 128) - 1) == 0,
                  "null placement, nulls_last %d desc %d" % (nulls_last, desc))

    # Check descriptor rules
    options = model.Options()
    good = model.Descriptor(num_runs=4, cols=(Column(0, UNSIGNED, 8).pack(), 0, 0, 0))
    check(model.descriptor_problem(good, options) is None, "good descriptor accepted")
    rejected = 0
    kinds = gen_cases.bad_descriptor_kinds()
    for _, change in kinds:
        desc = model.Descriptor(**good.__dict__)
        change(desc)
        rejected += model.descriptor_problem(desc, options) is not None
    check(rejected == len(kinds), "every bad descriptor kind rejected")
    check(model.Descriptor.unpack(good.pack()) == good, "descriptor pack and unpack")

    # Check the record layout
    record = model.Record(tag=0x1234, opcode=1, status=1, unit=2, code=0x10, run=4095,
                          offset=8, out_count=5, out_sum=6, in_count=7, in_sum=8)
    data = record.pack()
    check(len(data) == 64 and data[0:2] == b"\x34\x12" and data[3] == 1 and data[5] == 0x10
          and struct.unpack_from("<II", data, 8) == (4095, 8)
          and struct.unpack_from("<4Q", data, 0x10) == (5, 6, 7, 8), "record layout")
    check(record.match_mask() == ~(0xFF << 0x30) & ((1 << 64) - 1), "record cycles not compared")

    # Check memory images round trip
    memory = Memory()
    memory.write(0x1_0000_0030, bytes(range(100)))
    with tempfile.TemporaryDirectory() as directory:
        path = os.path.join(directory, "mem.hex")
        memory.dump(path)
        check(Memory.load(path).read(0x1_0000_0030, 100) == bytes(range(100)),
              "memory image round trip")

    # Check a checkpoint taken after ten committed entries
    memory = Memory()
    runs = [gen_cases.make_run(rng, length, 0, [Column(0, UNSIGNED, 1)]) for length in (7, 0, 9)]
    table = [(0x1000 + 0x100 * run, len(entries), 0) for run, entries in enumerate(runs)]
    for (base, _, _), entries in zip(table, runs):
        memory.write(base, b"".join(entries))
    for run, (base, length, _) in enumerate(table):
        memory.write(0x800 + 16 * run, struct.pack("<QII", base, length, 0))
    desc = model.Descriptor(num_runs=3, src_addr=0x800, out_addr=0x4000,
                            cols=(Column(0, UNSIGNED, 1).pack(), 0, 0, 0))
    result = model.merge_job(memory, desc, [], options)
    image = model.checkpoint_image(result, 10, [7, 0, 9], levels=2)
    committed = struct.unpack_from("<4I", image, 0x100)
    magic, flags, out_count = struct.unpack_from("<IIQ", image, 0x40)
    check(len(image) == 0x100 + 32 and image[:64] == desc.pack() and magic == 0x4942_5343
          and flags == 3 and out_count == 10 and sum(committed) == 10
          and struct.unpack_from("<4I", image, 0x110) == (7, 0, 9, 0), "checkpoint layout")
    last_key = int.from_bytes(image[0x70:0x90], "little")
    check(last_key == result.merged[9][0] and last_key >> 132 == 0, "checkpoint last key")

    # Check that the cross-check sees a broken encoder
    def no_descending_nan(encode):
        def mutant(entry, col):
            rank, value = encode(entry, col)
            if col.desc and col.type in (BINARY32, BINARY64) and value == (1 << 8 * col.width) - 1:
                value = 0
            return rank, value
        return mutant

    def signed_as_unsigned(encode):
        def mutant(entry, col):
            rank, value = encode(entry, col)
            if col.type == SIGNED:
                value ^= 1 << (8 * col.width - 1)
            return rank, value
        return mutant

    def minus_zero_kept(encode):
        def mutant(entry, col):
            rank, value = encode(entry, col)
            raw = int.from_bytes(entry[col.offset : col.offset + col.width], "little")
            if col.type in (BINARY32, BINARY64) and raw == 1 << (8 * col.width - 1):
                value -= 1 if not col.desc else -1
            return rank, value
        return mutant

    def nulls_swapped(encode):
        def mutant(entry, col):
            rank, value = encode(entry, col)
            return (rank ^ 1 if col.null_en else rank), value
        return mutant

    check(cross_check_catches(no_descending_nan, "types_64b"), "cross-check sees descending NaN")
    check(cross_check_catches(signed_as_unsigned, "merge_7runs"), "cross-check sees sign bit")
    check(cross_check_catches(minus_zero_kept, "types_32b"), "cross-check sees -0.0")
    check(cross_check_catches(nulls_swapped, "types_16b"), "cross-check sees null rank")

    if failures:
        print("FAIL selftest: %d check(s) failed" % len(failures))
        sys.exit(1)
    print("selftest: all checks passed")


if __name__ == "__main__":
    main()
