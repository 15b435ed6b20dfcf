#!/usr/bin/env python3
# Checkpoint and resume case generator

import os

from crc64 import crc64_xz
from gen_cases import Case, aborted_merge, random_runs, u64_key, write_cases
from image import FULL_MASK, LINE, Expect
from keynorm import BYTES, UNSIGNED, Column
from model import (ABORTED, CHECKSUM, CKPT_BAD, COUNT, DESC_BAD, ENTRY_BYTES, FAILED, GOOD, IN_ORDER,
                   PREEMPTED, RD_DECERR, RD_SLVERR, RD_TIMEOUT, RECORD_CKPT_STANDS, RUN_BAD,
                   RECORD_CKPT_WRITTEN, UNIT_INTEGRITY, UNIT_JOB, UNIT_READ, UNIT_WRITE,
                   OUT_BURST, WR_RESP, WR_TIMEOUT, Options, burst_first_entry,
                   checkpoint_bytes, merge_job)

GENERATOR = "python3 dv/model/gen_ckpt.py"
FULL = Options(unsupported_runform=False, unsupported_resume=False)

# Counters that the write-ID and output-buffer cases compare
COUNTER_ADDR = {"WR_ERR": 0x124, "WR_TIMEOUT": 0x128, "WR_STRAY": 0x12C, "FREE_CORR": 0x154,
                "OUT_CORR": 0x15C, "OFFSET_CORR": 0x160, "JOBS_DONE": 0x180, "JOBS_FAILED": 0x184}

# Second checkpoint area, so a resume never overwrites the checkpoint it loads
AREA_B_OFFSET = 0x8_0000

UNIT_STAGING = 3
UNIT_TREE = 4
UNIT_OUT_ASM = 5
STATE_ECC = 0x13
UNIT_CKPT = 8
PAY_ECC = 0x20
KEY_ECC = 0x21
TREE_PARITY = 0x30
TREE_TABLE = 0x31
OUT_ORDER = 0x51
ORDER_ECC = 0x54
OUT_ECC = 0x55
OFFSET_ECC = 0x56
CKPT_ECC = 0x60

# Record codes of a stopped job
CODE_ABORTED = 0x05
CODE_PREEMPTED = 0x06

# Checkpoint byte offsets for planted faults
OFF_OPCODE = 0x000
OFF_DESC_FLAGS = 0x007
OFF_MAGIC = 0x040
OFF_FLAGS = 0x044
OFF_OUT_COUNT = 0x048
OFF_OUT_SUM = 0x050
OFF_IN_COUNT = 0x058
OFF_IN_SUM = 0x060
OFF_COUNTS = 0x100


class Attempt:
    def __init__(self, expect, stops=(), flips=(), arms=(), budget=False, pay_flip=None,
                 pokes=(), table_flip=None, fresh=False, queue_flip=0, tree_flip=None,
                 info=False, reset_after=False, key_flip=None, order_flip=None, out_flip=None,
                 state_flip=None, count_flip=None, parity_flip=None, out_ecc=None,
                 offset_flip=None, lost=(), counts=None):
        self.expect = expect
        self.lost = tuple(lost)
        self.counts = counts
        self.offset_flip = offset_flip
        self.out_ecc = out_ecc
        self.parity_flip = parity_flip
        self.count_flip = count_flip
        self.state_flip = state_flip
        self.key_flip = key_flip
        self.order_flip = order_flip
        self.out_flip = out_flip
        self.queue_flip = queue_flip
        self.tree_flip = tree_flip
        self.info = info
        self.reset_after = reset_after
        self.table_flip = table_flip
        self.fresh = fresh
        self.pokes = list(pokes)
        self.pay_flip = pay_flip
        self.stops = list(stops)
        self.flips = list(flips)
        self.arms = list(arms)
        self.budget = budget

    @property
    def reset(self):
        return any(stop[0] == "reset" for stop in self.stops)


def stopped(kind, flags=RECORD_CKPT_WRITTEN):
    status, code = (ABORTED, CODE_ABORTED) if kind == "abort" else (PREEMPTED, CODE_PREEMPTED)
    return (status, UNIT_JOB, code, 0, 0, flags)


def failed(unit, code, run=0, offset=0, flags=RECORD_CKPT_WRITTEN):
    return (FAILED, unit, code, run, offset, flags)


GOOD_RECORD = (GOOD, 0, 0, 0, 0, 0)


class CkptCase:
    """One merge job, then resumes that the testbench submits one after another."""

    def __init__(self, name, seed):
        self.case = Case(name, seed, ring_sizes=(5, 5, 5))
        self.attempts = []
        self.corrupt = None
        self.start = None
        self.result = None
        self.desc = None
        self.table = None
        self.counters = {}
        self.areas = []
        self.held = []

    @property
    def rng(self):
        return self.case.rng

    def merge(self, runs, entry_size, cols):
        self.desc, self.table = self.case.add_merge(runs, entry_size, cols)
        self.result = merge_job(self.case.memory, self.desc, [], FULL)
        if not self.result.good:
            raise ValueError("the uninterrupted job must complete good")

    # Addresses and sizes of the job
    @property
    def entry_bytes(self):
        return ENTRY_BYTES[self.desc.entry_size]

    @property
    def stream_bytes(self):
        return len(self.result.stream)

    def last_chunk(self, run):
        base, length, _ = self.table[run]
        chunk = (length - 1) // 4
        return base + chunk * 4 * self.entry_bytes, chunk * 4

    def final_burst(self):
        return self.desc.out_addr + (self.stream_bytes - 1) // 256 * 256

    def out_at(self, fraction):
        return int(self.stream_bytes * fraction) // 256 * 256

    def line_at(self, fraction):
        return int(self.stream_bytes * fraction) // 64

    def entry_at(self, position):
        """Run and offset of the entry at one position of the merged output."""
        _, run, index, _ = self.result.merged[position]
        return run, index

    def first_of_line(self, line):
        return self.entry_at(line * 64 // self.entry_bytes)

    def first_of_burst(self, addr):
        """Run and offset of the first entry of the output burst at an address."""
        return burst_first_entry(self.result, (addr - self.desc.out_addr) // OUT_BURST)

    def add(self, attempt):
        self.attempts.append(attempt)

    def write(self, out_dir):
        case = self.case
        result = self.result
        os.makedirs(out_dir, exist_ok=True)
        case.memory.dump(os.path.join(out_dir, "mem.hex"))

        # Uninterrupted output, and room for records and both checkpoint areas
        expect = Expect()
        expect.put(self.desc.out_addr, result.stream)
        size = checkpoint_bytes(FULL.levels)
        expect.put(self.desc.ckpt_addr, bytes(size), match=False)
        expect.put(self.desc.ckpt_addr + AREA_B_OFFSET, bytes(size), match=False)

        # Other areas that a job may write, and lines that must keep their image unwritten
        for addr, length in self.areas:
            expect.put(addr, bytes(length), match=False)
        for addr, image in self.held:
            for offset in range(0, len(image), LINE):
                expect.put_line(addr + offset, image[offset : offset + LINE], FULL_MASK, 0)
        sq = cq = eq = 0
        for attempt in self.attempts:
            sq += 1
            if attempt.reset:
                sq = cq = eq = 0
                continue
            # A lost record leaves its ring's tail where it was
            expect.put(case.rings.cq_base + cq * LINE, bytes(LINE), match=False)
            if "done" not in attempt.lost:
                cq += 1
            if attempt.expect[0] == FAILED:
                expect.put(case.rings.eq_base + eq * LINE, bytes(LINE), match=False)
                if "error" not in attempt.lost:
                    eq += 1
            if attempt.reset_after:
                sq = cq = eq = 0
        expect.dump(os.path.join(out_dir, "expect.hex"))
        if self.attempts[-1].expect != GOOD_RECORD:
            raise ValueError("the last attempt must complete good")

        # Output order with run, index, CRC and key of every entry
        lines = ["length %d %d" % (run, length) for run, (_, length, _) in enumerate(self.table)]
        lines += ["entry %d %d %016x %033x" % (run, index, crc, key)
                  for key, run, index, crc in result.merged]
        if self.corrupt:
            lines.append("corrupt %d %d %016x" % self.corrupt)
        with open(os.path.join(out_dir, "order.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

        record = result.record
        lines = ["# generated by: %s --only %s" % (GENERATOR, case.name)]
        lines += ["sq_base %012x" % case.rings.sq_base, "sq_size %d" % case.rings.sq_size,
                  "cq_base %012x" % case.rings.cq_base, "cq_size %d" % case.rings.cq_size,
                  "eq_base %012x" % case.rings.eq_base, "eq_size %d" % case.rings.eq_size,
                  "timeout %s" % ("default" if case.timeout is None else case.timeout),
                  "num_desc 1", "expect_sq_head %d" % sq, "expect_cq_tail %d" % cq,
                  "expect_eq_tail %d" % eq, "max_cycles %d" % self.max_cycles()]
        lines += ["%s %s" % item for item in case.settings.items()]
        lines += [fault.line() for fault in case.faults]
        lines += ["expect_counter %03x %d" % (COUNTER_ADDR[name], value)
                  for name, value in self.counters.items()]
        lines += case.checks
        if self.start is not None:
            lines.append("ckpt_start %012x" % self.start)
        lines += ["ckpt_attempts %d" % len(self.attempts),
                  "ckpt_totals %d %016x %d %016x" % (record.out_count, record.out_sum,
                                                     record.in_count, record.in_sum)]
        for number, attempt in enumerate(self.attempts):
            for stop in attempt.stops:
                lines.append("ckpt_stop %d %s %s %d" % ((number,) + tuple(stop)))
            for offset, mask in attempt.flips:
                lines.append("ckpt_flip %d %03x %02x" % (number, offset, mask))
            for addr, mask in attempt.pokes:
                lines.append("ckpt_poke %d %012x %02x" % (number, addr, mask))
            for arm in attempt.arms:
                lines.append("ckpt_arm %d %s" % (number, arm.line()))
            if attempt.pay_flip:
                lines.append("ckpt_pay_flip %d %012x %d %d" % ((number,) + attempt.pay_flip))
            if attempt.table_flip:
                lines.append("ckpt_table_flip %d %s %d" % ((number,) + attempt.table_flip))
            if attempt.fresh:
                lines.append("ckpt_fresh %d" % number)
            if attempt.budget:
                lines.append("ckpt_budget %d" % number)
            if attempt.queue_flip:
                lines.append("ckpt_queue_flip %d %d" % (number, attempt.queue_flip))
            if attempt.parity_flip is not None:
                lines.append("ckpt_parity_flip %d %d %d %d" % ((number,) + attempt.parity_flip))
            if attempt.tree_flip is not None:
                lines.append("ckpt_tree_flip %d %d %d" % ((number,) + attempt.tree_flip))
            if attempt.out_ecc:
                lines.append("ckpt_out_ecc %d %s %d %d" % ((number,) + attempt.out_ecc))
            if attempt.key_flip:
                lines.append("ckpt_key_flip %d %012x %d %d" % ((number,) + attempt.key_flip))
            if attempt.state_flip is not None:
                lines.append("ckpt_state_flip %d %d" % (number, attempt.state_flip))
            if attempt.order_flip is not None:
                lines.append("ckpt_order_flip %d %d" % (number, attempt.order_flip))
            if attempt.count_flip is not None:
                lines.append("ckpt_count_flip %d %d" % (number, attempt.count_flip))
            if attempt.out_flip:
                lines.append("ckpt_out_flip %d %d %d %d" % ((number,) + attempt.out_flip))
            if attempt.offset_flip:
                lines.append("ckpt_offset_flip %d %d %d %d" % ((number,) + attempt.offset_flip))
            if attempt.info:
                lines.append("ckpt_info %d" % number)
            for kind in attempt.lost:
                lines.append("ckpt_lost %d %s" % (number, kind))
            if attempt.counts:
                lines.append("ckpt_counts %d %d %d" % ((number,) + attempt.counts))
            if attempt.reset_after:
                lines.append("ckpt_reset_after %d" % number)
            if not attempt.reset:
                lines.append("ckpt_expect %d %d %d %d %d %d %d" % ((number,) + attempt.expect))
        lines += ["notes " + note for note in case.notes]
        with open(os.path.join(out_dir, "job.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def max_cycles(self):
        # The watchdog runs per attempt, so one attempt's worst case is enough
        cycles = 60_000 + 4 * len(self.result.merged) + 20 * self.desc.num_runs
        if self.case.timeout is not None:
            cycles += 2 * self.case.timeout
        return cycles


class Arm:
    def __init__(self, kind, addr, value=None):
        self.kind = kind
        self.addr = addr
        self.value = value

    def line(self):
        addr = self.addr if isinstance(self.addr, str) else "%012x" % self.addr
        if self.value is None:
            return "%s %s" % (self.kind, addr)
        return "%s %s %d" % (self.kind, addr, self.value)


def max_key_tail(runs, run, cols, count=4):
    """Give the last entries of a run the largest key, so they are committed last."""
    top = (1 << (8 * cols[0].width)) - 1
    entries = runs[run]
    for index in range(max(0, len(entries) - count), len(entries)):
        entry = bytearray(entries[index])
        entry[cols[0].offset : cols[0].offset + cols[0].width] = top.to_bytes(
            cols[0].width, "little")
        entries[index] = bytes(entry)


# Case definitions

def case_stop_points(name, seed, stops):
    plan = CkptCase(name, seed)
    cols = [Column(0, UNSIGNED, 4), Column(4, BYTES, 2)]
    lengths = [plan.rng.choice([0, 1, 1, 2, 2, 3, 4, 6]) for _ in range(4096)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.case.settings.update(rd_interleave=1, b_latency=200)

    # Draw the stop points over the whole output and chain the resumes
    points = sorted(plan.rng.randrange(0, plan.stream_bytes) // 256 * 256 for _ in range(stops))
    for point in points:
        kind = plan.rng.choice(["abort", "preempt"])
        plan.add(Attempt(stopped(kind), stops=[(kind, "out_at", point)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a merge of 4096 runs stopped at %d output offsets drawn with seed "
                           "%d, each stop resumed by the next job" % (stops, seed))
    return plan


def case_model_start(name):
    plan = CkptCase(name, 609)
    cols = [Column(0, UNSIGNED, 4), Column(4, BYTES, 3, desc=1)]
    lengths = [plan.rng.randint(0, 60) for _ in range(64)]
    plan.desc, result, ckpt = aborted_merge(plan.case, lengths, 1, cols,
                                            lambda stops: stops[len(stops) // 3],
                                            lambda choices: plan.rng.choice(choices))
    plan.table = result.table
    plan.result = result

    # Leave memory as a stopped job left it
    entry_bytes = ENTRY_BYTES[plan.desc.entry_size]
    plan.case.memory.write(plan.desc.ckpt_addr, ckpt.pack(FULL.levels))
    plan.case.memory.write(plan.desc.out_addr, result.stream[: ckpt.out_count * entry_bytes])
    plan.start = plan.desc.ckpt_addr
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.7))]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("the model writes a checkpoint with %d of %d entries committed and "
                           "%d counted on input, which the testbench checks before the first "
                           "resume" % (ckpt.out_count, len(result.merged), ckpt.in_count))
    return plan


def case_edges(name):
    plan = CkptCase(name, 602)
    cols = [Column(0, UNSIGNED, 4), Column(4, BYTES, 3, desc=1)]
    lengths = [plan.rng.randint(0, 60) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    plan.case.settings.update(b_latency=400)
    plan.add(Attempt(stopped("abort"), stops=[("abort", "rd_beats", 40)]))
    plan.add(Attempt(stopped("preempt", RECORD_CKPT_STANDS),
                     stops=[("preempt", "ckpt_load", 1)]))
    plan.add(Attempt(failed(UNIT_READ, RD_DECERR, flags=RECORD_CKPT_STANDS),
                     arms=[Arm("rd_decerr", "load+%x" % (OFF_COUNTS + 0x400))]))
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5)),
                                                ("abort", "ckpt_write", 2)]))
    plan.add(Attempt(stopped("abort"), stops=[("abort", "final_burst", 0)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("abort during the initial fill, preempt while the resume loads its "
                           "checkpoint, DECERR on a count line of the checkpoint it loads, "
                           "preempt mid-job with an abort during its checkpoint "
                           "write, abort at the final output burst, then a resume of the "
                           "resumed job")
    return plan


def case_slverr_4095(name):
    plan = CkptCase(name, 603)
    cols = u64_key()
    lengths = [plan.rng.randint(1, 4) for _ in range(4096)]
    lengths[4095] = 200
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    addr, offset = plan.last_chunk(4095)
    plan.case.faults.append(Arm("rd_slverr", addr, 3))
    plan.case.settings.update(b_latency=300)
    plan.add(Attempt(failed(UNIT_READ, RD_SLVERR, 4095, offset), budget=True))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("three SLVERRs on the last burst of run 4095 end the job with reads "
                           "and writes outstanding, the fourth read of the burst succeeds in "
                           "the resume")
    return plan


def case_bad(name):
    plan = CkptCase(name, 604)
    cols = [Column(8, UNSIGNED, 8)]
    lengths = [plan.rng.randint(0, 40) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    runs = 1 << FULL.levels
    last_arrived = OFF_COUNTS + 4 * runs + 4 * 63
    flips = [
        ("magic", OFF_MAGIC, 0x01),
        ("valid flag", OFF_FLAGS, 0x01),
        ("descriptor copy opcode 7", OFF_OPCODE, 0x06),
        ("descriptor copy reserved flags", OFF_DESC_FLAGS, 0x80),
        ("out_count off the committed sum", OFF_OUT_COUNT, 0x01),
        ("arrived count of run 63 above its length", last_arrived + 3, 0x40),
        ("arrived count of run 64, past num_runs", OFF_COUNTS + 4 * runs + 4 * 64, 0x01),
        ("committed count of run 64, past num_runs", OFF_COUNTS + 4 * 64, 0x01),
    ]
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.4))]))
    for label, offset, mask in flips:
        plan.add(Attempt(failed(UNIT_JOB, CKPT_BAD, flags=RECORD_CKPT_STANDS),
                         flips=[(offset, mask)]))
        plan.case.notes.append("checkpoint with a bad %s fails with CKPT_BAD" % label)
    plan.add(Attempt(failed(UNIT_INTEGRITY, COUNT), flips=[(OFF_IN_COUNT, 0x01)]))
    plan.add(Attempt(failed(UNIT_INTEGRITY, CHECKSUM), flips=[(OFF_IN_SUM, 0x01)]))
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.6))]))
    plan.add(Attempt(failed(UNIT_INTEGRITY, CHECKSUM), flips=[(OFF_OUT_SUM, 0x80)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("in_count, in_sum and out_sum pass the load check and fail the job-end check, "
                           "each writing a checkpoint with nothing committed")
    return plan


def case_corrupt_chunk(name):
    plan = CkptCase(name, 605)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(10, 40) for _ in range(64)]
    runs = random_runs(plan.rng, lengths, 1, cols)
    max_key_tail(runs, 63, cols, count=len(runs[63]))
    plan.merge(runs, 1, cols)

    # Flip one payload bit outside the key of entry 0 of run 63, on its first read only
    base = plan.table[63][0]
    entry = bytearray(plan.case.memory.read(base, plan.entry_bytes))
    entry[20] ^= 0x01
    plan.corrupt = (63, 0, crc64_xz(bytes(entry)))
    plan.case.faults.append(Arm("rd_corrupt", base, 20))
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5))]))
    plan.add(Attempt(failed(UNIT_INTEGRITY, CHECKSUM)))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("chunk 0 of run 63 is read once with one payload bit flipped under "
                           "OKAY and is counted on input before the preempt, so the resume "
                           "that reads it clean fails its checksum and the next resume is good")
    return plan


def case_pay_ecc(name):
    plan = CkptCase(name, 610)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(20, 40) for _ in range(64)]
    lengths[10] = lengths[12] = 40
    runs = random_runs(plan.rng, lengths, 1, cols)
    max_key_tail(runs, 12, cols, count=8)
    plan.merge(runs, 1, cols)

    # Plant the double-bit error in entry 21 of run 10 once chunk 5 has landed
    base = plan.table[10][0]
    flip = (base + 5 * 4 * plan.entry_bytes, 10, 21)
    plan.add(Attempt(failed(UNIT_STAGING, PAY_ECC, 10, 21), pay_flip=flip))

    # Plant another in the resumed job, in a chunk that is output last
    base = plan.table[12][0]
    flip = (base + 9 * 4 * plan.entry_bytes, 12, 37)
    plan.add(Attempt(failed(UNIT_STAGING, PAY_ECC, 12, 37), pay_flip=flip))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a double-bit error in the staging word of entry 21 of run 10 ends "
                           "the job with PAY_ECC and a checkpoint, one in entry 37 of run 12 "
                           "ends the resumed job the same way, and the next resume is good")
    return plan


def case_table_ecc(name):
    plan = CkptCase(name, 611)
    cols = u64_key()
    lengths = [plan.rng.randint(0, 50) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)

    # Flip count-table words of runs past num_runs, whose counts stay 0
    no_checkpoint = stopped("preempt", 0)
    plan.add(Attempt(no_checkpoint, stops=[("preempt", "out_at", plan.out_at(0.5))],
                     table_flip=("committed", 100)))
    plan.add(Attempt(failed(UNIT_JOB, CKPT_BAD, flags=RECORD_CKPT_STANDS)))
    plan.add(Attempt(no_checkpoint, stops=[("preempt", "out_at", plan.out_at(0.3))],
                     table_flip=("arrived", 200), fresh=True))
    plan.add(Attempt(GOOD_RECORD, fresh=True))
    plan.case.notes.append("a double-bit flip in the committed count of run 100 while the job is "
                           "stopped leaves a checkpoint with flag [0] clear that a resume "
                           "rejects, then the same for the arrived count of run 200, and the "
                           "job runs again from the start")
    return plan


def case_budget_preempt(name):
    plan = CkptCase(name, 606)
    cols = u64_key()
    plan.merge(random_runs(plan.rng, [16] * 1024, 0, cols), 0, cols)
    plan.case.settings.update(b_hold_output=1)
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_pending", 128)], budget=True))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("output B responses are held until 128 bursts of 16-byte entries "
                           "await them, so the commit queue holds 2048 entries, then the preempt "
                           "is written and the held responses return together")
    return plan


def case_reset_write(name):
    plan = CkptCase(name, 607)
    cols = u64_key()
    lengths = [plan.rng.randint(0, 50) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.add(Attempt(None, stops=[("preempt", "out_at", plan.out_at(0.5)),
                                  ("reset", "ckpt_write", 2)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("reset during the checkpoint write of a preempted job, with a "
                           "register access in the first cycle after it, then the job again "
                           "from the start")
    return plan


def case_codes_resumed(name):
    plan = CkptCase(name, 608)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(8, 40) for _ in range(64)]
    runs = random_runs(plan.rng, lengths, 1, cols)
    for run in (17, 23, 40, 51):
        max_key_tail(runs, run, cols)
    plan.merge(runs, 1, cols)
    plan.case.timeout = 20_000
    faults = [(17, "rd_slverr", 3, RD_SLVERR), (23, "rd_decerr", None, RD_DECERR),
              (40, "rd_noresp", None, RD_TIMEOUT)]
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5))]))
    for run, kind, value, code in faults:
        addr, offset = plan.last_chunk(run)
        plan.add(Attempt(failed(UNIT_READ, code, run, offset), arms=[Arm(kind, addr, value)]))

    # Lower the key of the last entry of run 51 on its read, below its equal predecessor
    addr, offset = plan.last_chunk(51)
    last = lengths[51] - 1
    plan.add(Attempt(failed(UNIT_INTEGRITY, IN_ORDER, 51, last),
                     arms=[Arm("rd_corrupt", addr, (last - offset) * plan.entry_bytes)]))
    plan.add(Attempt(failed(UNIT_WRITE, WR_RESP, *plan.first_of_burst(plan.final_burst())),
                     arms=[Arm("wr_bresp", plan.final_burst(), 2)]))

    # Set the reserved word of run 30's run-table entry for one resume
    plan.add(Attempt(failed(UNIT_JOB, RUN_BAD, 30, flags=RECORD_CKPT_STANDS),
                     pokes=[(plan.desc.src_addr + 16 * 30 + 12, 0x01)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("resumed jobs meet a third SLVERR, a DECERR and a read timeout on the "
                           "last chunk of runs 17, 23 and 40, a key of run 51 read below its "
                           "predecessor, an SLVERR B on the final output burst and a bad run-table entry, each naming its unit, run and entry offset")
    return plan


def case_wr_timeout(name):
    plan = CkptCase(name, 615)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(8, 40) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    plan.case.timeout = 6_000
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5))]))

    # Withhold the B of the final output burst in a resumed job
    plan.add(Attempt(failed(UNIT_WRITE, WR_TIMEOUT, *plan.first_of_burst(plan.final_burst())),
                     arms=[Arm("wr_nob", plan.final_burst())], budget=True))

    # The timed-out ID stays retired while its burst is owed a B, so the next
    # resume writes on the next ID and completes. The reset then frees the ID.
    plan.add(Attempt(GOOD_RECORD, reset_after=True))
    plan.add(Attempt(GOOD_RECORD))

    # The drain and the next resume must leave the retired ID alone
    plan.case.checks.append("check_write_ids 1")
    plan.case.notes.append("a resumed job whose final output burst never gets its B ends with "
                           "WR_TIMEOUT and a checkpoint, with the budget measured from the "
                           "time-out, the next resume writes on the next write ID and is good, "
                           "and after a reset with memory kept the same checkpoint resumes good "
                           "again")
    return plan


def case_info(name):
    plan = CkptCase(name, 616)
    cols = u64_key()
    lengths = [plan.rng.randint(0, 50) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.case.settings.update(rd_latency=500)
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.4))],
                     info=True))

    # Set the reserved flags byte of the resume descriptor in submission slot 1. The
    # descriptor check comes before the job type is known, so no flag is set.
    plan.add(Attempt(failed(UNIT_JOB, DESC_BAD, flags=0),
                     pokes=[(plan.case.rings.sq_base + LINE + OFF_DESC_FLAGS, 0x01)]))
    plan.add(Attempt(GOOD_RECORD, info=True))
    plan.case.notes.append("CKPT_INFO read before each doorbell, throughout the checkpoint load "
                           "of the resume and after the first output AW of each job, with a "
                           "resume descriptor that fails DESC_BAD and loads nothing before the "
                           "good resume of the same checkpoint")
    return plan


TREE_TABLE_RUN = 36


def case_unit_faults(name):
    plan = CkptCase(name, 617)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(10, 40) for _ in range(64)]
    runs = random_runs(plan.rng, lengths, 1, cols)
    max_key_tail(runs, TREE_TABLE_RUN, cols)
    plan.merge(runs, 1, cols)
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5))]))

    # Corrupt the commit queue while eight output bursts await their B
    plan.add(Attempt(failed(UNIT_CKPT, CKPT_ECC), queue_flip=8))

    # Nothing is committed after the cleared checkpoint, so the run reads from entry 0
    plan.add(Attempt(failed(UNIT_READ, STATE_ECC, 20, 0), state_flip=20))

    # Run 36 ends on the largest key, so its leaf pair is still read late in the job
    plan.add(Attempt(failed(UNIT_TREE, TREE_TABLE, TREE_TABLE_RUN, FULL.levels),
                     tree_flip=(plan.out_at(0.3), TREE_TABLE_RUN)))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("resumed jobs meet an uncorrectable commit-queue word (CKPT_ECC, "
                           "cleared checkpoint), an uncorrectable fetch-state word of run 20 at "
                           "its load (STATE_ECC) and a parity error in a leaf arrival-table "
                           "read of run %d (TREE_TABLE), then the resume is good" % TREE_TABLE_RUN)
    return plan


def out_order_line(plan, line, col):
    """First line from line on whose second entry has a key below all ones."""
    entry_bytes = plan.entry_bytes
    if entry_bytes > 32:
        raise ValueError("an output line must hold two entries")
    top = b"\xff" * col.width
    while True:
        position = line * 64 // entry_bytes + 1
        start = position * entry_bytes + col.offset
        if plan.result.stream[start : start + col.width] != top:
            return (line,) + plan.entry_at(position)
        line += 1


def case_codes_out(name):
    plan = CkptCase(name, 618)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(20, 40) for _ in range(64)]
    lengths[12] = 40
    runs = random_runs(plan.rng, lengths, 1, cols)
    max_key_tail(runs, 12, cols, count=8)
    max_key_tail(runs, 40, cols, count=len(runs[40]))
    plan.merge(runs, 1, cols)

    # Slow W so output lines wait in the assembler FIFO RAM, not its registers
    plan.case.settings.update(w_ready_pct=30)
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5))]))

    # Raise the key of the first entry of an output line, so the next entry is below it
    line, run, offset = out_order_line(plan, plan.line_at(0.7), cols[0])
    plan.add(Attempt(failed(UNIT_INTEGRITY, OUT_ORDER, run, offset),
                     out_flip=(line, cols[0].offset, cols[0].width)))

    # One checked line loses an entry from its count, which the job end finds
    plan.add(Attempt(failed(UNIT_INTEGRITY, COUNT), count_flip=0))

    # Key slot of entry 37 of run 12, in a chunk that is output last
    base = plan.table[12][0]
    flip = (base + 9 * 4 * plan.entry_bytes, 12, 37)
    plan.add(Attempt(failed(UNIT_TREE, KEY_ECC, 12, 37), key_flip=flip))

    # Run 40 sorts after run 12's tail, so nothing of it is committed yet
    plan.add(Attempt(failed(UNIT_INTEGRITY, ORDER_ECC, 40, 0), order_flip=40))

    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("resumed jobs meet an output line whose first key is raised in the "
                           "assembler FIFO (OUT_ORDER, run and offset of the next entry), a "
                           "checked line whose entry count is lowered (COUNT, cleared "
                           "checkpoint), a double-bit key slot error in entry 37 of run 12 "
                           "(KEY_ECC) and a double-bit error in the last-key word of run 40 "
                           "before its first pop (ORDER_ECC), then the resume is good")
    return plan


PARITY_RUN = 45


def case_tree_parity(name):
    plan = CkptCase(name, 619)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(10, 40) for _ in range(64)]
    runs = random_runs(plan.rng, lengths, 1, cols)
    max_key_tail(runs, PARITY_RUN, cols, count=8)
    plan.merge(runs, 1, cols)
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.4))]))

    # Entry length - 3 of run 45 is among the last entries out, and the record
    # names its key slot position (offset modulo 8)
    index = lengths[PARITY_RUN] - 3
    plan.add(Attempt(failed(UNIT_TREE, TREE_PARITY, PARITY_RUN, index % 8),
                     parity_flip=(plan.out_at(0.7), PARITY_RUN, index % 8)))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a resumed job meets a parity error in entry %d of run %d while it "
                           "is stored in cell 2 (TREE_PARITY, run %d and key slot position %d), "
                           "then the resume is good" % (index, PARITY_RUN, PARITY_RUN, index % 8))
    return plan


def case_wr_late(name, seed, when):
    plan = CkptCase(name, seed)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(8, 40) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    plan.case.timeout = 6_000

    # Hold the B of the final output burst past the time-out, then let it arrive
    release = {"drain": 0, "next": 1}[when]
    plan.add(Attempt(failed(UNIT_WRITE, WR_TIMEOUT, *plan.first_of_burst(plan.final_burst())),
                     arms=[Arm("wr_late", plan.final_burst(), release)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.counters = {"WR_TIMEOUT": 1, "WR_STRAY": 1}
    plan.case.checks.append("check_write_ids 1")
    where = {"drain": "while the failed job writes its checkpoint",
             "next": "after the first output AW of the resume"}[when]
    plan.case.notes.append("the B of the final output burst is held past the time-out, so the "
                           "job fails with WR_TIMEOUT and a checkpoint, and the late B arrives "
                           "%s, is dropped and counted in WR_STRAY, and the resume is good" % where)
    return plan


def case_out_ecc(name, seed, fifo, unit):
    plan = CkptCase(name, seed)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(20, 40) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)

    # Slow W so output lines wait in the FIFO RAMs
    plan.case.settings.update(w_ready_pct=30)
    line = plan.line_at(0.4)
    run, offset = plan.first_of_line(line)
    plan.add(Attempt(failed(unit, OUT_ECC, run, offset), out_ecc=(fifo, line, 2)))
    plan.add(Attempt(GOOD_RECORD, out_ecc=(fifo, plan.line_at(0.8), 1)))
    plan.counters = {"OUT_CORR": 1}
    plan.case.notes.append("two bits flip in output line %d in the %s FIFO, so the job fails "
                           "with OUT_ECC naming run %d offset %d, its first entry, and one bit "
                           "flips in output line %d of the resume, which is corrected, counted "
                           "in OUT_CORR and completes good" % (line, fifo, run, offset,
                                                                plan.line_at(0.8)))
    return plan


# Every entry of this run carries the largest key, so the run leaves the tree last
OFFSET_RUN = 50
OFFSET_UNKNOWN = 0xFFFF_FFFF


def offset_plan(name, seed):
    plan = CkptCase(name, seed)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(20, 40) for _ in range(64)]
    runs = random_runs(plan.rng, lengths, 1, cols)
    max_key_tail(runs, OFFSET_RUN, cols, count=len(runs[OFFSET_RUN]))
    plan.merge(runs, 1, cols)
    return plan


def case_offset_ecc(name):
    plan = offset_plan(name, 625)

    # Flip the run's count word halfway through the output, long before its first entry
    plan.add(Attempt(failed(UNIT_OUT_ASM, OFFSET_ECC, OFFSET_RUN, OFFSET_UNKNOWN),
                     offset_flip=(2, OFFSET_RUN, plan.out_at(0.5))))
    plan.add(Attempt(GOOD_RECORD))
    plan.counters = {"OFFSET_CORR": 0}
    plan.case.notes.append("two count bits of run %d's word in the output assembler's count "
                           "table flip once half the output is written, so the run's first "
                           "entry ends the job with OFFSET_ECC, offset 0xFFFFFFFF and a "
                           "checkpoint that commits nothing from that entry's burst on, and "
                           "the resume is good" % OFFSET_RUN)
    return plan


def case_offset_corr(name):
    plan = offset_plan(name, 626)
    plan.add(Attempt(GOOD_RECORD, offset_flip=(1, OFFSET_RUN, plan.out_at(0.5))))
    plan.counters = {"OFFSET_CORR": 1}
    plan.case.notes.append("one count bit of run %d's word in the output assembler's count "
                           "table flips once half the output is written, so the run's first "
                           "entry reads a corrected count, OFFSET_CORR counts it once and the "
                           "job completes good" % OFFSET_RUN)
    return plan


def case_merge_stops(name):
    plan = CkptCase(name, 624)
    cols = [Column(0, UNSIGNED, 4), Column(4, BYTES, 3, desc=1)]
    lengths = [plan.rng.randint(0, 60) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    plan.case.settings.update(b_latency=400)

    # Stop the original merge, not a resume, in its checkpoint write and in its final burst
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.5)),
                                                ("abort", "ckpt_write", 2)]))
    plan.add(Attempt(stopped("abort"), stops=[("abort", "final_burst", 0)], fresh=True))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a merge preempted mid-job with an abort during its checkpoint "
                           "write, which is ignored, the same merge submitted again and "
                           "aborted at its final output burst after the root's last entry, "
                           "then a resume of that checkpoint")
    return plan


def case_wr_late_mid(name, seed):
    plan = CkptCase(name, seed)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(8, 40) for _ in range(64)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    plan.case.timeout = 6_000

    # Hold the B of an output burst a third of the way in. The bursts issued after it
    # on the same ID wait behind it, so their B responses are late as well.
    held = plan.desc.out_addr + plan.out_at(0.3)
    plan.add(Attempt(failed(UNIT_WRITE, WR_TIMEOUT, *plan.first_of_burst(held)),
                     arms=[Arm("wr_late", held, 0)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.counters = {"WR_TIMEOUT": 1}
    plan.case.checks.append("check_write_ids 1")
    plan.case.notes.append("the B of the output burst at %012x is held past the time-out while "
                           "later bursts go out on the same ID, so the job fails with "
                           "WR_TIMEOUT, commits nothing from that burst on and writes its "
                           "checkpoint on the next ID, and the late B and every B behind it "
                           "are dropped and counted in WR_STRAY" % held)
    return plan


CKPT = {
    "ckpt_points_a": lambda name: case_stop_points(name, 611, 5),
    "ckpt_points_b": lambda name: case_stop_points(name, 612, 5),
    "ckpt_points_c": lambda name: case_stop_points(name, 613, 5),
    "ckpt_points_d": lambda name: case_stop_points(name, 614, 5),
    "ckpt_model_start": case_model_start,
    "ckpt_edges": case_edges,
    "ckpt_slverr_4095": case_slverr_4095,
    "ckpt_bad": case_bad,
    "ckpt_corrupt_chunk": case_corrupt_chunk,
    "ckpt_budget_preempt": case_budget_preempt,
    "ckpt_pay_ecc": case_pay_ecc,
    "ckpt_table_ecc": case_table_ecc,
    "ckpt_reset_write": case_reset_write,
    "ckpt_codes_resumed": case_codes_resumed,
    "ckpt_wr_timeout": case_wr_timeout,
    "ckpt_info": case_info,
    "ckpt_unit_faults": case_unit_faults,
    "ckpt_codes_out": case_codes_out,
    "ckpt_tree_parity": case_tree_parity,
    "ckpt_wr_late_drain": lambda name: case_wr_late(name, 620, "drain"),
    "ckpt_wr_late_next": lambda name: case_wr_late(name, 621, "next"),
    "ckpt_wr_late_mid": lambda name: case_wr_late_mid(name, 624),
    "ckpt_out_ecc_checked": lambda name: case_out_ecc(name, 622, "checked", UNIT_INTEGRITY),
    "ckpt_out_ecc_write": lambda name: case_out_ecc(name, 623, "write", UNIT_WRITE),
    "ckpt_merge_stops": case_merge_stops,
    "ckpt_offset_ecc": case_offset_ecc,
    "ckpt_offset_corr": case_offset_corr,
}


def write_plan(plan, out_dir):
    plan.write(out_dir)
    return "%-22s %2d jobs %7d entries " % (
        os.path.basename(out_dir), len(plan.attempts), len(plan.result.merged))


def main():
    write_cases(CKPT, write_plan)


if __name__ == "__main__":
    main()
