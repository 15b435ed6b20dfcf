#!/usr/bin/env python3
# NumPy cross-check of generated cases

import argparse
import os
import struct
import sys

import numpy as np

ENTRY_BYTES = {0: 16, 1: 32, 2: 64}
TILE_ENTRIES = 8192
POLY = np.uint64(0xC96C_5795_D787_0F42)
ONE = np.uint64(1)


def load_hex(path, fields):
    lines = {}
    with open(path) as handle:
        for text in handle:
            parts = text.split()
            if len(parts) != fields:
                raise ValueError("%s: bad line %r" % (path, text))
            lines[int(parts[0], 16)] = [int(part, 16) for part in parts[1:]]
    return lines


def load_job(path):
    job = {}
    with open(path) as handle:
        for text in handle:
            parts = text.split()
            if parts and not parts[0].startswith("#") and parts[0] not in job:
                job[parts[0]] = parts[1:]
    return job


def read_bytes(lines, addr, length):
    """Read memory from mem.hex lines, zero where no line is listed."""
    out = bytearray()
    while length:
        base = addr & ~63
        data = lines.get(base, [0])[0].to_bytes(64, "little")
        take = min(length, 64 - (addr - base))
        out += data[addr - base : addr - base + take]
        addr += take
        length -= take
    return bytes(out)


def expected_bytes(expect, addr, length):
    """Return the data, match flags and write flags of expect.hex over a byte range."""
    first = addr & ~63
    count = (addr + length - first + 63) // 64
    data = bytearray()
    match = np.zeros(count * 64, dtype=bool)
    write = np.zeros(count * 64, dtype=bool)
    bits = np.arange(64, dtype=np.uint64)
    for index in range(count):
        line = expect.get(first + 64 * index, [0, 0, 0])
        data += line[0].to_bytes(64, "little")
        match[64 * index : 64 * index + 64] = np.uint64(line[1]) >> bits & np.uint64(1)
        write[64 * index : 64 * index + 64] = np.uint64(line[2]) >> bits & np.uint64(1)
    start = addr - first
    return bytes(data[start : start + length]), match[start : start + length], \
        write[start : start + length]


def little_unsigned(raw):
    value = np.zeros(raw.shape[0], dtype=np.uint64)
    for index in range(raw.shape[1]):
        value |= raw[:, index].astype(np.uint64) << np.uint64(8 * index)
    return value


def big_unsigned(raw):
    return little_unsigned(raw[:, ::-1])


def column_sort_keys(data, word):
    """Sort keys of one column, most significant first: null rank, NaN flag, value."""
    offset = word & 0x3F
    col_type = (word >> 6) & 7
    width = ((word >> 9) & 7) + 1
    descending = (word >> 12) & 1
    null_en = (word >> 13) & 1
    nulls_last = (word >> 14) & 1
    null_offset = (word >> 15) & 0x3F
    null_bit = (word >> 21) & 7

    raw = np.ascontiguousarray(data[:, offset : offset + width])
    count = data.shape[0]
    nan = np.zeros(count, dtype=bool)
    if col_type == 0:
        value = little_unsigned(raw)
        value = ~value if descending else value
    elif col_type == 1:
        value = raw.view("<i%d" % width).reshape(count).astype(np.int64)
        value = ~value if descending else value
    elif col_type in (2, 3):
        with np.errstate(invalid="ignore"):
            value = raw.view("<f%d" % width).reshape(count).astype(np.float64)
        nan = np.isnan(value)
        value = np.where(nan | (value == 0.0), 0.0, value)
        value = -value if descending else value
    elif col_type == 4:
        value = big_unsigned(raw)
        value = ~value if descending else value
    else:
        raise ValueError("column type %d" % col_type)

    null = np.zeros(count, dtype=bool)
    if null_en:
        null = (data[:, null_offset] >> null_bit & 1).astype(bool)
    rank = np.where(null, 1 if nulls_last else 0, 0 if nulls_last else 1)
    value = np.where(null, np.zeros_like(value), value)
    nan &= ~null
    return [rank, nan.astype(np.uint8), value]


def crc64_rows(data):
    """CRC-64/XZ of every row, bit by bit across all rows at once."""
    crc = np.full(data.shape[0], np.uint64(0xFFFF_FFFF_FFFF_FFFF))
    for column in range(data.shape[1]):
        crc ^= data[:, column].astype(np.uint64)
        for _ in range(8):
            crc = np.where(crc & ONE, (crc >> ONE) ^ POLY, crc >> ONE)
    return crc ^ np.uint64(0xFFFF_FFFF_FFFF_FFFF)


def sort_keys(data, cols, num_cols):
    keys = []
    for word in cols[:num_cols]:
        keys += column_sort_keys(data, word)
    return keys


def merge_input(mem, desc):
    """Rows of every run in run order, and the merge order on (columns, run, position)."""
    entry_size, _, num_runs, num_cols = struct.unpack_from("<BHHB", desc, 1)
    src_addr = struct.unpack_from("<Q", desc, 8)[0]
    cols = struct.unpack_from("<4I", desc, 0x20)
    entry_bytes = ENTRY_BYTES[entry_size]
    blocks = []
    runs = []
    for run in range(num_runs):
        base, length = struct.unpack("<QI", read_bytes(mem, src_addr + 16 * run, 12))
        blocks.append(read_bytes(mem, base, length * entry_bytes))
        runs += [run] * length
    runs = np.array(runs, dtype=np.int64)
    data = np.frombuffer(b"".join(blocks), dtype=np.uint8).reshape(len(runs), entry_bytes)
    order = np.lexsort([np.arange(len(runs)), runs] + sort_keys(data, cols, num_cols)[::-1])
    starts = np.concatenate([[0], np.cumsum(np.bincount(runs, minlength=num_runs))])
    return data, order, runs, np.arange(len(runs)) - starts[runs]


def runform_input(mem, desc):
    """Input rows and the tile-by-tile order, each tile sorted by stable argsorts."""
    entry_size, _, _, num_cols = struct.unpack_from("<BHHB", desc, 1)
    src_addr = struct.unpack_from("<Q", desc, 8)[0]
    cols = struct.unpack_from("<4I", desc, 0x20)
    total = struct.unpack_from("<Q", desc, 0x30)[0]
    entry_bytes = ENTRY_BYTES[entry_size]
    data = np.frombuffer(read_bytes(mem, src_addr, total * entry_bytes),
                         dtype=np.uint8).reshape(total, entry_bytes)
    keys = sort_keys(data, cols, num_cols)
    tiles = []
    for first in range(0, total, TILE_ENTRIES):
        index = np.arange(first, min(first + TILE_ENTRIES, total))
        for key in keys[::-1]:
            index = index[np.argsort(key[index], kind="stable")]
        tiles.append(index)
    order = np.concatenate(tiles) if tiles else np.zeros(0, dtype=np.int64)
    return data, order, np.arange(total) // TILE_ENTRIES, np.arange(total) % TILE_ENTRIES


def check_job(mem, expect, cq_base, slot, desc_addr):
    """Check one job and return a list of problems."""
    problems = []
    desc = read_bytes(mem, desc_addr, 64)
    opcode, entry_size, tag, num_runs, num_cols = struct.unpack_from("<BBHHB", desc, 0)
    out_addr = struct.unpack_from("<Q", desc, 0x10)[0]
    record, record_match, _ = expected_bytes(expect, cq_base + 64 * slot, 64)
    if not record_match[:6].all():
        return ["completion record header not compared"]
    status, unit, code = record[3], record[4], record[5]

    # Leave alone jobs that never read run data, a failed descriptor read among them
    if opcode not in (1, 2, 3) or (status != 0 and (unit == 1 or record[2] == 0)):
        if opcode == 1 and entry_size in ENTRY_BYTES and 1 <= num_runs <= 4096:
            _, _, write = expected_bytes(expect, out_addr, 256)
            if write.any():
                problems.append("job %d: output area of a job without data may be written" % slot)
        return problems

    # Take the original descriptor and the committed count from a resumed checkpoint
    committed = 0
    job = desc
    if opcode == 3:
        ckpt_addr = struct.unpack_from("<Q", desc, 8)[0]
        header = read_bytes(mem, ckpt_addr, 0x100)
        job = header[:64]
        committed = struct.unpack_from("<Q", header, 0x48)[0]
        tiles_done = struct.unpack_from("<I", header, 0x6C)[0]
    job_opcode, entry_size = job[0], job[1]
    out_addr = struct.unpack_from("<Q", job, 0x10)[0]
    entry_bytes = ENTRY_BYTES[entry_size]
    data, order, groups, within = (runform_input if job_opcode == 2 else merge_input)(mem, job)
    total = len(order)
    stream = data[order].tobytes()
    crcs = crc64_rows(data)

    # Check the checkpoint against the NumPy order and CRC
    if opcode == 3:
        counts = np.bincount(groups[order[:committed]], minlength=4096)
        stored = np.frombuffer(read_bytes(mem, ckpt_addr + 0x100, 8 * 4096), dtype="<u4")
        arrived = stored[4096:].astype(np.int64)
        covered = within < arrived[groups]
        sums = struct.unpack_from("<QQQ", header, 0x50)
        found = (int(crcs[order[:committed]].sum(dtype=np.uint64)), int(covered.sum()),
                 int(crcs[covered].sum(dtype=np.uint64)))
        if job_opcode == 2 and committed != tiles_done * TILE_ENTRIES:
            problems.append("job %d: checkpoint does not stop at a tile boundary" % slot)
        if not (counts[:4096] == stored[:4096]).all():
            problems.append("job %d: committed counts are not a prefix of the NumPy order" % slot)
        if (counts[:4096] > arrived).any() or sums != found:
            problems.append("job %d: checkpoint totals differ from NumPy" % slot)
        if read_bytes(mem, out_addr, committed * entry_bytes) != stream[: committed * entry_bytes]:
            problems.append("job %d: committed output in mem.hex differs from NumPy" % slot)
    if status != 0 and opcode != 1 and not problems:
        problems.append("job %d: fails with unit %d code 0x%02x on input that NumPy finds "
                        "consistent" % (slot, unit, code))

    # Compare the bytes that this job writes
    start = committed * entry_bytes
    expected, match, write = expected_bytes(expect, out_addr + start, len(stream) - start + 64)
    if expected[: len(stream) - start] != stream[start:]:
        first = next(i for i in range(len(stream) - start) if expected[i] != stream[start + i])
        problems.append("job %d: output differs from the NumPy order at entry %d"
                        % (slot, committed + first // entry_bytes))
    if write[len(stream) - start :].any():
        problems.append("job %d: bytes past the output may be written" % slot)
    if not write[: len(stream) - start].all():
        problems.append("job %d: output bytes missing from the write mask" % slot)
    if status == 0 and not match[: len(stream) - start].all():
        problems.append("job %d: output of a good job not fully compared" % slot)

    # Check the formed run table
    if job_opcode == 2:
        table_addr = struct.unpack_from("<Q", job, 0x38)[0]
        table = b"".join(struct.pack("<QII", out_addr + first * entry_bytes,
                                     min(TILE_ENTRIES, total - first), 0)
                         for first in range(0, total, TILE_ENTRIES))
        expected, match, write = expected_bytes(expect, table_addr, len(table) + 16)
        if expected[: len(table)] != table or not match[: len(table)].all():
            problems.append("job %d: formed run table differs from NumPy" % slot)
        if write[len(table) :].any():
            problems.append("job %d: bytes past the run table may be written" % slot)

    # Check counts and sums of a good job
    if status == 0:
        total_sum = int(crcs.sum(dtype=np.uint64)) if total else 0
        out_count, out_sum, in_count, in_sum = struct.unpack_from("<QQQQ", record, 0x10)
        if (out_count, in_count) != (total, total):
            problems.append("job %d: record counts %d/%d, NumPy %d" % (slot, out_count,
                                                                       in_count, total))
        if (out_sum, in_sum) != (total_sum, total_sum):
            problems.append("job %d: record sums differ from the NumPy CRC" % slot)
    return problems


def check_case(case_dir):
    job = load_job(os.path.join(case_dir, "job.txt"))
    mem = load_hex(os.path.join(case_dir, "mem.hex"), 2)
    expect = load_hex(os.path.join(case_dir, "expect.hex"), 4)
    sq_base = int(job["sq_base"][0], 16)
    cq_base = int(job["cq_base"][0], 16)
    problems = []
    jobs = int(job["num_desc"][0])
    for slot in range(jobs):
        problems += check_job(mem, expect, cq_base, slot, sq_base + 64 * slot)
    for addr, (_, match, write) in expect.items():
        if match & ~write:
            problems.append("line %012x: match mask outside the write mask" % addr)
    return jobs, problems


def check_ckpt_case(case_dir):
    """Check the output order and totals that a checkpoint plan compares against."""
    job = load_job(os.path.join(case_dir, "job.txt"))
    mem = load_hex(os.path.join(case_dir, "mem.hex"), 2)
    expect = load_hex(os.path.join(case_dir, "expect.hex"), 4)
    start = int(job["ckpt_start"][0], 16) if "ckpt_start" in job else None
    desc = read_bytes(mem, int(job["sq_base"][0], 16) if start is None else start, 64)
    out_addr = struct.unpack_from("<Q", desc, 0x10)[0]
    entry_bytes = ENTRY_BYTES[desc[1]]
    data, order, runs, within = merge_input(mem, desc)
    crcs = crc64_rows(data)
    problems = []

    # Check a checkpoint that the model left for the first resume
    if start is not None:
        header = read_bytes(mem, start, 0x100)
        committed, out_sum, in_count, in_sum = struct.unpack_from("<QQQQ", header, 0x48)
        stored = np.frombuffer(read_bytes(mem, start + 0x100, 8 * 4096), dtype="<u4")
        arrived = stored[4096:].astype(np.int64)
        covered = within < arrived[runs]
        counts = np.bincount(runs[order[:committed]], minlength=4096)
        if not (counts == stored[:4096]).all() or (counts > arrived).any():
            problems.append("starting checkpoint is not a prefix of the NumPy order")
        if (out_sum, in_count, in_sum) != (int(crcs[order[:committed]].sum(dtype=np.uint64)),
                                           int(covered.sum()),
                                           int(crcs[covered].sum(dtype=np.uint64))):
            problems.append("starting checkpoint totals differ from NumPy")
        if read_bytes(mem, out_addr, committed * entry_bytes) != data[
                order[:committed]].tobytes():
            problems.append("committed output in mem.hex differs from NumPy")

    # Compare order.txt with the NumPy order and CRC
    lengths = {}
    entries = []
    with open(os.path.join(case_dir, "order.txt")) as handle:
        for text in handle:
            parts = text.split()
            if parts[0] == "length":
                lengths[int(parts[1])] = int(parts[2])
            elif parts[0] == "entry":
                entries.append((int(parts[1]), int(parts[2]), int(parts[3], 16)))
    found = list(zip(runs[order].tolist(), within[order].tolist(),
                     [int(crc) for crc in crcs[order]]))
    if entries != found:
        problems.append("order.txt differs from the NumPy order")
    if [lengths.get(run, -1) for run in range(len(lengths))] != np.bincount(
            runs, minlength=len(lengths)).tolist():
        problems.append("order.txt run lengths differ from the run table")

    # Compare the expected output and the uninterrupted totals
    stream = data[order].tobytes()
    expected, match, _ = expected_bytes(expect, out_addr, len(stream))
    if expected[: len(stream)] != stream or not match[: len(stream)].all():
        problems.append("expected output differs from the NumPy order")
    total = int(crcs.sum(dtype=np.uint64)) if len(crcs) else 0
    totals = job["ckpt_totals"]
    if (int(totals[0]), int(totals[1], 16), int(totals[2]), int(totals[3], 16)) != (
            len(order), total, len(order), total):
        problems.append("ckpt_totals differ from the NumPy count and CRC")
    return int(job["ckpt_attempts"][0]), problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="+", help="case directories")
    args = parser.parse_args()

    failed = 0
    for case_dir in args.cases:
        if not os.path.exists(os.path.join(case_dir, "job.txt")):
            continue
        check = check_ckpt_case if os.path.exists(os.path.join(case_dir, "order.txt")) else check_case
        jobs, problems = check(case_dir)
        for problem in problems:
            print("  %s: %s" % (os.path.basename(case_dir), problem))
        print("cross-check: %-22s %2d jobs %s" % (
            os.path.basename(case_dir), jobs, "FAIL" if problems else "ok"))
        failed += bool(problems)
    if failed:
        print("FAIL cross-check: %d case(s) disagree with the NumPy order" % failed)
        sys.exit(1)
    print("cross-check: every case agrees")


if __name__ == "__main__":
    main()
