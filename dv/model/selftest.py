#!/usr/bin/env python3
# Model self-checks

import math
import os
import itertools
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
        future = case_name in gen_cases.FUTURE
        case = (gen_cases.FUTURE if future else gen_cases.SMALL)[case_name](case_name)
        with tempfile.TemporaryDirectory() as directory:
            case.write(directory, FULL if future else model.Options())
            _, problems = cross_check.check_case(directory)
    finally:
        keynorm.encode_column = saved
    return bool(problems)


FULL = model.Options(unsupported_runform=False, unsupported_resume=False)
RESUME_SLOT = 0x8000
RESUME_CKPT = 0x2_0000_0000


def place_merge(memory, rng, lengths, entry_size, cols, job):
    """Write sorted runs, their run table and a merge descriptor. Returns the descriptor."""
    entry_bytes = model.ENTRY_BYTES[entry_size]
    table_addr = 0x10_0000 + job * 0x1_0000
    addr = 0x1000_0000 + job * 0x100_0000
    for run, length in enumerate(lengths):
        entries = gen_cases.make_run(rng, length, entry_size, cols)
        memory.write(addr, b"".join(entries))
        memory.write(table_addr + 16 * run, struct.pack("<QII", addr, length, 0))
        addr += -(-length // 4) * 4 * entry_bytes
    return model.Descriptor(entry_size=entry_size, num_runs=len(lengths), num_cols=len(cols),
                            src_addr=table_addr, out_addr=0x4000_0000 + job * 0x100_0000,
                            ckpt_addr=0x6000_0000 + job * 0x10_0000,
                            cols=tuple([col.pack() for col in cols] + [0] * (4 - len(cols))))


def run_resume(memory, image):
    """Load a checkpoint image and run a resume job through the descriptor check."""
    memory.write(RESUME_CKPT, image)
    desc = model.Descriptor(opcode=model.RESUME, tag=0x5E5, num_runs=0, num_cols=0,
                            src_addr=RESUME_CKPT, ckpt_addr=RESUME_CKPT + 0x10_0000)
    memory.write(RESUME_SLOT, desc.pack())
    return model.run_job(memory, RESUME_SLOT, [], FULL)


def same_as_uninterrupted(full, resumed, out_count):
    """True when the prefix and the resumed output give the uninterrupted bytes and record."""
    desc = full.descriptor
    entry_bytes = model.ENTRY_BYTES[desc.entry_size]
    record = model.Record(**resumed.record.__dict__)
    record.tag, record.opcode = full.record.tag, full.record.opcode
    return (full.stream[: out_count * entry_bytes] + resumed.stream == full.stream
            and resumed.out_addr == desc.out_addr + out_count * entry_bytes
            and record == full.record and resumed.writes == full.writes)


def check_resume(rng):
    jobs = [([7, 0, 9, 33, 20], 0, [Column(0, UNSIGNED, 1)]),
            ([10, 3, 25], 2, [Column(8, SIGNED, 2, desc=1)]),
            ([rng.randint(0, 30) for _ in range(6)], 1, [Column(4, BYTES, 2),
                                                        Column(0, UNSIGNED, 1)])]
    for job, (lengths, entry_size, cols) in enumerate(jobs):
        memory = Memory()
        full = model.merge_job(memory, place_merge(memory, rng, lengths, entry_size, cols, job),
                               [], FULL)

        # Resume from every burst boundary with the least, the most and random arrivals
        stops = list(model.stop_points(full))
        agree = 0
        for out_count in stops:
            committed = model.committed_counts(full, out_count)
            choices = [model.arrived_choices(length, done)
                       for (_, length, _), done in zip(full.table, committed)]
            picks = [[options[0] for options in choices], [options[-1] for options in choices]]
            picks += [[rng.choice(options) for options in choices] for _ in range(3)]
            agree += all(same_as_uninterrupted(full, run_resume(
                memory, model.checkpoint_image(full, out_count, arrived)), out_count)
                for arrived in picks)
        check(agree == len(stops), "merge job %d resumed from all %d burst boundaries"
              % (job, len(stops)))

    # Try every legal arrival at every stop of one small job
    memory = Memory()
    full = model.merge_job(memory, place_merge(memory, rng, [5, 6, 3], 2,
                                               [Column(0, UNSIGNED, 1)], 4), [], FULL)
    tried = 0
    agree = 0
    for out_count in model.stop_points(full):
        committed = model.committed_counts(full, out_count)
        for arrived in itertools.product(*[model.arrived_choices(length, done) for
                                           (_, length, _), done in zip(full.table, committed)]):
            tried += 1
            agree += same_as_uninterrupted(full, run_resume(
                memory, model.checkpoint_image(full, out_count, list(arrived))), out_count)
    check(agree == tried, "every legal arrival (%d) gives the same resume" % tried)


def check_ckpt_bad(rng):
    memory = Memory()
    full = model.merge_job(memory, place_merge(memory, rng, [20, 14, 9], 0,
                                               [Column(0, UNSIGNED, 2)], 0), [], FULL)
    good = model.merge_checkpoint(full, 16, [20, 14, 9])

    def broken(change):
        ckpt = model.Checkpoint(**{name: (list(value) if isinstance(value, list) else value)
                                   for name, value in good.__dict__.items()})
        change(ckpt)
        return ckpt.pack()

    def move_commit(ckpt):
        ckpt.committed[0] -= 1
        ckpt.committed[1] += 1

    def over_arrival(ckpt):
        ckpt.committed[2] = 1
        ckpt.arrived[2] = 0
        ckpt.committed[0] -= 1

    kinds = [("committed sum differs from out_count", lambda c: setattr(c, "out_count", 15)),
             ("committed above arrived", over_arrival),
             ("arrived above length", lambda c: c.arrived.__setitem__(1, 15)),
             ("count on a run past num_runs", lambda c: c.arrived.append(1)),
             ("bad magic", lambda c: setattr(c, "magic", 0x4942_5344)),
             ("valid flag clear", lambda c: setattr(c, "flags", 2))]
    for label, change in kinds:
        result = run_resume(memory, broken(change))
        record = result.record
        check(record.status == model.FAILED and record.code == model.CKPT_BAD
              and record.unit == model.UNIT_JOB and record.flags == 2 and not result.stream,
              "CKPT_BAD for " + label)

    # A commit moved between runs passes the load check and fails at job end
    result = run_resume(memory, broken(move_commit))
    check(result.record.code in (model.COUNT, model.CHECKSUM)
          and result.record.unit == model.UNIT_INTEGRITY, "moved commit fails the job-end check")
    result = run_resume(memory, good.pack())
    check(result.good and same_as_uninterrupted(full, result, 16), "unchanged checkpoint resumes")

    # A read fault past the committed point fails the resume and names its chunk
    memory.write(RESUME_CKPT, good.pack())
    base = full.table[0][0]
    fault = model.Fault("rd_decerr", base + 4 * 16 * 4)
    result = model.run_job(memory, RESUME_SLOT, [fault], FULL)
    record = result.record
    check(record.status == model.FAILED and record.unit == model.UNIT_READ
          and record.code == model.RD_DECERR and (record.run, record.offset) == (0, 16)
          and record.tag == 0x5E5 and record.flags == model.RECORD_CKPT_WRITTEN
          and not result.stream_exact, "read fault in a resumed job names run 0 offset 16")


def check_runform(rng):
    memory = Memory()
    cols = [Column(3, UNSIGNED, 1)]
    total = 2 * model.TILE_ENTRIES + 5000
    data = rng.randbytes(16 * total)
    memory.write(0x1000_0000, data)
    desc = model.Descriptor(opcode=model.RUN_FORMATION, num_runs=0, src_addr=0x1000_0000,
                            out_addr=0x4000_0000, ckpt_addr=0x6000_0000,
                            cols=(cols[0].pack(), 0, 0, 0), num_entries=total,
                            table_out_addr=0x5000_0000)
    memory.write(RESUME_SLOT + 64, desc.pack())
    full = model.run_job(memory, RESUME_SLOT + 64, [], FULL)

    # Check every tile against the raw key byte and the input positions
    sorted_tiles = 0
    for tile, (base, length, _) in enumerate(full.table):
        first = tile * model.TILE_ENTRIES
        positions = [position for _, position in full.order[first : first + length]]
        pairs = [(data[16 * p + 3], p) for p in positions]
        sorted_tiles += (pairs == sorted(pairs) and sorted(positions) == list(
            range(first, first + length)) and base == desc.out_addr + 16 * first)
    table = b"".join(struct.pack("<QII", 0x4000_0000 + 16 * 8192 * t, length, 0)
                     for t, length in enumerate((8192, 8192, 5000)))
    check(sorted_tiles == 3 and full.writes == [(0x5000_0000, table, True)]
          and full.good and full.record.out_count == total, "run formation of 2.6 tiles")

    # Stop in tile 0, at the tile-1 boundary and inside tile 1
    for out_count in (4096, model.TILE_ENTRIES, model.TILE_ENTRIES + 3008):
        ckpt = model.runform_checkpoint(full, out_count)
        boundary = ckpt.tiles_done * model.TILE_ENTRIES
        resumed = run_resume(memory, ckpt.pack())
        check(resumed.good and same_as_uninterrupted(full, resumed, boundary),
              "run formation resumed from tile %d after %d entries" % (ckpt.tiles_done,
                                                                       out_count))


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

    # Check a checkpoint taken after one committed burst
    memory = Memory()
    desc = place_merge(memory, rng, [17, 0, 9], 0, [Column(0, UNSIGNED, 1)], 0)
    result = model.merge_job(memory, desc, [], options)
    image = model.checkpoint_image(result, 16, [17, 0, 9], levels=2)
    committed = struct.unpack_from("<4I", image, 0x100)
    magic, flags, out_count = struct.unpack_from("<IIQ", image, 0x40)
    check(len(image) == 0x100 + 32 and image[:64] == desc.pack() and magic == 0x4942_5343
          and flags == 3 and out_count == 16 and sum(committed) == 16
          and struct.unpack_from("<4I", image, 0x110) == (17, 0, 9, 0), "checkpoint layout")
    last_key = int.from_bytes(image[0x70:0x90], "little")
    check(last_key == result.merged[15][0] and last_key >> 132 == 0, "checkpoint last key")

    check_resume(rng)
    check_ckpt_bad(rng)
    check_runform(rng)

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
    check(cross_check_catches(signed_as_unsigned, "runform_1tile"),
          "cross-check sees sign bit in run formation")
    check(cross_check_catches(signed_as_unsigned, "resume_ckpt_bad"),
          "cross-check sees sign bit in a resume")

    if failures:
        print("FAIL selftest: %d check(s) failed" % len(failures))
        sys.exit(1)
    print("selftest: all checks passed")


if __name__ == "__main__":
    main()
