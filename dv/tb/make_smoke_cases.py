#!/usr/bin/env python3
"""Write the hand-built top-level smoke cases into dv/tests/cases."""

import os
import struct
import sys

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

SQ_BASE = 0x1000
CQ_BASE = 0x2000
EQ_BASE = 0x3000
RUN_TABLE = 0x4000
RUN_BASE = 0x5000
OUT_BASE = 0x10000
CKPT_BASE = 0x20000
ALL_BYTES = (1 << 64) - 1
CYCLES_FIELD = 0xFF << 0x30


def crc64_xz(data):
    crc = 0xFFFFFFFFFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xC96C5795D7870F42 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFFFFFFFFFF


def descriptor(opcode, entry_size, tag, num_runs, cols, src, out, ckpt):
    body = struct.pack("<BBHHBBQQQ", opcode, entry_size, tag, num_runs, len(cols), 0, src, out, ckpt)
    body += struct.pack("<4I", *(cols + [0] * (4 - len(cols))))
    body += struct.pack("<QQ", 0, 0)
    return body


def record(tag, opcode, status, unit, code, out_count, out_sum, in_count, in_sum):
    return struct.pack("<HBBBBBBIIQQQQQQ", tag, opcode, status, unit, code, 0, 0, 0, 0,
                       out_count, out_sum, in_count, in_sum, 0, 0)


def line_hex(data):
    assert len(data) == 64
    return data[::-1].hex()


def write_case(name, memory, expected, job):
    path = os.path.join(CASES, name)
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "mem.hex"), "w") as out:
        for addr in sorted(memory):
            out.write(f"{addr:012x} {line_hex(memory[addr])}\n")
    with open(os.path.join(path, "expect.hex"), "w") as out:
        for addr in sorted(expected):
            data, match, write = expected[addr]
            out.write(f"{addr:012x} {line_hex(data)} {match:016x} {write:016x}\n")
    with open(os.path.join(path, "job.txt"), "w") as out:
        for key, value in job:
            out.write(f"{key} {value}\n")
    print(f"wrote {path}")


def ring_job(num_desc, sq_head, cq_tail, eq_tail, max_cycles):
    return [("sq_base", f"{SQ_BASE:x}"), ("sq_size", 2),
            ("cq_base", f"{CQ_BASE:x}"), ("cq_size", 2),
            ("eq_base", f"{EQ_BASE:x}"), ("eq_size", 2),
            ("timeout", "default"), ("num_desc", num_desc),
            ("expect_sq_head", sq_head), ("expect_cq_tail", cq_tail),
            ("expect_eq_tail", eq_tail), ("max_cycles", max_cycles)]


def desc_bad_case():
    memory = {SQ_BASE: descriptor(7, 0, 0x1234, 1, [0x0E00], RUN_TABLE, OUT_BASE, CKPT_BASE)}
    rec = record(0x1234, 7, 1, 1, 0x01, 0, 0, 0, 0)
    expected = {addr: (data, ALL_BYTES, 0) for addr, data in memory.items()}
    expected[CQ_BASE] = (rec, ALL_BYTES & ~CYCLES_FIELD, ALL_BYTES)
    expected[EQ_BASE] = (rec, ALL_BYTES & ~CYCLES_FIELD, ALL_BYTES)
    job = ring_job(1, 1, 1, 1, 20000)
    job += [("expect_counter", "184 1"), ("expect_counter", "180 0"),
            ("notes", "opcode 7 fails the descriptor with unit 1, code DESC_BAD")]
    write_case("tb_smoke_desc_bad", memory, expected, job)


def merge_one_run(name, extra):
    keys = [1, 2, 3, 5]
    entries = [struct.pack("<QQ", key, 0xA5A5_0000_0000_0000 | (index << 8) | key)
               for index, key in enumerate(keys)]
    run = b"".join(entries)
    total = sum(crc64_xz(entry) for entry in entries) % (1 << 64)
    memory = {
        SQ_BASE: descriptor(1, 0, 0x0042, 1, [0x0E00], RUN_TABLE, OUT_BASE, CKPT_BASE),
        RUN_TABLE: struct.pack("<QII", RUN_BASE, len(keys), 0) + bytes(48),
        RUN_BASE: run,
    }
    rec = record(0x0042, 1, 0, 0, 0, len(keys), total, len(keys), total)
    expected = {addr: (data, ALL_BYTES, 0) for addr, data in memory.items()}
    expected[OUT_BASE] = (run, ALL_BYTES, ALL_BYTES)
    expected[CQ_BASE] = (rec, ALL_BYTES & ~CYCLES_FIELD, ALL_BYTES)
    job = ring_job(1, 1, 1, 0, 30000)
    job += [("expect_counter", "180 1"), ("expect_counter", "184 0"), ("expect_counter", "190 4")]
    job += extra
    write_case(name, memory, expected, job)


def main():
    desc_bad_case()
    merge_one_run("tb_smoke_merge1", [
        ("measure_first_write", 24000),
        ("notes", "one run of four 16-byte entries, unsigned 8-byte key")])
    merge_one_run("tb_smoke_retry", [
        ("rd_slverr", f"{RUN_BASE:x} 2"), ("rd_interleave", 1), ("rd_gap_pct", 30),
        ("ar_ready_pct", 40), ("aw_ready_pct", 40), ("w_ready_pct", 40), ("b_latency", 20),
        ("expect_counter", "110 2"), ("expect_counter", "114 2"),
        ("notes", "the only chunk answers SLVERR twice and succeeds on its last retry")])
    return 0


if __name__ == "__main__":
    sys.exit(main())
