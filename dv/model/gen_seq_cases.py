#!/usr/bin/env python3
# Job sequence case generator

from gen_cases import Case, random_runs, u64_key, write_cases
from model import Fault, Options

GENERATOR = "python3 dv/model/gen_seq_cases.py"

# Doorbell gaps after the previous completion record that cover the end of the
# table sweeps at LEVELS 12
SWEEP_FIRST = 4000
SWEEP_LAST = 4150

STRAY_JOBS = 64
STRAY_EVERY = 8
STRAY_GAP_MAX = 4500


class SeqCase(Case):
    generator = GENERATOR

    def __init__(self, name, seed, ring_sizes=(4, 4, 4), watchdog=None):
        super().__init__(name, seed, ring_sizes)
        self.watchdog = watchdog

    def max_cycles(self, results):
        return self.watchdog or super().max_cycles(results)

    def doorbell(self, job, gap):
        self.checks.append("seq_doorbell %d %d" % (job, gap))

    def finish(self, jobs):
        self.checks.insert(0, "seq_jobs %d" % jobs)


def small_merge(case, table=None):
    """Four runs of eight 16-byte entries on one unsigned 8-byte key."""
    cols = u64_key()
    runs = None if table else random_runs(case.rng, [8] * 4, 0, cols)
    return case.add_merge(runs, 0, cols, table=table)


def case_doorbell_sweep(name):
    case = SeqCase(name, 501, ring_sizes=(9, 9, 4))
    _, table = small_merge(case)
    case.doorbell(0, 0)
    for job, gap in enumerate(range(SWEEP_FIRST, SWEEP_LAST + 1), start=1):
        small_merge(case, table)
        case.doorbell(job, gap)
    case.finish(len(case.jobs))
    case.settings.update(rd_latency=20, b_latency=10)
    case.notes.append("the same merge of 4 runs of 8 entries submitted again %d to %d cycles "
                      "after the B handshake of the previous completion record"
                      % (SWEEP_FIRST, SWEEP_LAST))
    return case


def case_doorbell_strays(name):
    case = SeqCase(name, 502, ring_sizes=(7, 7, 4))
    _, table = small_merge(case)
    case.doorbell(0, 0)
    for job in range(1, STRAY_JOBS):
        small_merge(case, table)
        case.doorbell(job, case.rng.randint(0, STRAY_GAP_MAX))
    case.finish(len(case.jobs))
    case.settings.update(rd_latency=20, b_latency=10, rd_stray_every=STRAY_EVERY)
    case.notes.append("%d merges with random doorbell gaps and an R beat on an ID that is not "
                      "outstanding about once in %d cycles" % (STRAY_JOBS, STRAY_EVERY))
    return case


def case_desc_timeout_reset(name, timeout):
    case = SeqCase(name, 503, watchdog=20_000)
    small_merge(case)
    slot = case.rings.sq_base
    case.faults.append(Fault("rd_noresp", slot))
    case.timeout = timeout
    case.doorbell(0, 0)
    case.checks.append("seq_rd_timeout 0 %012x" % slot)
    case.finish(1)
    case.settings.update(rd_latency=20, b_latency=10)
    case.notes.append("TIMEOUT %d is written after reset and the first descriptor read is "
                      "never answered" % timeout)
    return case


def case_desc_timeout_stale(name, timeout):
    case = SeqCase(name, 504, watchdog=20_000)
    small_merge(case)
    small_merge(case)
    slot = case.rings.sq_base + 64
    case.faults.append(Fault("rd_noresp", slot))
    case.timeout = timeout // 2
    case.doorbell(0, 0)
    case.doorbell(1, 200)
    case.checks.append("seq_timeout 1 %d" % timeout)
    case.checks.append("seq_rd_timeout 1 %012x" % slot)
    case.finish(2)
    case.settings.update(rd_latency=20, b_latency=10)
    case.notes.append("job 0 runs with TIMEOUT %d, then TIMEOUT %d is written and the "
                      "descriptor read of job 1 is never answered" % (timeout // 2, timeout))
    return case


def case_budget_decerr(name, on_chunk):
    case = SeqCase(name, 505 + on_chunk)
    cols = u64_key()
    for job in range(2):
        lengths = [case.rng.randint(4, 40) for _ in range(8)]
        desc, table = case.add_merge(random_runs(case.rng, lengths, 0, cols), 0, cols)
    case.faults.append(Fault("rd_decerr", table[0][0] if on_chunk else desc.src_addr))
    case.doorbell(0, 0)
    case.checks.append("seq_budget 1")
    case.finish(2)
    case.settings.update(rd_latency=500, b_latency=500)
    case.notes.append("two merges of 8 runs behind one doorbell, DECERR on the %s of job 1"
                      % ("first chunk of run 0" if on_chunk else "run-table read"))
    return case


CASES = {
    "doorbell_sweep": case_doorbell_sweep,
    "doorbell_strays": case_doorbell_strays,
    "desc_timeout_reset_300": lambda name: case_desc_timeout_reset(name, 300),
    "desc_timeout_reset_1500": lambda name: case_desc_timeout_reset(name, 1500),
    "desc_timeout_stale": lambda name: case_desc_timeout_stale(name, 2000),
    "budget_table_decerr": lambda name: case_budget_decerr(name, 0),
    "budget_chunk_decerr": lambda name: case_budget_decerr(name, 1),
}


def write_case(case, out_dir):
    results = case.write(out_dir, Options())
    good = sum(result.good for result in results)
    return "%-24s %3d jobs (%d good) " % (case.name, len(results), good)


def main():
    write_cases(CASES, write_case)


if __name__ == "__main__":
    main()
