#!/usr/bin/env python3
# Top-level test case generator

import argparse
import os
import random
import struct
import sys
import time

from gen_keynorm import place, special_values, type_widths
from image import Memory
from keynorm import BINARY32, BINARY64, BYTES, SIGNED, UNSIGNED, Column, normalize
from model import (COUNTERS, DEFAULT_TIMEOUT, ENTRY_BYTES, MERGE, RESUME, RUN_FORMATION,
                   TILE_ENTRIES, Descriptor, Fault, Options, Rings, arrived_choices,
                   committed_counts, merge_checkpoint, merge_job, run_case, runform_checkpoint,
                   runform_job, stop_points)

SQ_BASE = 0x0000_0001_0000
CQ_BASE = 0x0000_0002_0000
EQ_BASE = 0x0000_0003_0000
TABLE_BASE = 0x0000_0100_0000
TABLE_STRIDE = 0x1_0000
DATA_BASE = 0x0001_0000_0000
DATA_STRIDE = 0x0100_0000
OUT_BASE = 0x0002_0000_0000
OUT_STRIDE = 0x0100_0000
CKPT_BASE = 0x0003_0000_0000
CKPT_STRIDE = 0x0010_0000

GENERATOR = "python3 dv/model/gen_cases.py"


class Case:
    # A subclass may name its own generator. Otherwise the module's GENERATOR, which the
    # other generators set, is read when the case is written.
    generator = None

    def __init__(self, name, seed, ring_sizes=(4, 4, 4)):
        self.name = name
        self.rng = random.Random(seed)
        self.memory = Memory()
        self.rings = Rings(SQ_BASE, ring_sizes[0], CQ_BASE, ring_sizes[1], EQ_BASE,
                           ring_sizes[2])
        self.slots = 0
        self.faults = []
        self.settings = {}
        self.timeout = None
        self.notes = []
        self.checks = []
        self.jobs = []

    def region(self, base, stride):
        return base + len(self.jobs) * stride

    def add_descriptor(self, desc):
        self.memory.write(self.rings.sq_base + self.slots * 64, desc.pack())
        self.slots += 1

    def place_runs(self, runs, entry_size, empty_at_zero=False):
        """Write runs into this job's data region and return run-table entries."""
        entry_bytes = ENTRY_BYTES[entry_size]
        chunk_bytes = 4 * entry_bytes
        addr = self.region(DATA_BASE, DATA_STRIDE)
        table = []
        for run in runs:
            table.append((0 if empty_at_zero and not run else addr, len(run), 0))
            for index, entry in enumerate(run):
                self.memory.write(addr + index * entry_bytes, entry)

            # Fill the slots past the end of the last chunk with junk
            used = len(run) * entry_bytes
            padded = -(-used // chunk_bytes) * chunk_bytes
            if padded > used:
                self.memory.write(addr + used, self.rng.randbytes(padded - used))
            addr += padded
        return table

    def write_table(self, table):
        addr = self.region(TABLE_BASE, TABLE_STRIDE)
        for run, (base, length, reserved) in enumerate(table):
            self.memory.write(addr + 16 * run, struct.pack("<QII", base, length, reserved))
        return addr

    def add_merge(self, runs, entry_size, cols, table=None, adjust=None, **overrides):
        """Place a merge job and its descriptor. Returns the descriptor and its run table."""
        if table is None:
            table = self.place_runs(runs, entry_size)
        desc = Descriptor(
            opcode=MERGE,
            entry_size=entry_size,
            tag=overrides.pop("tag", 0x100 + len(self.jobs)),
            num_runs=len(table),
            num_cols=len(cols),
            src_addr=self.write_table(table),
            out_addr=self.region(OUT_BASE, OUT_STRIDE),
            ckpt_addr=self.region(CKPT_BASE, CKPT_STRIDE),
            cols=tuple([col.pack() for col in cols] + [0] * (4 - len(cols))),
        )
        for name, value in overrides.items():
            setattr(desc, name, value)
        if adjust:
            adjust(desc)
        self.add_descriptor(desc)
        self.jobs.append((desc, table))
        return desc, table

    def add_runform(self, entries, entry_size, cols, submit=True):
        """Place a run-formation job over unsorted entries. Returns the descriptor."""
        data_addr = self.region(DATA_BASE, DATA_STRIDE)
        self.memory.write(data_addr, b"".join(entries))
        desc = Descriptor(
            opcode=RUN_FORMATION,
            entry_size=entry_size,
            tag=0x200 + len(self.jobs),
            num_runs=0,
            num_cols=len(cols),
            src_addr=data_addr,
            out_addr=self.region(OUT_BASE, OUT_STRIDE),
            ckpt_addr=self.region(CKPT_BASE, CKPT_STRIDE),
            cols=tuple([col.pack() for col in cols] + [0] * (4 - len(cols))),
            num_entries=len(entries),
            table_out_addr=self.region(TABLE_BASE, TABLE_STRIDE),
        )
        if submit:
            self.add_descriptor(desc)
        self.jobs.append((desc, None))
        return desc

    def add_resume(self, original, result, image, out_count, ckpt_addr=None):
        """Leave memory as an aborted job left it and submit a resume of its checkpoint."""
        entry_bytes = ENTRY_BYTES[original.entry_size]
        ckpt_addr = original.ckpt_addr if ckpt_addr is None else ckpt_addr
        self.memory.write(ckpt_addr, image)
        self.memory.write(original.out_addr, result.stream[: out_count * entry_bytes])
        desc = Descriptor(opcode=RESUME, tag=0x300 + self.slots, num_runs=0, num_cols=0,
                          src_addr=ckpt_addr, ckpt_addr=ckpt_addr + CKPT_STRIDE // 2)
        self.add_descriptor(desc)
        return desc

    def write(self, out_dir, options, future=False):
        results, expect, counters, tails = run_case(self.memory, self.rings, self.slots,
                                                     self.faults, options)
        os.makedirs(out_dir, exist_ok=True)
        self.memory.dump(os.path.join(out_dir, "mem.hex"))
        expect.dump(os.path.join(out_dir, "expect.hex"))

        command = (self.generator or GENERATOR) + (" --future" if future else "")
        lines = ["# generated by: %s --only %s" % (command, self.name)]
        lines += ["sq_base %012x" % self.rings.sq_base, "sq_size %d" % self.rings.sq_size,
                  "cq_base %012x" % self.rings.cq_base, "cq_size %d" % self.rings.cq_size,
                  "eq_base %012x" % self.rings.eq_base, "eq_size %d" % self.rings.eq_size,
                  "timeout %s" % ("default" if self.timeout is None else self.timeout),
                  "num_desc %d" % self.slots, "expect_sq_head %d" % tails[0],
                  "expect_cq_tail %d" % tails[1], "expect_eq_tail %d" % tails[2],
                  "max_cycles %d" % self.max_cycles(results)]
        lines += ["%s %s" % item for item in self.settings.items()]
        lines += [fault.line() for fault in self.faults]
        lines += ["expect_counter %03x %d" % (COUNTERS[name], value)
                  for name, value in counters.items()]
        lines += self.checks
        lines += ["notes " + note for note in self.notes]
        for slot, result in enumerate(results):
            for note in result.notes:
                lines.append("notes job %d: %s" % (slot, note))
        with open(os.path.join(out_dir, "job.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return results

    def max_cycles(self, results):
        cycles = 50_000
        timeout = DEFAULT_TIMEOUT if self.timeout is None else self.timeout
        for result in results:
            desc = result.descriptor
            cycles += 10_000 + 4 * len(result.order)
            if desc.opcode == MERGE and 1 <= desc.num_runs <= 4096:
                cycles += 20 * desc.num_runs

            # A failed job waits for its output, checkpoint and record B responses in turn
            cycles += 8 * self.settings.get("b_latency", 0)
        if any(fault.kind in ("rd_noresp", "wr_nob") for fault in self.faults):
            cycles += 2 * timeout
        return cycles


# Entry and key helpers

def sort_run(entries, cols):
    return sorted(entries, key=lambda entry: normalize(entry, cols))


def value_pool(rng, col, size):
    pool = [rng.choice(special_values(col.type, col.width)) for _ in range(size // 2)]
    pool += [rng.getrandbits(8 * col.width) for _ in range(size - len(pool))]
    return pool


def make_run(rng, length, entry_size, cols, pools=None, null_rate=0.0):
    run = []
    for _ in range(length):
        entry = bytearray(rng.randbytes(ENTRY_BYTES[entry_size]))
        for index, col in enumerate(cols):
            value = rng.choice(pools[index]) if pools else rng.getrandbits(8 * col.width)
            place(entry, col, value, col.null_en and rng.random() < null_rate)
        run.append(bytes(entry))
    return sort_run(run, cols)


def tagged_run(rng, run_index, length, entry_size, key_value, key_width=8):
    """Entries with one constant key and (run, index) in the payload to show stability."""
    run = []
    for index in range(length):
        entry = bytearray(rng.randbytes(ENTRY_BYTES[entry_size]))
        entry[0:key_width] = key_value.to_bytes(key_width, "little")
        entry[key_width : key_width + 4] = struct.pack("<HH", run_index, index)
        run.append(bytes(entry))
    return run


def u64_key():
    return [Column(0, UNSIGNED, 8)]


def random_runs(rng, lengths, entry_size, cols, pools=None, null_rate=0.0):
    return [make_run(rng, length, entry_size, cols, pools, null_rate) for length in lengths]


# Case definitions

def case_merge_1run(name):
    case = Case(name, 101)
    cols = [Column(8, UNSIGNED, 8), Column(0, SIGNED, 2, desc=1)]
    pools = [value_pool(case.rng, cols[0], 12), value_pool(case.rng, cols[1], 6)]
    case.add_merge(random_runs(case.rng, [37], 1, cols, pools), 1, cols)
    case.notes.append("one run of 37 entries of 32 bytes passes through unchanged")
    return case


def case_merge_2runs(name):
    case = Case(name, 102)
    cols = [Column(16, UNSIGNED, 2)]
    pools = [list(range(40))]
    case.add_merge(random_runs(case.rng, [50, 33], 2, cols, pools), 2, cols)
    case.settings.update(rd_interleave=1, b_latency=120)
    case.notes.append("two runs of 64-byte entries with many equal keys across the runs")
    return case


def case_merge_7runs(name):
    case = Case(name, 103)
    cols = [Column(4, SIGNED, 4, desc=1), Column(1, UNSIGNED, 1)]
    pools = [value_pool(case.rng, cols[0], 10), list(range(0, 256, 17))]
    lengths = [60, 0, 1, 17, 4, 33, 5]
    case.add_merge(random_runs(case.rng, lengths, 0, cols, pools), 0, cols)
    case.settings.update(rd_gap_pct=20, rd_interleave=1, ar_ready_pct=70, w_ready_pct=60)
    case.notes.append("seven runs of 16-byte entries, descending signed key, read gaps")
    return case


def case_merge_4096runs(name):
    case = Case(name, 104)
    cols = [Column(0, UNSIGNED, 4)]
    pools = [list(range(1000))]
    lengths = [case.rng.choice([0, 0, 1, 1, 2, 3, 5]) for _ in range(4096)]
    lengths[0], lengths[1], lengths[4095] = 0, 1, 7
    case.add_merge(random_runs(case.rng, lengths, 0, cols, pools), 0, cols)
    case.settings.update(rd_interleave=1)
    case.notes.append("4096 short runs of 16-byte entries, including empty and one-entry runs")
    return case


def case_runs_len0_len1(name):
    case = Case(name, 105)
    cols = [Column(24, BYTES, 8)]
    lengths = [case.rng.randrange(2) for _ in range(64)]
    case.add_merge(random_runs(case.rng, lengths, 1, cols), 1, cols)
    case.add_merge([[] for _ in range(16)], 1, cols)
    case.add_merge(random_runs(case.rng, [1], 1, cols), 1, cols)
    case.notes.append("runs of zero and one entry, a job whose runs are all empty, one run of one")
    return case


def case_all_equal_4096(name):
    case = Case(name, 106)
    lengths = [case.rng.choice([1, 1, 1, 2]) for _ in range(4096)]
    runs = [tagged_run(case.rng, run, length, 0, 0x0123_4567_89AB_CDEF)
            for run, length in enumerate(lengths)]
    case.add_merge(runs, 0, u64_key())
    case.notes.append("every key is equal, so the output is every run in run order")
    return case


def type_layouts(rng, entry_size):
    """Spread every type, order and null mode over a few column layouts."""
    entry_bytes = ENTRY_BYTES[entry_size]
    combos = [(t, d, n) for t in (UNSIGNED, SIGNED, BINARY32, BINARY64, BYTES)
              for d in (0, 1) for n in ((0, 0), (1, 0), (1, 1))]
    rng.shuffle(combos)
    layouts = []
    while combos:
        cols = []
        offset = 0
        budget = min(12, entry_bytes - 4)
        while combos and len(cols) < 3:
            col_type, desc, null_mode = combos[0]
            width = rng.choice([w for w in type_widths(col_type) if w <= budget] or [0])
            if not width:
                break
            combos.pop(0)
            null_en = null_mode[0]
            cols.append(Column(offset, col_type, width, desc=desc, null_en=null_en,
                               nulls_last=null_mode[1] if null_en else 0,
                               null_offset=entry_bytes - 1 - len(cols) if null_en else 0,
                               null_bit=rng.randrange(8) if null_en else 0))
            offset += width
            budget -= width
        layouts.append(cols)
    return layouts


def case_types(name, entry_size, seed):
    case = Case(name, seed, ring_sizes=(5, 5, 4))
    entry_bytes = ENTRY_BYTES[entry_size]

    # Check a descending and an ascending binary64 column with NaN and both zeros
    for desc in (1, 0):
        cols = [Column(0, BINARY64, 8, desc=desc)]
        pools = [[struct.unpack("<Q", struct.pack("<d", value))[0]
                  for value in (2.5, -1.0, 0.0, -0.0, float("inf"), -float("inf"))]
                 + [0x7FF8_0000_0000_0000, 0xFFF8_0000_0000_0000, 0x7FF0_0000_0000_0001]]
        case.add_merge(random_runs(case.rng, [12, 9, 15], entry_size, cols, pools),
                       entry_size, cols)
    cols = [Column(entry_bytes - 4, BINARY32, 4, desc=1, null_en=1, null_offset=6),
            Column(0, BINARY32, 4)]
    pools = [[0x0000_0000, 0x8000_0000, 0x7FC0_0000, 0xFF80_0001, 0x3F80_0000, 0xBF80_0000]] * 2
    case.add_merge(random_runs(case.rng, [20, 20, 20, 3], entry_size, cols, pools, 0.2),
                   entry_size, cols)

    # Cover every type, order and null mode
    for cols in type_layouts(case.rng, entry_size):
        pools = [value_pool(case.rng, col, 6) for col in cols]
        lengths = [case.rng.randint(0, 30) for _ in range(6)]
        case.add_merge(random_runs(case.rng, lengths, entry_size, cols, pools, 0.25),
                       entry_size, cols)
    case.settings.update(rd_latency=200, rd_interleave=1, rd_gap_pct=10, aw_ready_pct=80)
    case.notes.append("every key column type, order and null mode with NaN, -0.0 and +0.0 "
                      "in ascending and descending float columns")
    return case


def case_two_jobs(name):
    case = Case(name, 107)
    cols = [Column(32, UNSIGNED, 8)]
    case.add_merge(random_runs(case.rng, [case.rng.randint(0, 40) for _ in range(16)], 2, cols),
                   2, cols)
    cols = [Column(0, BYTES, 3), Column(3, UNSIGNED, 1, desc=1)]
    pools = [[case.rng.getrandbits(24) for _ in range(30)], list(range(8))]
    case.add_merge(random_runs(case.rng, [case.rng.randint(0, 6) for _ in range(300)], 1, cols,
                               pools), 1, cols)
    # The port reset targets run this case too, and both runs stay on write ID 0
    case.checks.append("check_write_ids 0")
    case.notes.append("two merge jobs back to back")
    return case


def bad_descriptor_kinds():
    good = Column(0, UNSIGNED, 8).pack()

    def fields(**values):
        return lambda desc: desc.__dict__.update(values)

    def column(col):
        return fields(cols=(col.pack(), 0, 0, 0))

    def shift(name, delta):
        return lambda desc: setattr(desc, name, getattr(desc, name) + delta)

    return [
        ("opcode 0", fields(opcode=0)),
        ("opcode 7", fields(opcode=7)),
        ("entry size 3", fields(entry_size=3)),
        ("no runs", fields(num_runs=0)),
        ("4097 runs", fields(num_runs=4097)),
        ("no columns", fields(num_cols=0, cols=(0, 0, 0, 0))),
        ("five columns", fields(num_cols=5, cols=(good,) * 4)),
        ("flags set", fields(flags=0x01)),
        ("column reserved bits set", column(Column(0, UNSIGNED, 8, reserved=1))),
        ("unsigned of three bytes", column(Column(0, UNSIGNED, 3))),
        ("binary32 of eight bytes", column(Column(0, BINARY32, 8))),
        ("binary64 of four bytes", column(Column(0, BINARY64, 4))),
        ("column type 5", column(Column(0, 5, 4))),
        ("column type 7", column(Column(0, 7, 8))),
        ("column past the entry", column(Column(12, UNSIGNED, 8))),
        ("null byte past the entry", column(Column(0, UNSIGNED, 8, null_en=1, null_offset=16))),
        ("key of 17 bytes", fields(entry_size=1, num_cols=3, cols=(
            good, Column(8, SIGNED, 8).pack(), Column(16, BYTES, 1).pack(), 0))),
        ("src_addr not 256-byte aligned", shift("src_addr", 16)),
        ("out_addr not 256-byte aligned", shift("out_addr", 64)),
        ("ckpt_addr not 256-byte aligned", shift("ckpt_addr", 128)),
        ("out_addr bit 48 set", shift("out_addr", 1 << 48)),
        ("column beyond num_cols set", fields(cols=(good, good, 0, 0))),
        ("nulls_last without null_en", column(Column(0, UNSIGNED, 8, nulls_last=1))),
        ("null_bit without null_en", column(Column(0, UNSIGNED, 8, null_bit=3))),
        ("num_entries set on a merge", fields(num_entries=16)),
        ("table_out_addr set on a merge", fields(table_out_addr=0x1000)),
    ]


def case_bad_desc(name):
    case = Case(name, 108, ring_sizes=(5, 5, 5))
    cols = u64_key()
    table = case.place_runs(random_runs(case.rng, [5, 8, 3], 0, cols), 0)
    for index, (label, change) in enumerate(bad_descriptor_kinds()):
        case.add_merge(None, 0, cols, table=table, tag=0xB00 + index, adjust=change)
    case.add_merge(None, 0, cols, table=table, tag=0x600D)
    case.notes.append("one bad descriptor of every kind, then a good merge of the same runs")
    return case


def case_bad_run_entry(name):
    case = Case(name, 109, ring_sizes=(4, 4, 4))
    cols = [Column(4, UNSIGNED, 4)]
    kinds = [
        ("base not aligned to four entries", 5, lambda e: (e[0] + 64, e[1], e[2])),
        ("base bit 48 set", 0, lambda e: (e[0] | 1 << 48, e[1], e[2])),
        ("length of 2**30", 31, lambda e: (e[0], 1 << 30, e[2])),
        ("reserved word set", 2, lambda e: (e[0], e[1], 0x8000_0000)),
    ]
    for label, bad, change in kinds:
        runs = random_runs(case.rng, [case.rng.randint(1, 9) for _ in range(32)], 1, cols)
        table = case.place_runs(runs, 1)
        table[bad] = change(table[bad])
        case.add_merge(None, 1, cols, table=table)
    runs = random_runs(case.rng, [4, 4, 4], 1, cols)
    case.add_merge(runs, 1, cols)
    case.notes.append("four jobs with one bad run-table entry each, then a good merge")
    return case


def case_unsorted_run(name):
    case = Case(name, 110)
    cols = [Column(0, SIGNED, 8)]
    runs = random_runs(case.rng, [30, 25, 40, 18, 33, 29, 21, 26], 2, cols)

    # Move one entry of run 5 below its predecessor
    run = runs[5]
    index = 13
    low = bytearray(run[index])
    value = int.from_bytes(run[index - 1][:8], "little", signed=True)
    while normalize(bytes(low), cols) >= normalize(run[index - 1], cols):
        value -= 1
        low[0:8] = value.to_bytes(8, "little", signed=True)
    run[index] = bytes(low)
    case.notes.append("entry 13 of run 5 is below entry 12")
    case.add_merge(runs, 2, cols)
    return case


def sparse_4096_runs(case, long_run):
    cols = [Column(8, UNSIGNED, 8)]
    lengths = [0] * 4096
    for run in range(0, 4095, 64):
        lengths[run] = case.rng.randint(1, 6)
    lengths[4095] = long_run
    runs = random_runs(case.rng, lengths, 2, cols)
    desc, table = case.add_merge(runs, 2, cols, table=case.place_runs(runs, 2, empty_at_zero=True))
    base, length, _ = table[4095]
    return base + (length - 1) // 4 * 4 * 64


def case_slverr_last(name, attempts):
    case = Case(name, 111)
    last = sparse_4096_runs(case, 10)
    case.faults.append(Fault("rd_slverr", last, attempts))
    case.notes.append("SLVERR on the last beat of the last burst of run 4095 for %d attempt%s"
                      % (attempts, "s" if attempts > 1 else ""))
    return case


def case_decerr_run(name):
    case = Case(name, 112)
    cols = [Column(0, UNSIGNED, 4), Column(4, UNSIGNED, 4)]
    desc, table = case.add_merge(
        random_runs(case.rng, [case.rng.randint(10, 30) for _ in range(32)], 1, cols), 1, cols)
    case.faults.append(Fault("rd_decerr", table[17][0] + 2 * 128))
    case.notes.append("DECERR on chunk 2 of run 17")
    return case


def case_ctrl_read_faults(name):
    case = Case(name, 120)
    cols = [Column(16, SIGNED, 2)]
    for job in range(2):
        lengths = [case.rng.randint(0, 8) for _ in range(40)]
        desc, _ = case.add_merge(random_runs(case.rng, lengths, 1, cols), 1, cols)
        if job == 0:
            case.faults.append(Fault("rd_slverr", desc.src_addr, 2))
        else:
            case.faults.append(Fault("rd_decerr", desc.src_addr + 256))
    case.notes.append("SLVERR twice on the first run-table burst of job 0, DECERR on the "
                      "second run-table burst of job 1, which names run 0 and offset 0")
    return case


def case_rd_noresp(name):
    case = Case(name, 113)
    cols = u64_key()
    desc, table = case.add_merge(
        random_runs(case.rng, [case.rng.randint(5, 20) for _ in range(32)], 2, cols), 2, cols)
    case.faults.append(Fault("rd_noresp", table[9][0] + 256))
    case.add_merge(random_runs(case.rng, [10, 20, 30], 2, cols), 2, cols)
    case.timeout = 20_000
    case.notes.append("chunk 1 of run 9 never answers, the job times out and the next job "
                      "must still be correct")
    return case


def case_wr_bresp_err(name):
    case = Case(name, 114)
    cols = [Column(2, UNSIGNED, 2)]
    for job in range(3):
        desc, _ = case.add_merge(random_runs(case.rng, [20, 25, 15, 30], 0, cols), 0, cols)
        if job == 0:
            case.faults.append(Fault("wr_bresp", desc.out_addr + 3 * 256, 2))
        if job == 1:
            case.faults.append(Fault("wr_bresp", desc.out_addr + 5 * 256, 3))
    # Slow every B so that each input chunk lands before the failing response stops the job,
    # and the record's input totals do not depend on the read order
    case.settings.update(b_latency=4000)

    # A B error ends the job but retires no write ID
    case.checks.append("check_write_ids 0")
    case.notes.append("SLVERR on output burst 3 of job 0, DECERR on the last output burst of "
                      "job 1, job 2 good, every job on write ID 0")
    return case


def case_wr_nob(name):
    case = Case(name, 115)
    cols = [Column(0, UNSIGNED, 8)]
    desc, _ = case.add_merge(random_runs(case.rng, [40, 40, 40], 2, cols), 2, cols)
    case.faults.append(Fault("wr_nob", desc.out_addr + (120 * 64 // 256 - 1) * 256))
    case.timeout = 20_000
    case.checks.append("check_write_ids 1")
    case.notes.append("the last output burst never gets its B response, so the drain writes "
                      "on write ID 1")
    return case


def case_unsupported(name, opcode):
    case = Case(name, 116 + opcode)
    cols = u64_key()
    runs = random_runs(case.rng, [8, 8], 0, cols)
    runform = opcode == RUN_FORMATION
    desc = Descriptor(
        opcode=opcode,
        entry_size=0,
        tag=0x0A00 + opcode,
        num_runs=0,
        num_cols=1 if runform else 0,
        src_addr=case.region(DATA_BASE, DATA_STRIDE) + 0x80_0000,
        out_addr=case.region(OUT_BASE, OUT_STRIDE) + 0x80_0000 if runform else 0,
        ckpt_addr=case.region(CKPT_BASE, CKPT_STRIDE) + 0x8_0000,
        cols=(cols[0].pack() if runform else 0, 0, 0, 0),
        num_entries=16 if runform else 0,
        table_out_addr=case.region(OUT_BASE, OUT_STRIDE) + 0x90_0000 if runform else 0,
    )
    case.add_descriptor(desc)
    case.add_merge(runs, 0, cols)
    if opcode == RUN_FORMATION:
        case.notes.append("a run-formation descriptor completes as UNSUPPORTED, then a merge runs")
    else:
        case.notes.append("a resume of an empty checkpoint area fails with CKPT_BAD, "
                          "then a merge runs")
    return case


def case_eq_full(name):
    case = Case(name, 119, ring_sizes=(4, 4, 1))
    cols = u64_key()
    runs = random_runs(case.rng, [6, 7], 0, cols)
    table = case.place_runs(runs, 0)
    case.add_merge(None, 0, cols, table=table, flags=0x80)
    case.add_merge(None, 0, cols, table=table, num_cols=0)
    case.add_merge(None, 0, cols, table=table)
    case.notes.append("an error ring of two slots holds one record, so the second error record "
                      "is dropped while its completion record is still written")
    return case


def case_perf(name, entry_size, seed):
    case = Case(name, seed)
    cols = [Column(0, UNSIGNED, 8)]
    # Keep at least 200,000 entries inside the middle 80% of the output
    lengths = [62] * 4096
    case.add_merge(random_runs(case.rng, lengths, entry_size, cols), entry_size, cols)
    case.settings.update(rd_latency=500)
    case.checks.append("measure_rate 0.99")
    case.checks.append("measure_first_write 24000")
    case.notes.append("4096 runs of 62 random 8-byte keys, 253952 output entries")
    return case


SMALL = {
    "merge_1run": case_merge_1run,
    "merge_2runs": case_merge_2runs,
    "merge_7runs": case_merge_7runs,
    "merge_4096runs": case_merge_4096runs,
    "runs_len0_len1": case_runs_len0_len1,
    "all_equal_4096": case_all_equal_4096,
    "types_16b": lambda name: case_types(name, 0, 201),
    "types_32b": lambda name: case_types(name, 1, 202),
    "types_64b": lambda name: case_types(name, 2, 203),
    "two_jobs": case_two_jobs,
    "bad_desc": case_bad_desc,
    "bad_run_entry": case_bad_run_entry,
    "unsorted_run": case_unsorted_run,
    "slverr_last_4095_x1": lambda name: case_slverr_last(name, 1),
    "slverr_last_4095_x2": lambda name: case_slverr_last(name, 2),
    "slverr_last_4095_x3": lambda name: case_slverr_last(name, 3),
    "decerr_run": case_decerr_run,
    "ctrl_read_faults": case_ctrl_read_faults,
    "rd_noresp": case_rd_noresp,
    "wr_bresp_err": case_wr_bresp_err,
    "wr_nob": case_wr_nob,
    "unsupported_resume": lambda name: case_unsupported(name, RESUME),
    "eq_full": case_eq_full,
}

LARGE = {
    "perf_4096x64b": lambda name: case_perf(name, 2, 301),
    "perf_4096x16b": lambda name: case_perf(name, 0, 302),
}


# Run-formation and resume cases for the units still to come

FULL = Options(unsupported_runform=False, unsupported_resume=False)


def unsorted_entries(rng, count, entry_size, cols, pools=None, null_rate=0.0):
    entries = []
    for _ in range(count):
        entry = bytearray(rng.randbytes(ENTRY_BYTES[entry_size]))
        for index, col in enumerate(cols):
            value = rng.choice(pools[index]) if pools else rng.getrandbits(8 * col.width)
            place(entry, col, value, col.null_en and rng.random() < null_rate)
        entries.append(bytes(entry))
    return entries


def case_runform(name, tiles, entry_size, seed):
    case = Case(name, seed)
    cols = [Column(4, SIGNED, 4, desc=1), Column(0, UNSIGNED, 2)]
    pools = [value_pool(case.rng, cols[0], 40), list(range(300))]
    count = int(tiles * TILE_ENTRIES)
    case.add_runform(unsorted_entries(case.rng, count, entry_size, cols, pools), entry_size, cols)
    case.notes.append("run formation of %d entries, %s" % (
        count, "exactly one tile" if tiles == 1 else "%d tiles" % -(-count // TILE_ENTRIES)))
    return case


def case_runform_32(name):
    case = Case(name, 402)
    cols = u64_key()
    entries = unsorted_entries(case.rng, 32 * TILE_ENTRIES, 0, cols)
    case.add_runform(entries, 0, cols)
    case.settings.update(rd_latency=500)
    case.checks.append("measure_rate 0.85")
    case.notes.append("run formation of 32 full tiles of random 8-byte keys")
    return case


def case_runform_short_last(name):
    case = Case(name, 403)
    cols = [Column(0, BINARY64, 8, desc=1), Column(8, UNSIGNED, 1, null_en=1, nulls_last=1,
                                                    null_offset=31, null_bit=5)]
    pools = [[struct.unpack("<Q", struct.pack("<d", value))[0]
              for value in (2.5, -1.0, 0.0, -0.0, float("inf"))] + [0x7FF8_0000_0000_0001],
             list(range(16))]
    case.add_runform(unsorted_entries(case.rng, 2 * TILE_ENTRIES + 777, 1, cols, pools, 0.1),
                     1, cols)
    case.add_runform(unsorted_entries(case.rng, 5, 1, cols, pools, 0.1), 1, cols)
    case.notes.append("run formation of two full tiles and a tile of 777 entries, then a job "
                      "whose only tile holds 5 entries")
    return case


def aborted_merge(case, lengths, entry_size, cols, pick_stop, pick_arrived, runs=None):
    """Place a merge that is not submitted, and resume it from a checkpoint at pick_stop."""
    if runs is None:
        runs = random_runs(case.rng, lengths, entry_size, cols)
    table = case.place_runs(runs, entry_size)
    desc = Descriptor(opcode=MERGE, entry_size=entry_size, tag=0x100, num_runs=len(table),
                      num_cols=len(cols), src_addr=case.write_table(table),
                      out_addr=case.region(OUT_BASE, OUT_STRIDE),
                      ckpt_addr=case.region(CKPT_BASE, CKPT_STRIDE),
                      cols=tuple([col.pack() for col in cols] + [0] * (4 - len(cols))))
    case.jobs.append((desc, table))
    result = merge_job(case.memory, desc, [], FULL)
    out_count = pick_stop(list(stop_points(result)))
    committed = committed_counts(result, out_count)
    arrived = [pick_arrived(arrived_choices(length, done))
               for (_, length, _), done in zip(table, committed)]
    ckpt = merge_checkpoint(result, out_count, arrived)
    return desc, result, ckpt


def case_resume(name, seed, pick_stop, pick_arrived, what):
    case = Case(name, seed)
    cols = [Column(0, UNSIGNED, 4), Column(4, BYTES, 3, desc=1)]
    lengths = [case.rng.randint(0, 60) for _ in range(64)]
    desc, result, ckpt = aborted_merge(case, lengths, 1, cols, pick_stop,
                                       lambda choices: pick_arrived(case.rng, choices))
    case.add_resume(desc, result, ckpt.pack(), ckpt.out_count)
    case.notes.append("resume of a merge of 64 runs aborted %s, %d of %d entries committed "
                      "and %d counted on input" % (what, ckpt.out_count, len(result.merged),
                                                    ckpt.in_count))
    return case


def case_resume_ckpt_bad(name):
    case = Case(name, 407)
    cols = [Column(8, SIGNED, 8)]
    lengths = [case.rng.randint(0, 40) for _ in range(20)]
    desc, result, ckpt = aborted_merge(case, lengths, 2, cols, lambda stops: stops[3],
                                       lambda choices: choices[-1])
    nonempty = next(run for run, count in enumerate(ckpt.committed) if count)
    changes = [
        ("committed counts that do not sum to out_count",
         lambda bad: setattr(bad, "out_count", bad.out_count + 4)),
        ("committed above arrived", lambda bad: bad.arrived.__setitem__(
            nonempty, bad.committed[nonempty] - 1)),
        ("arrived above the run length", lambda bad: bad.arrived.__setitem__(
            len(lengths) - 1, lengths[-1] + 4)),
    ]
    for index, (label, change) in enumerate(changes):
        bad = merge_checkpoint(result, ckpt.out_count, ckpt.arrived)
        change(bad)
        case.add_resume(desc, result, bad.pack(), ckpt.out_count,
                        desc.ckpt_addr + (index + 1) * CKPT_STRIDE // 8)
        case.notes.append("job %d: %s, so CKPT_BAD" % (index, label))
    case.add_resume(desc, result, ckpt.pack(), ckpt.out_count)
    case.notes.append("job 3 resumes from the good checkpoint")
    return case


def case_runform_preempt(name):
    case = Case(name, 408)
    cols = [Column(16, UNSIGNED, 8), Column(0, BINARY32, 4)]
    entries = unsorted_entries(case.rng, 32 * TILE_ENTRIES, 1, cols)
    desc = case.add_runform(entries, 1, cols, submit=False)
    result = runform_job(case.memory, desc, FULL)
    out_count = 5 * TILE_ENTRIES + 3000
    ckpt = runform_checkpoint(result, out_count)
    case.add_resume(desc, result, ckpt.pack(), out_count)
    case.notes.append("a 32-tile run formation preempted after five tiles and 3000 entries of "
                      "the sixth resumes from the tile-5 boundary")
    return case


FUTURE = {
    "runform_1tile": lambda name: case_runform(name, 1, 2, 401),
    "runform_32tiles": case_runform_32,
    "runform_short_last": case_runform_short_last,
    "resume_fill": lambda name: case_resume(
        name, 404, lambda stops: stops[0], lambda rng, choices: rng.choice(choices),
        "during the initial fill"),
    "resume_mid": lambda name: case_resume(
        name, 405, lambda stops: stops[len(stops) // 2], lambda rng, choices: rng.choice(choices),
        "mid-job"),
    "resume_final": lambda name: case_resume(
        name, 406, lambda stops: stops[-1], lambda rng, choices: choices[-1],
        "at the final output burst"),
    "resume_ckpt_bad": case_resume_ckpt_bad,
    "runform_preempt_resume": case_runform_preempt,
}


def name_generator(out_dir, generator):
    """Name the generator and the case in the first line of the case's job.txt."""
    path = os.path.join(out_dir, "job.txt")
    with open(path) as handle:
        lines = handle.read().split("\n")
    lines[0] = "# generated by: %s --only %s" % (generator, os.path.basename(out_dir))
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def write_cases(cases, write, probe=None):
    """Write each case named by --only, or every case, into its own folder under --out.

    write(case, out_dir) returns the line to print before the case's time. With probe
    given, --probe writes the cases that probe() returns instead.
    """
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    if probe:
        parser.add_argument("--probe", action="store_true", help="write the whole probe instead")
    args = parser.parse_args()
    if probe and args.probe:
        cases = probe()

    for name in args.only or list(cases):
        if name not in cases:
            sys.exit("FAIL unknown case " + name)
        start = time.time()
        summary = write(cases[name](name), os.path.join(args.out, name))
        print("cases: %s %.1f s" % (summary, time.time() - start))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--large", action="store_true", help="write the performance cases")
    parser.add_argument("--future", action="store_true",
                        help="write the run-formation and resume cases")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    args = parser.parse_args()

    table = FUTURE if args.future else LARGE if args.large else SMALL
    names = args.only or list(table)
    for name in names:
        future = name in FUTURE
        builder = SMALL.get(name) or LARGE.get(name) or FUTURE.get(name)
        if builder is None:
            sys.exit("FAIL unknown case " + name)
        start = time.time()
        case = builder(name)
        results = case.write(os.path.join(args.out, name), FULL if future else Options(), future)
        good = sum(result.good for result in results)
        print("cases: %-22s %2d jobs (%d good) %7d entries  %.1f s" % (
            name, len(results), good, sum(len(r.order) for r in results), time.time() - start))


if __name__ == "__main__":
    main()
