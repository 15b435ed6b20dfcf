#!/usr/bin/env python3
# Payload pool case generator

import argparse
import os
import sys
import time

import gen_cases
from gen_cases import (Case, aborted_merge, case_perf, name_generator, random_runs, tagged_run,
                       u64_key)
from gen_ckpt import (GOOD_RECORD, OUT_ORDER, PAY_ECC, TREE_PARITY, UNIT_STAGING, UNIT_TREE,
                      Attempt, CkptCase, failed, max_key_tail, out_order_line, stopped)
from model import ENTRY_BYTES, UNIT_INTEGRITY, Fault, Options

GENERATOR = "python3 dv/model/gen_pool_cases.py"
FREE_ECC = 0x22
SIZES = (("16b", 0), ("32b", 1), ("64b", 2))

# A run drained alone gets about 8 entries per read round trip. The floor sits between
# that limit and the 0.008 of a run that is served only once it has run dry.
DRAIN_LIMIT = 0.016
DRAIN_FLOOR = 0.012
TAIL_RUNS = 8
TAIL_LENGTH = 48
SHORT_RUNS = 4096 - TAIL_RUNS

# Read bursts that must be in flight when the fill is aborted, and the read beats
# after which it is aborted, by entry size
ABORT_READS = 16
ABORT_BEATS = {0: 2500, 1: 4000, 2: 6000}

# Lines of the pool at full size. A free-line list word written after the fresh lines
# is read only once a job has taken this many lines, the words ahead of it and
# some margin for the supply register.
POOL_LINES = 32768
FREE_MARGIN = 1000

# Beats of a timed-out burst arrive this long after its AR
LATE_CYCLES = 30_000
LATE_TIMEOUT = 20_000


def keyed_run(rng, keys, entry_size):
    """Entries of random bytes with the given 8-byte keys at offset 0."""
    run = []
    for key in keys:
        entry = bytearray(rng.randbytes(ENTRY_BYTES[entry_size]))
        entry[0:8] = key.to_bytes(8, "little")
        run.append(bytes(entry))
    return run


def drain_lengths(rng):
    return [rng.randint(1, 4) for _ in range(SHORT_RUNS)] + [TAIL_LENGTH] * TAIL_RUNS


def tail_check(case):
    case.settings.update(rd_latency=500)
    case.checks.append("measure_tail_rate %d %.3f %.3f" % (TAIL_RUNS * TAIL_LENGTH, DRAIN_LIMIT,
                                                          DRAIN_FLOOR))


# Pool limits

def case_equal(name, entry_size, seed):
    case = Case(name, seed)
    lengths = drain_lengths(case.rng)
    runs = [tagged_run(case.rng, run, length, entry_size, 0x0123_4567_89AB_CDEF)
            for run, length in enumerate(lengths)]
    case.add_merge(runs, entry_size, u64_key())
    tail_check(case)
    case.notes.append("every key is equal across 4096 runs, the last %d runs hold %d entries "
                      "each and are drained alone at the end" % (TAIL_RUNS, TAIL_LENGTH))
    return case


def case_presorted(name, entry_size, seed):
    case = Case(name, seed)
    runs = []
    for run, length in enumerate(drain_lengths(case.rng)):
        keys = sorted((run << 40) | case.rng.getrandbits(32) for _ in range(length))
        runs.append(keyed_run(case.rng, keys, entry_size))
    case.add_merge(runs, entry_size, u64_key())
    tail_check(case)
    case.notes.append("presorted disjoint runs, every key of run r above every key of run r-1, "
                      "the last %d runs hold %d entries each" % (TAIL_RUNS, TAIL_LENGTH))
    return case


def case_split(name, entry_size, seed):
    case = Case(name, seed)
    high = set(case.rng.sample(range(4096), 2048))
    runs = []
    for run in range(4096):
        top = (1 << 63) if run in high else 0
        keys = sorted(top | case.rng.getrandbits(63) for _ in range(8))
        runs.append(keyed_run(case.rng, keys, entry_size))
    case.add_merge(runs, entry_size, u64_key())
    case.settings.update(rd_latency=500)
    case.checks.append("report_rate")
    case.notes.append("4096 runs of 8 entries, a random half of the runs with every key above "
                      "every key of the other half")
    return case


def case_len1_len5(name, entry_size, seed):
    case = Case(name, seed)
    for length in (1, 5):
        runs = random_runs(case.rng, [length] * 4096, entry_size, u64_key())
        case.add_merge(runs, entry_size, u64_key())
    case.notes.append("4096 runs of length 1, then 4096 runs of length 5 whose second chunk "
                      "holds one entry")
    return case


# Resume from a checkpoint that the model wrote

def stage_resume(plan, result, ckpt, entry_size):
    # Place the checkpoint and the output it committed, and start at the checkpoint
    plan.table = result.table
    plan.result = result
    plan.case.memory.write(plan.desc.ckpt_addr, ckpt.pack(gen_cases.FULL.levels))
    plan.case.memory.write(plan.desc.out_addr,
                           result.stream[: ckpt.out_count * ENTRY_BYTES[entry_size]])
    plan.start = plan.desc.ckpt_addr


def case_resume(name, entry_size, seed):
    plan = CkptCase(name, seed)
    lengths = [plan.rng.randint(5, 9) for _ in range(4096)]
    plan.desc, result, ckpt = aborted_merge(plan.case, lengths, entry_size, u64_key(),
                                            lambda stops: stops[len(stops) // 2],
                                            lambda choices: plan.rng.choice(choices))
    stage_resume(plan, result, ckpt, entry_size)
    plan.add(Attempt(GOOD_RECORD))
    middle = sum(1 for count in ckpt.committed if count % 4)
    seeds = sum(1 for count in ckpt.committed if count)
    plan.case.notes.append("resume of 4096 runs of 5 to 9 entries from a checkpoint with %d of "
                           "%d entries committed, %d runs start mid-chunk and %d fetch a seed "
                           "entry" % (ckpt.out_count, len(result.merged), middle, seeds))
    return plan


def case_resume_seed(name, entry_size, seed):
    plan = CkptCase(name, seed)

    # Keys of entries 0 to 3 lie below every entry 4, so the checkpoint after
    # 4 x 4096 entries has every run committed to 4 of its 5 entries
    runs = []
    for _ in range(4096):
        keys = sorted(plan.rng.getrandbits(62) for _ in range(4))
        runs.append(keyed_run(plan.rng, keys + [(1 << 63) | plan.rng.getrandbits(62)], entry_size))
    committed = 4 * len(runs)
    plan.desc, result, ckpt = aborted_merge(plan.case, None, entry_size, u64_key(),
                                            lambda stops: committed,
                                            lambda choices: plan.rng.choice(choices), runs=runs)
    if any(count != 4 for count in ckpt.committed):
        raise ValueError("every run must have 4 entries committed")
    stage_resume(plan, result, ckpt, entry_size)
    plan.add(Attempt(GOOD_RECORD))
    whole = sum(1 for count in ckpt.arrived if count == 5)
    plan.case.notes.append("resume of 4096 runs of 5 entries with 4 committed in every run, so "
                           "each run fetches entry 3 as its seed and merges entry 4 alone, "
                           "%d runs with their second chunk counted as arrived" % whole)
    return plan


# Entry offsets of payload and output-order faults

def offset_runs(plan, entry_size):
    lengths = [plan.rng.randint(2, 10) for _ in range(4096)]
    lengths[1000] = lengths[3000] = 40
    runs = random_runs(plan.rng, lengths, entry_size, u64_key())
    max_key_tail(runs, 3000, u64_key(), count=8)
    plan.merge(runs, entry_size, u64_key())


def case_offsets_pay(name, entry_size, seed):
    plan = CkptCase(name, seed)
    offset_runs(plan, entry_size)
    chunk_bytes = 4 * ENTRY_BYTES[entry_size]

    # Chunk 5 of run 1000 mid-job, then chunk 9 of run 3000, which is output last
    for run, entry in ((1000, 21), (3000, 38)):
        flip = (plan.table[run][0] + entry // 4 * chunk_bytes, run, entry)
        plan.add(Attempt(failed(UNIT_STAGING, PAY_ECC, run, entry), pay_flip=flip))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a double-bit payload error in entry 21 of run 1000 ends the fresh "
                           "job with PAY_ECC, one in entry 38 of run 3000 ends the resumed job "
                           "the same way, and the next resume is good")
    return plan


def case_offsets_order(name, entry_size, seed):
    plan = CkptCase(name, seed)
    offset_runs(plan, entry_size)
    plan.case.settings.update(w_ready_pct=30)
    col = u64_key()[0]
    for fraction in (0.3, 0.7):
        line, run, offset = out_order_line(plan, plan.line_at(fraction), col)
        plan.add(Attempt(failed(UNIT_INTEGRITY, OUT_ORDER, run, offset),
                         out_flip=(line, col.offset, col.width)))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("the key of an output line's first entry is raised in the assembler "
                           "FIFO, in the fresh job and in the resumed job, and each OUT_ORDER "
                           "record names the run and offset of the entry after it in the "
                           "model's order")
    return plan


# Planted faults in the pool and the tree

class PlantedCase(CkptCase):
    """A checkpoint plan with plan lines that the shared plan writer does not know."""

    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.extra = []

    def write(self, out_dir):
        super().write(out_dir)
        with open(os.path.join(out_dir, "job.txt"), "a") as handle:
            handle.write("".join(line + "\n" for line in self.extra))


def case_tag_flip(name, seed, entry_size=1):
    plan = PlantedCase(name, seed)
    lengths = [plan.rng.randint(4, 24) for _ in range(512)]
    plan.merge(random_runs(plan.rng, lengths, entry_size, u64_key()), entry_size, u64_key())
    # Target an entry that leaves the root well after the flip is armed. The record names its
    # run and key slot position, which is the offset modulo 8.
    for number, fraction in enumerate((0.3, 0.7)):
        at = plan.out_at(fraction)
        run, index = plan.entry_at(at // plan.entry_bytes + 64)
        plan.add(Attempt(failed(UNIT_TREE, TREE_PARITY, run, index % 8)))
        plan.extra.append("ckpt_tag_flip %d %d %d %d" % (number, at, run, index % 8))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a line bit of the payload tag is flipped in a stored entry of cell 2, "
                           "in the fresh and in the resumed job, and each TREE_PARITY record "
                           "names the run and key slot position of that entry")
    return plan


def case_free_ecc(name, seed):
    plan = PlantedCase(name, seed)

    # Runs long enough that both jobs outgrow the fresh lines and read recycled words
    lengths = [plan.rng.randint(16, 24) for _ in range(4096)]
    plan.merge(random_runs(plan.rng, lengths, 2, u64_key()), 2, u64_key())
    plan.add(Attempt(failed(UNIT_STAGING, FREE_ECC)))
    plan.extra.append("ckpt_free_flip 0 2 4000")
    plan.add(Attempt(GOOD_RECORD))
    plan.extra.append("ckpt_free_flip 1 1 2000")
    plan.counters = {"FREE_CORR": 1}
    plan.case.notes.append("two bits of a recycled free-line list word are flipped after 4000 "
                           "returned lines and end the job with FREE_ECC, then one bit after "
                           "2000 returned lines in the resumed job is corrected, counted in "
                           "FREE_CORR, and the job completes good")
    return plan


def pool_lines(lengths, entry_size):
    """Payload lines a job takes, one for every beat that carries an entry."""
    per_line = 64 // ENTRY_BYTES[entry_size]
    return sum((length + per_line - 1) // per_line for length in lengths)


# Run lengths whose chunks take about 44,000 lines, by entry size
FREE_LENGTHS = {0: (36, 48), 1: (18, 24)}


def free_flip_plan(name, seed, entry_size, after):
    plan = PlantedCase(name, seed)
    low, high = FREE_LENGTHS[entry_size]
    lengths = [plan.rng.randint(low, high) for _ in range(4096)]
    lines = pool_lines(lengths, entry_size)
    if lines < POOL_LINES + after + FREE_MARGIN:
        raise ValueError("%d lines never reach the free-line list word written after %d "
                         "returns" % (lines, after))
    plan.merge(random_runs(plan.rng, lengths, entry_size, u64_key()), entry_size, u64_key())
    return plan, lines


def case_free_ecc_size(name, seed, entry_size, after=4000):
    plan, lines = free_flip_plan(name, seed, entry_size, after)
    plan.add(Attempt(failed(UNIT_STAGING, FREE_ECC)))
    plan.extra.append("ckpt_free_flip 0 2 %d" % after)
    plan.add(Attempt(GOOD_RECORD))
    plan.counters = {"FREE_CORR": 0}
    plan.case.notes.append("two bits of the free-line list word written by return %d are "
                           "flipped in a job of %d-byte entries that takes %d lines, so the "
                           "word is read after the fresh lines are spent and ends the job with "
                           "FREE_ECC, run 0 and offset 0, and the resume is good"
                           % (after, ENTRY_BYTES[entry_size], lines))
    return plan


def case_free_corr_size(name, seed, entry_size, after=2000):
    plan, lines = free_flip_plan(name, seed, entry_size, after)
    plan.add(Attempt(GOOD_RECORD))
    plan.extra.append("ckpt_free_flip 0 1 %d" % after)
    plan.counters = {"FREE_CORR": 1}
    plan.case.notes.append("one bit of the free-line list word written by return %d is "
                           "flipped in a job of %d-byte entries that takes %d lines, so the "
                           "word is read after the fresh lines are spent, corrected and "
                           "counted in FREE_CORR, and the job completes good"
                           % (after, ENTRY_BYTES[entry_size], lines))
    return plan


# Read faults and stops

def case_slverr(name, seed, entry_size=2):
    case = Case(name, seed)
    lengths = [case.rng.randint(4, 12) for _ in range(4096)]
    lengths[2345] = 30
    desc, table = case.add_merge(random_runs(case.rng, lengths, entry_size, u64_key()),
                                 entry_size, u64_key())
    entry_bytes = ENTRY_BYTES[entry_size]
    case.faults.append(Fault("rd_slverr", table[2345][0] + 3 * 4 * entry_bytes, 2))
    case.settings.update(rd_latency=500)
    lines = 4 * entry_bytes // 64
    case.notes.append("SLVERR on two attempts of chunk 3 of run 2345 of %d-byte entries, whose "
                      "%d payload line%s the burst keeps over its retries"
                      % (entry_bytes, lines, "" if lines == 1 else "s"))
    return case


def case_abort_fill(name, seed, entry_size=2):
    plan = PlantedCase(name, seed)
    lengths = [plan.rng.randint(3, 9) for _ in range(4096)]
    plan.merge(random_runs(plan.rng, lengths, entry_size, u64_key()), entry_size, u64_key())

    # The fill reads 1,024 run-table beats and one chunk of 1, 2 or 4 beats per run
    beats = ABORT_BEATS[entry_size]
    plan.add(Attempt(stopped("abort"), stops=[("abort", "rd_beats", beats)]))
    plan.extra.append("ckpt_stop_reads 0 %d" % ABORT_READS)
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("abort of a 4096-run merge of %d-byte entries after %d read beats, "
                           "during the initial fill with at least %d chunk bursts and their "
                           "payload lines in flight, then a resume that must find every "
                           "payload line back in the pool"
                           % (ENTRY_BYTES[entry_size], beats, ABORT_READS))
    return plan


def case_stale_late(name, seed):
    case = Case(name, seed)
    lengths = [case.rng.randint(5, 20) for _ in range(64)]
    desc, table = case.add_merge(random_runs(case.rng, lengths, 2, u64_key()), 2, u64_key())
    case.faults.append(Fault("rd_noresp", table[9][0] + 256))
    lengths = [case.rng.randint(1, 8) for _ in range(4096)]
    desc, table = case.add_merge(random_runs(case.rng, lengths, 2, u64_key()), 2, u64_key())
    case.timeout = LATE_TIMEOUT
    case.settings.update(rd_late=LATE_CYCLES)

    # The late beats must come after job 1 reads its run data and before its record
    low = min(base for base, length, _ in table if length)
    high = max(base + length * ENTRY_BYTES[2] for base, length, _ in table if length)
    case.checks.append("late_window %012x %012x %012x" % (low, high, case.rings.cq_base + 64))
    case.notes.append("chunk 1 of run 9 answers %d cycles after its AR, after the timeout has "
                      "ended its job and while the next job of 4096 runs fills, and the "
                      "testbench checks that its beats are taken after job 1's first run "
                      "data AR and before job 1's record, and counted in RD_STRAY"
                      % LATE_CYCLES)
    return case


SMALL = {"pool_slverr_16b": lambda name: case_slverr(name, 713, 0),
         "pool_slverr_32b": lambda name: case_slverr(name, 714, 1),
         "pool_slverr_64b": lambda name: case_slverr(name, 711),
         "pool_stale_late": lambda name: case_stale_late(name, 712)}
for label, size in SIZES:
    SMALL["pool_equal_" + label] = lambda name, size=size: case_equal(name, size, 720 + size)
    SMALL["pool_presorted_" + label] = lambda name, size=size: case_presorted(name, size, 723 + size)
    SMALL["pool_split_" + label] = lambda name, size=size: case_split(name, size, 726 + size)
    SMALL["pool_len1_len5_" + label] = lambda name, size=size: case_len1_len5(name, size, 729 + size)

PLANS = {"pool_resume_16b": lambda name: case_resume(name, 0, 741),
         "pool_resume_32b": lambda name: case_resume(name, 1, 748),
         "pool_resume_64b": lambda name: case_resume(name, 2, 742),
         "pool_resume_seed_16b": lambda name: case_resume_seed(name, 0, 749),
         "pool_resume_seed_32b": lambda name: case_resume_seed(name, 1, 757),
         "pool_resume_seed_64b": lambda name: case_resume_seed(name, 2, 750),
         "pool_offsets_pay": lambda name: case_offsets_pay(name, 1, 743),
         "pool_offsets_pay_16b": lambda name: case_offsets_pay(name, 0, 751),
         "pool_offsets_pay_64b": lambda name: case_offsets_pay(name, 2, 752),
         "pool_offsets_order": lambda name: case_offsets_order(name, 1, 744),
         "pool_offsets_order_16b": lambda name: case_offsets_order(name, 0, 753),
         "pool_abort_fill": lambda name: case_abort_fill(name, 745),
         "pool_abort_fill_16b": lambda name: case_abort_fill(name, 758, 0),
         "pool_abort_fill_32b": lambda name: case_abort_fill(name, 759, 1),
         "pool_tag_flip": lambda name: case_tag_flip(name, 746),
         "pool_tag_flip_16b": lambda name: case_tag_flip(name, 755, 0),
         "pool_tag_flip_64b": lambda name: case_tag_flip(name, 756, 2),
         "pool_free_ecc": lambda name: case_free_ecc(name, 747),
         "pool_free_ecc_16b": lambda name: case_free_ecc_size(name, 760, 0),
         "pool_free_ecc_32b": lambda name: case_free_ecc_size(name, 761, 1),
         "pool_free_corr_16b": lambda name: case_free_corr_size(name, 762, 0),
         "pool_free_corr_32b": lambda name: case_free_corr_size(name, 763, 1)}

LARGE = {"perf_4096x32b": lambda name: case_perf(name, 1, 303)}


def cases():
    return dict(SMALL, **PLANS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cases-pool")
    parser.add_argument("--large", action="store_true", help="write the 32-byte rate case")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    args = parser.parse_args()

    # Name this generator in every job.txt it writes
    gen_cases.GENERATOR = GENERATOR
    write_cases(LARGE if args.large else cases(), args.only, args.out)
    return 0


def write_cases(table, names, out):
    """Write the named cases of table, or all of them, each into its folder below out."""
    for name in names or list(table):
        if name not in table:
            sys.exit("FAIL unknown case " + name)
        start = time.time()
        case = table[name](name)
        path = os.path.join(out, name)
        if isinstance(case, CkptCase):
            case.write(path)
            name_generator(path, GENERATOR)
            entries = len(case.result.merged)
        else:
            results = case.write(path, Options())
            entries = sum(len(result.order) for result in results)
        print("cases: %-22s %7d entries  %.1f s" % (name, entries, time.time() - start),
              flush=True)


if __name__ == "__main__":
    sys.exit(main())
