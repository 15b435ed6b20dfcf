#!/usr/bin/env python3
# Idle budget cases of short run formations

import os

from gen_cases import name_generator, u64_key, write_cases
from gen_soak_cases import SoakCase, fixed_timing
from model import (ABORTED, ENTRY_BYTES, FAILED, PREEMPTED, RD_DECERR, RECORD_CKPT_WRITTEN,
                   UNIT_JOB, UNIT_READ, Fault)

GENERATOR = "python3 dv/model/gen_rf_budget_cases.py"
LEVELS = 12

# Memory model of the performance targets
TARGET_SETTINGS = fixed_timing(500, 50)

# Doorbell of each resume after the record of the job before it
RESUME_GAP = 600

STOP_CODES = {"preempt": (PREEMPTED, 0x06), "abort": (ABORTED, 0x05)}


def chunk_leaf(position):
    """Leaf that a chunk of the first tile is loaded into, which a read fault reports as its run."""
    tile_entries = 1 << (LEVELS + 1)
    half = 1 << (LEVELS - 1)
    return (position // tile_entries % 2) * half + position % tile_entries // 4


class BudgetCase(SoakCase):
    """Short run formations, each stopped once after its first input read and then resumed."""

    def __init__(self, name, seed):
        super().__init__(LEVELS, seed)
        self.name = name
        self.case.name = name
        self.settings = dict(TARGET_SETTINGS)
        self.fixed = True
        self.judged = []
        self.stories = []

    def add_chain(self, count, entry_size):
        return self.append_runform(count, entry_size, u64_key())

    def judge_next(self):
        self.judged.append(len(self.attempts))

    def decerr(self, count, entry_size, chunk):
        chain, desc = self.add_chain(count, entry_size)
        position = 4 * chunk
        addr = desc.src_addr + position * ENTRY_BYTES[entry_size]
        self.judge_next()
        self.attempts.append({"chain": chain, "gap": 0, "fault": Fault("rd_decerr", addr),
                              "expect": (FAILED, UNIT_READ, RD_DECERR, chunk_leaf(position), 0,
                                         RECORD_CKPT_WRITTEN)})
        self.attempts.append({"chain": chain, "gap": RESUME_GAP})
        self.stories.append("%d entries with DECERR on the chunk of entries %d to %d"
                            % (count, position, min(position + 4, count) - 1))

    def stop(self, count, entry_size, kind, distance):
        chain, _ = self.add_chain(count, entry_size)
        status, code = STOP_CODES[kind]
        self.judge_next()
        self.attempts.append({"chain": chain, "gap": 0 if not self.attempts else RESUME_GAP,
                              "stop": (kind, "chunk_ar", distance),
                              "expect": (status, UNIT_JOB, code, 0, 0, RECORD_CKPT_WRITTEN)})
        self.attempts.append({"chain": chain, "gap": RESUME_GAP})
        self.stories.append("%d entries with %s %d cycles after the first input AR"
                            % (count, kind.upper(), distance))

    def write(self, out_dir):
        entry_bytes = sorted({ENTRY_BYTES[chain["desc"].entry_size] for chain in self.chains})
        super().write(out_dir)
        path = os.path.join(out_dir, "job.txt")
        with open(path) as handle:
            lines = handle.read().rstrip("\n").split("\n")
        lines += ["idle_budget %d" % number for number in self.judged]
        lines.append("notes run formations of %s-byte entries at LEVELS %d, reads answered 500 "
                     "cycles after AR and B 50 cycles after the last W beat: %s. Each stopped "
                     "job must write its checkpoint and records and read STATUS.BUSY clear "
                     "within 4096 cycles of its last AXI response, and its resume must give "
                     "the output, run table and record totals of the uninterrupted job"
                     % (" and ".join(str(size) for size in entry_bytes), LEVELS,
                        "; ".join(self.stories)))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        name_generator(out_dir, GENERATOR)


# Committed cases

def decerr_case(count, chunk, seed):
    def build(name):
        plan = BudgetCase(name, seed)
        plan.decerr(count, 1, chunk)
        return plan
    return build


def stop_case(count, kind, distance, seed):
    def build(name):
        plan = BudgetCase(name, seed)
        plan.stop(count, 1, kind, distance)
        return plan
    return build


CASES = {
    "rf_budget_decerr_2": decerr_case(2, 0, 1401),
    "rf_budget_decerr_16": decerr_case(16, 3, 1402),
    "rf_budget_decerr_62": decerr_case(62, 1, 1403),
    "rf_budget_preempt_2": stop_case(2, "preempt", 100, 1404),
    "rf_budget_preempt_16": stop_case(16, "preempt", 300, 1405),
    "rf_budget_preempt_62": stop_case(62, "preempt", 600, 1406),
    "rf_budget_abort_16": stop_case(16, "abort", 200, 1407),
}


# Probe over sizes and stop distances, run outside make test by make probe-rf-budget

PROBE_SIZES = (2, 3, 5, 8, 15, 16, 17, 31, 32, 33, 48, 62)
PROBE_DISTANCES = range(0, 601, 50)


def probe_cases():
    cases = {}
    for index, count in enumerate(PROBE_SIZES):
        def build(name, index=index, count=count):
            plan = BudgetCase(name, 1500 + index)
            for step, distance in enumerate(PROBE_DISTANCES):
                kind = "preempt" if step % 2 == 0 else "abort"
                plan.stop(count, (index + step) % 3, kind, distance)
            return plan
        cases["probe_rf_budget_%d" % count] = build
    return cases


def write_case(plan, out_dir):
    plan.write(out_dir)
    return "%-24s %3d jobs" % (os.path.basename(out_dir), len(plan.attempts))


def main():
    write_cases(CASES, write_case, probe=probe_cases)


if __name__ == "__main__":
    main()
