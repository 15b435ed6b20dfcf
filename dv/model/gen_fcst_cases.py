#!/usr/bin/env python3
# Forecast order case generator

import argparse
import sys

import gen_cases
import gen_pool_cases
from gen_cases import Case, random_runs, tagged_run, u64_key
from gen_ckpt import GOOD_RECORD, UNIT_STAGING, Attempt, failed, stopped
from gen_pool_cases import PlantedCase, keyed_run
from model import ENTRY_BYTES, Fault

GENERATOR = "python3 dv/model/gen_fcst_cases.py"
ENTRY_64B = 2
CHUNK_BYTES = 4 * ENTRY_BYTES[ENTRY_64B]

# Limit of a run drained alone, two chunks of four entries per round trip from the free of a
# key half to its next chunk's keys in the leaf. The stage counts are those that
# doc/staging.rst takes from the pages: raise queue, replay and group minimum at LEVELS 12,
# pick, pick-ahead entry, AR register, read latency, four beats, normalizer and key slot write.
# The limit is also the floor, so a run held to one chunk in flight fails.
DRAIN_ROUND_TRIP = 8 + (2 * (12 - 4) + 7) + 3 + 0 + 1 + 500 + 3 + 3 + 2
DRAIN_LIMIT = 8 / DRAIN_ROUND_TRIP
DRAIN_RUNS = 6
DRAIN_LENGTH = 96

# A lone run also waits for the pops of its chunk's four keys before the free, which
# doc/staging.rst gives as 27 cycles, so it gets 8 entries per 589 cycles. Its floor is that
# of the pool drain cases.
LONE_ROUND_TRIP = 589
LONE_LIMIT = 8 / LONE_ROUND_TRIP
LONE_FLOOR = 0.012
ENTRY_16B = 0

# Stops wait until this many read beats have landed and every ARID is taken. The fill
# reads 1,024 run-table beats and then the first chunks of 4,096 runs.
FILL_BEATS = 6000
STEADY_FRACTION = 0.5

# A burst counts as fetched in steady state when this many ARIDs are taken at its AR
BUSY_IDS = 120

FCST_PARITY = 0x24

# Run whose level-1 forecast node word is planted. Runs 16 and 32 away share its node
# and its sibling node, and long siblings replay often enough to read the flipped word.
PLANT_RUN = 1717


# Random merges over fewer runs

def case_random(name, runs, length, seed):
    case = Case(name, seed)
    lengths = [case.rng.randint(length - length // 8, length + length // 8) for _ in range(runs)]
    case.add_merge(random_runs(case.rng, lengths, ENTRY_64B, u64_key()), ENTRY_64B, u64_key())
    case.settings.update(rd_latency=500)
    case.checks.append("report_window_rate")
    case.notes.append("%d runs of about %d random 8-byte keys, 64-byte entries, %d entries, "
                      "window rate reported with no target" % (runs, length, sum(lengths)))
    return case


# Runs drained alone

def drain_lengths(rng):
    return [rng.randint(1, 4) for _ in range(4096 - DRAIN_RUNS)] + [DRAIN_LENGTH] * DRAIN_RUNS


def drain_check(case):
    case.settings.update(rd_latency=500)
    case.checks.append("measure_tail_rate %d %.6f %.6f" % (DRAIN_RUNS * DRAIN_LENGTH, DRAIN_LIMIT,
                                                          DRAIN_LIMIT))


def case_equal(name, seed):
    case = Case(name, seed)
    runs = [tagged_run(case.rng, run, length, ENTRY_64B, 0x0FED_CBA9_8765_4321)
            for run, length in enumerate(drain_lengths(case.rng))]
    case.add_merge(runs, ENTRY_64B, u64_key())
    drain_check(case)
    case.notes.append("every key equal across 4096 runs of 64-byte entries, the last %d runs "
                      "hold %d entries each and are drained alone" % (DRAIN_RUNS, DRAIN_LENGTH))
    return case


def case_presorted(name, seed):
    case = Case(name, seed)
    runs = []
    for run, length in enumerate(drain_lengths(case.rng)):
        keys = sorted((run << 40) | case.rng.getrandbits(32) for _ in range(length))
        runs.append(keyed_run(case.rng, keys, ENTRY_64B))
    case.add_merge(runs, ENTRY_64B, u64_key())
    drain_check(case)
    case.notes.append("presorted disjoint runs of 64-byte entries, every key of run r above "
                      "every key of run r-1, the last %d runs hold %d entries each"
                      % (DRAIN_RUNS, DRAIN_LENGTH))
    return case


def case_lone(name, seed, entry_size, length, tail):
    case = Case(name, seed)
    lengths = [4] * 4095 + [length]
    runs = [tagged_run(case.rng, run, count, entry_size, 0x0FED_CBA9_8765_4321)
            for run, count in enumerate(lengths)]
    case.add_merge(runs, entry_size, u64_key())
    case.settings.update(rd_latency=500)
    case.checks.append("measure_tail_rate %d %.6f %.6f" % (tail, LONE_LIMIT, LONE_FLOOR))
    case.notes.append("every key equal, 4095 runs of 4 %d-byte entries and then one run of %d "
                      "that is drained alone, tail rate over its last %d entries"
                      % (ENTRY_BYTES[entry_size], length, tail))
    return case


# Stops with every ARID taken

def stop_merge(plan):
    lengths = [plan.rng.randint(12, 20) for _ in range(4096)]
    plan.merge(random_runs(plan.rng, lengths, ENTRY_64B, u64_key()), ENTRY_64B, u64_key())
    plan.case.settings.update(rd_latency=500)
    return sum(lengths) * ENTRY_BYTES[ENTRY_64B] // 64


def case_stop(name, seed, kind, phase):
    plan = PlantedCase(name, seed)
    beats = stop_merge(plan)
    after = FILL_BEATS if phase == "fill" else int(1024 + beats * STEADY_FRACTION)
    if kind == "reset":
        plan.add(Attempt(None, stops=[("reset", "ids_full", after)]))
        follow = "the same merge again from the start"
    else:
        plan.add(Attempt(stopped(kind), stops=[(kind, "ids_full", after)]))
        follow = "a resume from its checkpoint"
    plan.add(Attempt(GOOD_RECORD))
    where = "the initial fill" if phase == "fill" else "steady state"
    plan.case.notes.append("%s of a 4096-run merge of 64-byte entries in %s, once %d read beats "
                           "have landed and every ARID is taken, then %s" % (kind, where, after,
                                                                           follow))
    return plan


# Read errors with every ARID taken

def case_slverr(name, seed, attempts):
    case = Case(name, seed)
    lengths = [case.rng.randint(12, 20) for _ in range(4096)]
    lengths[1717] = 40
    desc, table = case.add_merge(random_runs(case.rng, lengths, ENTRY_64B, u64_key()), ENTRY_64B,
                                 u64_key())

    # Chunk 4 of a run of 40 is fetched well after the fill
    addr = table[1717][0] + 4 * CHUNK_BYTES
    case.faults.append(Fault("rd_slverr", addr, attempts))
    case.settings.update(rd_latency=500)
    case.checks.append("fcst_busy_ar %012x %d" % (addr, BUSY_IDS))
    case.notes.append("SLVERR on %d attempt%s of chunk 4 of run 1717, whose first AR must find "
                      "at least %d ARIDs taken" % (attempts, "s" if attempts > 1 else "",
                                                   BUSY_IDS))
    return case


# Forecast tree fault

def case_node_parity(name, seed):
    plan = PlantedCase(name, seed)
    lengths = [plan.rng.randint(12, 20) for _ in range(4096)]
    lengths[PLANT_RUN ^ 16] = 1
    for run in (PLANT_RUN, PLANT_RUN ^ 32, PLANT_RUN ^ 48):
        lengths[run] = 200
    plan.merge(random_runs(plan.rng, lengths, ENTRY_64B, u64_key()), ENTRY_64B, u64_key())
    plan.case.settings.update(rd_latency=500)
    plan.add(Attempt(failed(UNIT_STAGING, FCST_PARITY, PLANT_RUN, 0)))
    plan.extra.append("fcst_node_flip %d %d" % (plan.out_at(0.3), PLANT_RUN))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a key bit of the level-1 forecast node word that holds run %d is "
                           "flipped after every write of it from 30%% of the output on, so the "
                           "job ends with FCST_PARITY naming that run, then a good resume"
                           % PLANT_RUN)
    return plan


SMALL = {
    "fcst_random_200": lambda name: case_random(name, 200, 400, 801),
    "fcst_random_64": lambda name: case_random(name, 64, 1000, 802),
    "fcst_equal_64b": lambda name: case_equal(name, 803),
    "fcst_presorted_64b": lambda name: case_presorted(name, 804),
    "fcst_lone_64b": lambda name: case_lone(name, 807, ENTRY_64B, 584, 576),
    "fcst_lone_16b": lambda name: case_lone(name, 808, ENTRY_16B, 392, 384),
    "fcst_slverr_x1": lambda name: case_slverr(name, 805, 1),
    "fcst_slverr_x2": lambda name: case_slverr(name, 806, 2),
}
PLANS = {"fcst_node_parity": lambda name: case_node_parity(name, 820)}
for number, (kind, phase) in enumerate([(kind, phase) for kind in ("abort", "preempt", "reset")
                                        for phase in ("fill", "steady")]):
    PLANS["fcst_%s_%s" % (kind, phase)] = (
        lambda name, kind=kind, phase=phase, seed=810 + number: case_stop(name, seed, kind, phase))


def cases():
    return dict(SMALL, **PLANS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cases-fcst")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    args = parser.parse_args()

    # Name this generator in every job.txt it writes
    gen_cases.GENERATOR = GENERATOR
    gen_pool_cases.GENERATOR = GENERATOR
    gen_pool_cases.write_cases(cases(), args.only, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
