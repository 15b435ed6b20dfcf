#!/usr/bin/env python3
# Error and recovery case generator

import argparse
import sys

import gen_cases
import gen_pool_cases
from gen_cases import random_runs, u64_key
from gen_ckpt import (GOOD_RECORD, KEY_ECC, PAY_ECC, TREE_PARITY, TREE_TABLE, UNIT_STAGING,
                      UNIT_TREE, Attempt, failed, max_key_tail)
from gen_fcst_cases import FCST_PARITY, PLANT_RUN
from gen_pool_cases import FREE_ECC, POOL_LINES, PlantedCase, keyed_run, pool_lines
from model import ENTRY_BYTES

GENERATOR = "python3 dv/model/gen_error_cases.py"
SIZES = (("64b", 2), ("16b", 0))
LEVELS = 12
OUT_BURST = 256

# Counter addresses of the interface specification
ECC_PAY_CORR = 0x100
ECC_PAY_UNCORR = 0x104
ECC_KEY_CORR = 0x108
ECC_KEY_UNCORR = 0x10C
TREE_PARITY_COUNT = 0x144
TREE_TABLE_COUNT = 0x150
JOBS_DONE = 0x180
JOBS_FAILED = 0x184

# Run with a plateau of equal keys at the median of the output. Its entries below the
# plateau lie under every other key, so they leave the tree first.
PLATEAU_RUN = 12
PLATEAU_LENGTH = 40
PLATEAU_START = 32
TARGET_INDEX = 37

# Even run of the leaf pair whose arrival-table read is planted
TABLE_RUN = 36

# Returned lines before the planted free-line list word, and the margin behind it
FREE_AFTER = 1000
FREE_MARGIN = 1000
FREE_LENGTHS = {2: (9, 11), 0: (33, 36)}


def plateau_plan(name, seed, entry_size):
    plan = PlantedCase(name, seed)
    lengths = [plan.rng.randint(20, 40) for _ in range(64)]
    lengths[PLATEAU_RUN] = PLATEAU_LENGTH
    runs = random_runs(plan.rng, lengths, entry_size, u64_key())

    # Take the plateau key from the middle of every other key
    others = sorted(int.from_bytes(entry[:8], "little")
                    for run, entries in enumerate(runs) if run != PLATEAU_RUN
                    for entry in entries)
    middle = others[len(others) // 2]
    keys = list(range(PLATEAU_START)) + [middle] * (PLATEAU_LENGTH - PLATEAU_START)
    runs[PLATEAU_RUN] = keyed_run(plan.rng, keys, entry_size)
    plan.merge(runs, entry_size, u64_key())
    return plan


def position_of(plan, run, index):
    for position, (_, entry_run, entry_index, _) in enumerate(plan.result.merged):
        if (entry_run, entry_index) == (run, index):
            return position
    raise ValueError("entry %d of run %d is not in the output" % (index, run))


def burst_of(plan, run, index):
    return position_of(plan, run, index) * plan.entry_bytes // OUT_BURST * OUT_BURST


def rerun(plan, counters):
    """Run the same merge again on the block, with its output area scrubbed first."""
    plan.add(Attempt(GOOD_RECORD, fresh=True))
    plan.extra.append("ckpt_scrub 1")
    counters = dict(counters)
    counters.update({JOBS_DONE: 1, JOBS_FAILED: 1})
    plan.extra += ["expect_counter %03x %d" % item for item in sorted(counters.items())]


def case_pay_ecc(name, seed, entry_size):
    plan = plateau_plan(name, seed, entry_size)
    chunk = TARGET_INDEX // 4
    flip = (plan.table[PLATEAU_RUN][0] + chunk * 4 * plan.entry_bytes, PLATEAU_RUN, TARGET_INDEX)
    plan.add(Attempt(failed(UNIT_STAGING, PAY_ECC, PLATEAU_RUN, TARGET_INDEX), pay_flip=flip))
    stop = burst_of(plan, PLATEAU_RUN, TARGET_INDEX)
    plan.extra.append("ckpt_write_stop 0 %d" % stop)
    rerun(plan, {ECC_PAY_UNCORR: 1, ECC_PAY_CORR: 0})
    plan.case.notes.append(
        "two bits flip in the staged payload of entry %d of run %d, which leaves at output "
        "entry %d of %d, so the job fails with PAY_ECC naming that entry and issues no output "
        "burst from offset %d on, then the same merge runs clean over a scrubbed output area"
        % (TARGET_INDEX, PLATEAU_RUN, position_of(plan, PLATEAU_RUN, TARGET_INDEX),
           len(plan.result.merged), stop))
    return plan


def case_key_ecc(name, seed, entry_size):
    plan = plateau_plan(name, seed, entry_size)
    chunk = TARGET_INDEX // 4
    flip = (plan.table[PLATEAU_RUN][0] + chunk * 4 * plan.entry_bytes, PLATEAU_RUN, TARGET_INDEX)
    plan.add(Attempt(failed(UNIT_TREE, KEY_ECC, PLATEAU_RUN, TARGET_INDEX), key_flip=flip))
    rerun(plan, {ECC_KEY_UNCORR: 1, ECC_KEY_CORR: 0})
    plan.case.notes.append(
        "two bits flip in the key slot of entry %d of run %d, which leaves at output entry %d "
        "of %d, so the job fails with KEY_ECC naming that entry, then the same merge runs "
        "clean over a scrubbed output area. The output after a key fault is not bounded, "
        "because the specification does not say whether the entry is written."
        % (TARGET_INDEX, PLATEAU_RUN, position_of(plan, PLATEAU_RUN, TARGET_INDEX),
           len(plan.result.merged)))
    return plan


def case_tree_parity(name, seed, entry_size):
    plan = plateau_plan(name, seed, entry_size)
    position = TARGET_INDEX % 8

    # Entries of the run at the same key slot position below the plateau leave the tree
    # in the first few hundred entries, long before the flip is armed
    armed = plan.out_at(0.3)
    plan.add(Attempt(failed(UNIT_TREE, TREE_PARITY, PLATEAU_RUN, position),
                     parity_flip=(armed, PLATEAU_RUN, position)))
    stop = burst_of(plan, PLATEAU_RUN, TARGET_INDEX)
    plan.extra.append("ckpt_write_stop 0 %d" % stop)
    rerun(plan, {TREE_PARITY_COUNT: 1})
    plan.case.notes.append(
        "the parity bit of entry %d of run %d flips in the cell 2 store once the output passes "
        "offset %d, so the job fails with TREE_PARITY naming the run and key slot position %d "
        "and issues no output burst from offset %d on, then the same merge runs clean over a "
        "scrubbed output area" % (TARGET_INDEX, PLATEAU_RUN, armed, position, stop))
    return plan


def case_tree_table(name, seed, entry_size):
    plan = PlantedCase(name, seed)
    lengths = [plan.rng.randint(20, 40) for _ in range(64)]

    # Leave the odd run of the pair empty, so the record can only name the even one
    lengths[TABLE_RUN + 1] = 0
    runs = random_runs(plan.rng, lengths, entry_size, u64_key())
    max_key_tail(runs, TABLE_RUN, u64_key())
    plan.merge(runs, entry_size, u64_key())
    armed = plan.out_at(0.3)
    plan.add(Attempt(failed(UNIT_TREE, TREE_TABLE, TABLE_RUN, LEVELS),
                     tree_flip=(armed, TABLE_RUN)))
    rerun(plan, {TREE_TABLE_COUNT: 1})
    plan.case.notes.append(
        "a parity error in the first leaf arrival-table read of runs %d and %d (empty) once "
        "the output passes offset %d ends the job with TREE_TABLE, run %d and offset %d, then "
        "the same merge runs clean over a scrubbed output area"
        % (TABLE_RUN, TABLE_RUN + 1, armed, TABLE_RUN, LEVELS))
    return plan


def case_free_ecc(name, seed, entry_size):
    plan = PlantedCase(name, seed)
    low, high = FREE_LENGTHS[entry_size]
    lengths = [plan.rng.randint(low, high) for _ in range(4096)]
    lines = pool_lines(lengths, entry_size)
    if lines < POOL_LINES + FREE_AFTER + FREE_MARGIN:
        raise ValueError("%d lines never reach the planted free-line list word" % lines)
    plan.merge(random_runs(plan.rng, lengths, entry_size, u64_key()), entry_size, u64_key())
    plan.add(Attempt(failed(UNIT_STAGING, FREE_ECC)))
    plan.extra.append("ckpt_free_flip 0 2 %d" % FREE_AFTER)
    rerun(plan, {})
    plan.case.notes.append(
        "two bits flip in the free-line list word written by return %d in a job of %d-byte "
        "entries that takes %d lines, so the job fails with FREE_ECC, run 0 and offset 0 once "
        "the fresh lines are spent, then the same merge runs clean over a scrubbed output area "
        "and must find every line in the pool" % (FREE_AFTER, ENTRY_BYTES[entry_size], lines))
    return plan


def case_fcst_parity(name, seed, entry_size):
    plan = PlantedCase(name, seed)

    # Runs 16, 32 and 48 away share the planted node word or its sibling
    lengths = [plan.rng.randint(12, 20) for _ in range(4096)]
    lengths[PLANT_RUN ^ 16] = 1
    for run in (PLANT_RUN, PLANT_RUN ^ 32, PLANT_RUN ^ 48):
        lengths[run] = 200
    plan.merge(random_runs(plan.rng, lengths, entry_size, u64_key()), entry_size, u64_key())
    plan.case.settings.update(rd_latency=500)
    armed = plan.out_at(0.3)
    plan.add(Attempt(failed(UNIT_STAGING, FCST_PARITY, PLANT_RUN, 0)))
    plan.extra.append("fcst_node_flip %d %d" % (armed, PLANT_RUN))
    rerun(plan, {})
    plan.case.notes.append(
        "a key bit of the level-1 forecast node word that holds run %d flips after every write "
        "of it once the output passes offset %d, so the job fails with FCST_PARITY naming that "
        "run, then the same merge runs clean over a scrubbed output area" % (PLANT_RUN, armed))
    return plan


KINDS = (("pay_ecc", case_pay_ecc), ("key_ecc", case_key_ecc), ("free_ecc", case_free_ecc),
         ("fcst_parity", case_fcst_parity), ("tree_parity", case_tree_parity),
         ("tree_table", case_tree_table))


def cases():
    table = {}
    for number, (kind, builder) in enumerate(KINDS):
        for label, size in SIZES:
            table["err_%s_%s" % (kind, label)] = (
                lambda name, builder=builder, size=size, seed=900 + 2 * number + (size == 0):
                builder(name, seed, size))
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cases-errors")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    args = parser.parse_args()

    # Name this generator in every job.txt it writes
    gen_cases.GENERATOR = GENERATOR
    gen_pool_cases.GENERATOR = GENERATOR
    gen_pool_cases.write_cases(cases(), args.only, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
