#!/usr/bin/env python3
# Read-port and payload pool stress cases

import argparse
import os
import sys
import time

import gen_cases
from gen_cases import Case, random_runs, u64_key
from gen_pool_cases import keyed_run
from model import ENTRY_BYTES, Fault, Options

GENERATOR = "python3 dv/model/gen_stress_cases.py"
SIZES = (("16b", 0), ("32b", 1), ("64b", 2))
RD_IDS = 128

# Pool figures of the full-size build, from the staging pool table
POOL_LINES = 32768
E_LINES = 9824
RUNS = 4096

# Output W beats accepted in this share of cycles, so the tree pops far slower
# than the read side lands chunks
POOL_W_READY_PCT = 25


class StressCase(Case):
    """A case whose output is slowed, so its watchdog allows for the slower drain."""

    def __init__(self, name, seed, slow=1):
        super().__init__(name, seed)
        self.slow = slow

    def max_cycles(self, results):
        cycles = super().max_cycles(results)
        return cycles + (self.slow - 1) * 4 * sum(len(result.order) for result in results)


def chunk_addr(table, run, chunk, entry_size):
    return table[run][0] + chunk * 4 * ENTRY_BYTES[entry_size]


def admission_peak(entry_size):
    """Largest admission count of the full-size build, every run charged two chunks."""
    lines = ENTRY_BYTES[entry_size] // 16
    return E_LINES + lines * 2 * RUNS, lines


# Payload pool at its admission limit

def case_pool_limit(name, entry_size, seed):
    case = StressCase(name, seed, slow=100 // POOL_W_READY_PCT)

    # Every key of an even run lies below every key of an odd run. The tree fill
    # and the output then pop only even runs, which are long enough to stay charged,
    # while the odd runs keep both chunks charged in full once their second chunks
    # have been read in spare read slots.
    runs = []
    for run in range(RUNS):
        top = (run % 2) << 63
        length = case.rng.randint(5, 8) if run % 2 else case.rng.randint(16, 24)
        keys = sorted(top | case.rng.getrandbits(63) for _ in range(length))
        runs.append(keyed_run(case.rng, keys, entry_size))
    case.add_merge(runs, entry_size, u64_key())
    case.settings.update(rd_latency=500, w_ready_pct=POOL_W_READY_PCT)
    peak, lines = admission_peak(entry_size)
    reach = ("so the admission count passes the pool of %d lines once about %d runs hold a "
             "second chunk" % (POOL_LINES, (POOL_LINES - E_LINES - lines * RUNS) // lines)
             if peak > POOL_LINES else
             "and the admission count can reach at most %d of the %d lines, so the room check "
             "never refuses" % (peak, POOL_LINES))
    case.notes.append("4096 runs of %d-byte entries, even runs of 16 to 24 entries with every "
                      "key below every key of the odd runs of 5 to 8 entries, 500-cycle read "
                      "latency and output W beats accepted in %d%% of cycles, %s"
                      % (ENTRY_BYTES[entry_size], POOL_W_READY_PCT, reach))
    return case


# Read IDs

def case_ids_all(name, entry_size, seed):
    case = Case(name, seed)
    lengths = [case.rng.randint(1, 12) for _ in range(1024)]
    case.add_merge(random_runs(case.rng, lengths, entry_size, u64_key()), entry_size, u64_key())
    case.settings.update(rd_latency=500)

    # The 1,024 first chunks outnumber the IDs eightfold, so an ID that returns
    # during the fill finds a burst waiting for it
    case.checks += ["expect_rd_ids_peak %d" % RD_IDS, "expect_rd_reuse_next 100"]
    case.notes.append("1024 runs of 1 to 12 %d-byte entries at 500-cycle latency keep all 128 "
                      "read IDs in flight during the fill, and an ID must be presented again "
                      "in the cycle after its RLAST at least 100 times"
                      % ENTRY_BYTES[entry_size])
    return case


def case_interleave(name, entry_size, seed):
    case = Case(name, seed)
    lengths = [case.rng.randint(1, 24) for _ in range(512)]
    case.add_merge(random_runs(case.rng, lengths, entry_size, u64_key()), entry_size, u64_key())

    # The latency keeps all IDs taken for part of the fill, and only then must a
    # returned ID go out again in the next cycle. At 16 bytes that lasts for a few
    # dozen returns at most, so the floor asks only that it happens.
    case.settings.update(rd_latency=100, rd_latency_jitter=300, rd_interleave=1, rd_gap_pct=10)
    case.checks += ["expect_rd_ids_peak %d" % RD_IDS, "expect_rd_out_of_order 500",
                    "expect_rd_reuse_next 5"]

    # Single-beat chunk bursts cannot interleave, so only 64-byte entries ask for it
    if ENTRY_BYTES[entry_size] == 64:
        case.checks.append("expect_rd_interleaved 200")
    case.notes.append("512 runs of 1 to 24 %d-byte entries, each burst answered 100 to 400 "
                      "cycles after its AR with R beats of the ready bursts interleaved at "
                      "random, so bursts, including two chunks of one run, complete out of "
                      "order" % ENTRY_BYTES[entry_size])
    return case


def case_fast_reuse(name, entry_size, seed):
    case = Case(name, seed)
    lengths = [case.rng.randint(1, 16) for _ in range(512)]
    case.add_merge(random_runs(case.rng, lengths, entry_size, u64_key()), entry_size, u64_key())

    # Answer every burst in the cycle after its AR, so a burst on a just returned ID
    # lands while the last burst's beats are still on their way. Few IDs are taken at
    # once, so a free one is always held ready and the returned ID waits a cycle or two.
    case.settings.update(rd_latency=1, rd_interleave=1, ar_ready_pct=60)
    case.checks += ["expect_rd_out_of_order 1"]
    case.notes.append("512 runs of 1 to 16 %d-byte entries, every read burst answered in the "
                      "cycle after its AR with ready bursts interleaved beat by beat, so the "
                      "lowest IDs return and are reused within a few cycles, and ARREADY "
                      "high in 60%% of cycles" % ENTRY_BYTES[entry_size])
    return case


def case_retry_mid(name, entry_size, seed):
    case = Case(name, seed)
    lengths = [case.rng.randint(5, 20) for _ in range(512)]
    for run in (37, 200, 201, 333, 480):
        lengths[run] = 28
    desc, table = case.add_merge(random_runs(case.rng, lengths, entry_size, u64_key()),
                                 entry_size, u64_key())
    beats = ENTRY_BYTES[entry_size] // 16

    # Middle chunks of several runs, two of one run back to back, and one run's second chunk
    faults = [(37, 3, 1), (200, 2, 2), (200, 3, 1), (201, 4, 2), (333, 1, 2), (480, 5, 1)]
    for number, (run, chunk, attempts) in enumerate(faults):
        addr = chunk_addr(table, run, chunk, entry_size)
        case.faults.append(Fault("rd_slverr", addr, attempts))
        beat = number % 2 + 1 if beats > 2 else 0
        case.checks.append("rd_slverr_beat %012x %d" % (addr, beat))
    case.settings.update(rd_latency=200, rd_latency_jitter=200, rd_interleave=1)
    case.checks += ["expect_rd_out_of_order 200"]
    place = "a middle beat" if beats > 2 else "its only beat"
    case.notes.append("SLVERR on %s of six middle chunk bursts of 512 runs of %d-byte entries, "
                      "once or twice each, two of them chunks 2 and 3 of one run, while bursts "
                      "interleave and complete out of order" % (place, ENTRY_BYTES[entry_size]))
    return case


POOL = {}
for label, size in SIZES:
    POOL["pool_limit_" + label] = lambda name, size=size: case_pool_limit(name, size, 901 + size)

SMALL = {}
for label, size in (("16b", 0), ("64b", 2)):
    SMALL["rd_ids_all_" + label] = lambda name, size=size: case_ids_all(name, size, 911 + size)
    SMALL["rd_interleave_" + label] = lambda name, size=size: case_interleave(name, size,
                                                                              921 + size)
    SMALL["rd_fast_reuse_" + label] = lambda name, size=size: case_fast_reuse(name, size,
                                                                              941 + size)
    SMALL["rd_retry_mid_" + label] = lambda name, size=size: case_retry_mid(name, size,
                                                                            931 + size)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--pool", action="store_true",
                        help="write the 4096-run pool cases instead of the read cases")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    args = parser.parse_args()

    gen_cases.GENERATOR = GENERATOR + (" --pool" if args.pool else "")
    table = POOL if args.pool else SMALL
    for name in args.only or list(table):
        if name not in table:
            sys.exit("FAIL unknown case " + name)
        start = time.time()
        case = table[name](name)
        results = case.write(os.path.join(args.out, name), Options())
        entries = sum(len(result.order) for result in results)
        print("cases: %-22s %7d entries  %.1f s" % (name, entries, time.time() - start),
              flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
