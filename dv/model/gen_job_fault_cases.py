#!/usr/bin/env python3
# Resume, run-table and write fault case generator

import dataclasses
import os

from gen_cases import (DATA_STRIDE, name_generator, random_runs, tagged_run, u64_key, unsorted_entries,
                       write_cases)
from gen_ckpt import AREA_B_OFFSET, FULL, GOOD_RECORD, Arm, Attempt, CkptCase, failed, stopped
from gen_runform_cases import RunformCase
from keynorm import BYTES, UNSIGNED, Column
from model import (CKPT_LAST_PAIR, CKPT_VALID, FAILED, MASK64, OUT_BURST, RECORD_CKPT_STANDS,
                   RECORD_CKPT_WRITTEN, RUN_BAD, RUN_ENTRY_BYTES, TILE_ENTRIES, UNIT_JOB,
                   UNIT_WRITE, WR_RESP, WR_TIMEOUT, Checkpoint, Fault, burst_first_entry,
                   checkpoint_bytes, merge_job)

GENERATOR = "python3 dv/model/gen_job_fault_cases.py"
RESP_SLVERR = 2
RESP_DECERR = 3
RESERVED_WORD = 12
CKPT_COUNTS = 0x100


# Resume stopped while its descriptor is fetched

def case_desc_stop(name, seed, kind):
    plan = CkptCase(name, seed)
    cols = u64_key()
    lengths = [plan.rng.randint(20, 60) for _ in range(6)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.case.settings.update(rd_latency=20, b_latency=10)
    plan.case.checks.append("check_reads 1")

    # Preempt once every run has its first chunk read out
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "data_ars", len(lengths))]))
    for distance in range(1, 21):
        plan.add(Attempt(stopped(kind, RECORD_CKPT_STANDS), stops=[(kind, "desc_ar", distance)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a merge of 6 runs is preempted at its first chunk reads, then 20 "
                           "resumes of its checkpoint take CTRL %s 1 to 20 cycles after their "
                           "descriptor AR, before the descriptor has returned. Each must end "
                           "with flag [1] and CKPT_INFO.STANDS, read no run data, and the last "
                           "resume gives the uninterrupted output" % kind.upper())
    return plan


# Resume whose run-table walk finds a bad entry

def case_run_bad(name, seed, runs):
    plan = CkptCase(name, seed)
    cols = u64_key()
    lengths = [plan.rng.randint(30, 60) for _ in range(runs)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.case.settings.update(rd_latency=30, b_latency=10)
    plan.case.checks.append("check_reads 1")
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.4))]))

    # Set the reserved word of run 1 for two resumes, then clear it
    entry = plan.desc.src_addr + RUN_ENTRY_BYTES + RESERVED_WORD
    for mask in (0x01, 0x80):
        plan.add(Attempt(failed(UNIT_JOB, RUN_BAD, 1, flags=RECORD_CKPT_STANDS),
                         pokes=[(entry, mask)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a merge of %d runs is preempted, and two resumes find a nonzero "
                           "reserved word in run-table entry 1. Each must fail with RUN_BAD, "
                           "run 1 and flag [1], and issue no chunk read, neither during its "
                           "walk nor after its records. The last resume is good" % runs)
    return plan


# Resume stopped right after its run-table walk

def case_walk_stop(name, seed, kind):
    plan = CkptCase(name, seed)
    cols = u64_key()
    lengths = [plan.rng.randint(8, 40) for _ in range(8)]
    runs = [tagged_run(plan.rng, run, length, 0, 0x5EED) for run, length in enumerate(lengths)]
    plan.merge(runs, 0, cols)
    plan.case.settings.update(rd_latency=21, rd_latency_jitter=21, b_latency=25)
    plan.case.checks.append("check_reads 1")
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "data_ars", 1)]))

    # A stop that lands after the walk has passed starts the job, which then writes a checkpoint
    for distance in range(4, 13):
        plan.case.checks.append("ckpt_flags_alt %d %d" % (len(plan.attempts),
                                                         RECORD_CKPT_WRITTEN))
        plan.add(Attempt(stopped(kind, RECORD_CKPT_STANDS),
                         stops=[(kind, "table_rlast", distance)]))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a merge of 8 runs with one key throughout is preempted at its "
                           "first chunk read, then 9 resumes take CTRL %s 4 to 12 cycles after "
                           "the last R beat of their run-table walk, with reads answered 21 to "
                           "42 cycles after AR. A resume stopped before its walk passed must "
                           "read no run data, one stopped after its start no chunk presented "
                           "after job.stop, and none may read after its records" % kind.upper())
    return plan


# Resume stopped around the end of its check and its start

SWEEP_ENTRIES = 130
SWEEP_LATENCY = 20
SWEEP_BEFORE = range(15, SWEEP_LATENCY + 1)
SWEEP_AFTER = range(1, 81)


def case_start_stop(name, seed, kind, runs):
    plan = CkptCase(name, seed)

    # Give every resume its own submission and completion slot
    plan.case.rings = dataclasses.replace(plan.case.rings, sq_size=7, cq_size=7)
    cols = [Column(0, UNSIGNED, 4), Column(4, BYTES, 2)]
    lengths = [SWEEP_ENTRIES // runs + plan.rng.randint(-8, 8) for _ in range(runs - 1)]
    lengths.append(SWEEP_ENTRIES - sum(lengths))
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.case.settings.update(rd_latency=SWEEP_LATENCY, b_latency=10)
    plan.case.checks += ["check_reads 1", "check_resume_flags 1"]
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "data_ars", runs)]))

    # The run table fits one beat, so its RLAST comes 20 cycles after its AR. A CTRL write
    # lands at least one cycle after the RLAST it waits for, so the beat's own cycle is
    # taken from the AR.
    for distance in SWEEP_BEFORE:
        plan.add(Attempt(stopped(kind, RECORD_CKPT_STANDS), stops=[(kind, "table_ar", distance)]))
    for distance in SWEEP_AFTER:
        plan.case.checks.append("ckpt_flags_alt %d %d" % (len(plan.attempts),
                                                         RECORD_CKPT_WRITTEN))
        plan.add(Attempt(stopped(kind, RECORD_CKPT_STANDS),
                         stops=[(kind, "table_rlast", distance)]))
    plan.case.checks.append("ckpt_chunk_read %d" % (len(plan.attempts) - 1))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("a merge of %d runs of %s entries of 16 bytes with two key columns is "
                           "preempted at its first chunk reads, then %d resumes of the latest "
                           "checkpoint take CTRL %s %d to %d cycles after the AR of their "
                           "run-table walk and %d to %d cycles after its last R beat, with reads "
                           "answered %d cycles after AR and B 10 cycles after the last W. Each "
                           "record must carry flag [0] or flag [1], CKPT_INFO.STANDS must equal "
                           "flag [1], the last stopped resume must have issued a chunk read, and "
                           "the last resume gives the uninterrupted output"
                           % (runs, "+".join(str(length) for length in lengths),
                              len(SWEEP_BEFORE) + len(SWEEP_AFTER), kind.upper(),
                              SWEEP_BEFORE[0], SWEEP_BEFORE[-1], SWEEP_AFTER[0],
                              SWEEP_AFTER[-1], SWEEP_LATENCY))
    return plan


# Resume stopped once it has started reading chunks

def case_chunk_stop(name, seed, stops):
    plan = CkptCase(name, seed)
    cols = u64_key()
    lengths = [plan.rng.randint(8, 24) for _ in range(200)]
    plan.merge(random_runs(plan.rng, lengths, 0, cols), 0, cols)
    plan.case.settings.update(rd_latency=20, rd_latency_jitter=20, b_latency=10,
                              ar_ready_pct=80)
    plan.case.checks.append("check_reads 1")
    plan.case.checks.append("check_stop_traffic 1")
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.2))]))

    # Every resume passes its check and starts, so each one writes a checkpoint
    for kind, trigger, value in stops:
        if trigger == "out_at":
            value = plan.out_at(value)
        plan.add(Attempt(stopped(kind), stops=[(kind, trigger, value)]))
    plan.add(Attempt(GOOD_RECORD))
    return plan


def chunk_stop_note(plan, moments):
    plan.case.notes.append("a merge of 200 runs of 8 to 24 entries is preempted a fifth of the "
                           "way through its output, then resumes of the latest checkpoint take "
                           "CTRL ABORT and PREEMPT in turn %s. Each must end aborted or "
                           "preempted with flag [0], present no AR once job.stop has been high "
                           "for a cycle and no AR or AW after its completion record, and the "
                           "last resume gives the uninterrupted output" % moments)


def case_chunk_early(name, seed, first, last):
    kinds = ("abort", "preempt")
    stops = [(kinds[distance % 2], "data_ar", distance) for distance in range(first, last + 1)]
    plan = case_chunk_stop(name, seed, stops)
    chunk_stop_note(plan, "%d to %d cycles after the AR handshake of their first chunk read"
                    % (first, last))
    return plan


def case_chunk_late(name, seed):
    distances = (50, 75, 100, 130, 170, 220, 280, 350)
    fractions = (0.5, 0.65, 0.8)
    kinds = ("abort", "preempt")
    stops = [(kinds[index % 2], "data_ar", distance) for index, distance in enumerate(distances)]
    stops += [(kinds[index % 2], "out_at", fraction) for index, fraction in enumerate(fractions)]
    plan = case_chunk_stop(name, seed, stops)
    chunk_stop_note(plan, "%s cycles after the AR handshake of their first chunk read, then "
                    "once their output reaches %s of the stream"
                    % (", ".join(str(distance) for distance in distances),
                       ", ".join("%d%%" % round(100 * fraction) for fraction in fractions)))
    return plan


# Merge of 16 short runs whose write IDs the bench follows

def write_fault_plan(name, seed):
    plan = CkptCase(name, seed)
    cols = [Column(0, UNSIGNED, 4)]
    lengths = [plan.rng.randint(20, 60) for _ in range(16)]
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    plan.case.timeout = 6_000
    plan.case.checks.append("check_write_ids 1")
    return plan


# Output burst faults named by the burst's first entry

def case_out_bursts(name, seed):
    plan = write_fault_plan(name, seed)
    plan.counters = {"WR_TIMEOUT": 1}

    # Hold the last B past TIMEOUT rather than withhold it. The memory model would answer
    # the later bursts of the ID without it, and the time-out would then fall on the final burst.
    faults = [(0.3, "wr_bresp", RESP_SLVERR, WR_RESP), (0.55, "wr_bresp", RESP_DECERR, WR_RESP),
              (0.8, "wr_late", 0, WR_TIMEOUT)]
    for fraction, kind, value, code in faults:
        offset = plan.out_at(fraction)
        run, index = burst_first_entry(plan.result, offset // 256)
        if (run, index) == (0, 0):
            raise ValueError("pick a burst whose first entry is not entry 0 of run 0")
        plan.add(Attempt(failed(UNIT_WRITE, code, run, index),
                         arms=[Arm(kind, plan.desc.out_addr + offset, value)]))
        fault = "B held past TIMEOUT" if kind == "wr_late" else "BRESP %d" % value
        plan.case.notes.append("%s on the output burst at offset %d, whose first entry is "
                               "entry %d of run %d" % (fault, offset, index, run))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("each fault ends its job with the run and entry offset of the "
                           "failed burst's first entry, and the last resume is good")
    return plan


# Checkpoint bursts of a preempted merge that fail

def case_ckpt_bursts(name, seed):
    plan = write_fault_plan(name, seed)
    unwritten = stopped("preempt", flags=0)
    area = plan.desc.ckpt_addr
    last_count = checkpoint_bytes(FULL.levels) - OUT_BURST

    # Fail the header of the original merge, so it has no checkpoint at all
    plan.add(Attempt(unwritten, stops=[("preempt", "out_at", plan.out_at(0.2))],
                     arms=[Arm("wr_bresp", area, RESP_SLVERR)], lost=["ckpt"]))
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "out_at", plan.out_at(0.3))],
                     fresh=True))

    # Resumes of that checkpoint write the other area and fail one count burst there, so the
    # loaded checkpoint still stands
    other = area + AREA_B_OFFSET
    standing = stopped("preempt", flags=RECORD_CKPT_STANDS)
    plan.add(Attempt(standing, stops=[("preempt", "out_at", plan.out_at(0.45))],
                     arms=[Arm("wr_bresp", other + CKPT_COUNTS, RESP_DECERR)], lost=["ckpt"]))
    plan.add(Attempt(standing, stops=[("preempt", "out_at", plan.out_at(0.6))],
                     arms=[Arm("wr_late", other + last_count, 1)], lost=["ckpt"]))
    plan.add(Attempt(GOOD_RECORD))
    plan.counters = {"WR_ERR": 2, "WR_TIMEOUT": 1, "WR_STRAY": 1, "JOBS_DONE": 1,
                     "JOBS_FAILED": 4}
    plan.case.notes.append("a merge of 16 runs is preempted and the B of its checkpoint "
                           "header answers SLVERR. It is submitted again and preempted, and "
                           "two resumes of that checkpoint are preempted with the B of their "
                           "first committed-count burst answered DECERR and the B of their "
                           "last arrived-count burst held past TIMEOUT and released in the "
                           "next job. Each failed checkpoint leaves the record preempted with "
                           "unit 1, run 0, offset 0 and CKPT_WRITTEN uncounted, with flags 0 "
                           "and CKPT_INFO 0 for the merge and flag [1] and CKPT_INFO.STANDS "
                           "for the resumes, whose loaded checkpoint still stands, and the "
                           "next resume loads the checkpoint before it")
    return plan


# Output bursts at run boundaries and record bursts that fail

def case_record_bursts(name, seed):
    plan = write_fault_plan(name, seed)
    rings = plan.case.rings
    per_burst = OUT_BURST // plan.entry_bytes

    # Pick two bursts that begin with entry 0 of a run other than run 0, and the final burst
    bursts = -(-plan.stream_bytes // OUT_BURST)
    starts = [burst for burst in range(1, bursts - 1)
              if burst_first_entry(plan.result, burst)[0] != 0
              and burst_first_entry(plan.result, burst)[1] == 0]
    if len(starts) < 2:
        raise ValueError("the merge needs two bursts that begin a run other than run 0")
    picks = [(starts[0], RESP_SLVERR), (starts[1], RESP_DECERR), (bursts - 1, RESP_DECERR)]

    # Take each record from the model with the fault in place. Every earlier burst shares
    # the ID and is answered OKAY first, so out_count is exactly the entries before the burst.
    for number, (burst, resp) in enumerate(picks):
        addr = plan.desc.out_addr + burst * OUT_BURST
        model = merge_job(plan.case.memory, plan.desc, [Fault("wr_bresp", addr, resp)], FULL)
        record = model.record
        arms = [Arm("wr_bresp", addr, resp)]
        lost = []
        if number == 0:
            arms.append(Arm("wr_bresp", rings.eq_base, RESP_SLVERR))
            lost.append("error")
        final = burst == bursts - 1
        plan.add(Attempt(failed(record.unit, record.code, record.run, record.offset),
                         arms=arms, lost=lost, counts=(burst * per_burst, int(final))))
        plan.case.notes.append("BRESP %d on output burst %d, whose first entry is entry %d "
                               "of run %d%s" % (resp, burst, record.offset, record.run,
                                                " (the final burst)" if final else ""))
    plan.case.notes.append("the error record of the first failed job answers SLVERR, so "
                           "EQ_TAIL stays and the completion record carries every field")

    # Lose the completion record of two good resumes, once on DECERR and once on a time-out
    slot = rings.cq_base + len(plan.attempts) * 64
    plan.add(Attempt(GOOD_RECORD, arms=[Arm("wr_bresp", slot, RESP_DECERR)], lost=["done"]))
    plan.add(Attempt(GOOD_RECORD, arms=[Arm("wr_late", slot, 1)], lost=["done"]))
    plan.add(Attempt(GOOD_RECORD))
    plan.counters = {"WR_ERR": 5, "WR_TIMEOUT": 1, "WR_STRAY": 1, "JOBS_DONE": 3,
                     "JOBS_FAILED": 3}
    plan.case.notes.append("two good resumes lose their completion record, the first on "
                           "DECERR and the second on a B held past TIMEOUT and released in "
                           "the next job, so CQ_TAIL stays and the last resume writes its "
                           "record into the same slot")
    return plan


# Run formation whose run-table burst fails

class TableFaultCase(RunformCase):
    resp_name = "SLVERR"

    def apply_stop(self, slot, result, memory, counters, unchecked):
        desc, kind, _, _, _ = self.stops[slot]
        if kind != "table":
            super().apply_stop(slot, result, memory, counters, unchecked)
            return

        # Every tile is committed, so the checkpoint names them all
        record = result.record
        record.status, record.unit, record.code = FAILED, UNIT_WRITE, WR_RESP
        record.flags = RECORD_CKPT_WRITTEN
        counters["JOBS_DONE"] -= 1
        counters["JOBS_FAILED"] += 1
        counters["WR_ERR"] += 1
        counters["CKPT_WRITTEN"] += 1
        unchecked.add("OUT_ENTRIES_LO")
        lengths = [length for _, length, _ in result.table]
        total = sum(item[3] for item in result.merged) & MASK64
        last_key, last_run = result.merged[-1][:2]
        ckpt = Checkpoint(desc, flags=CKPT_VALID | CKPT_LAST_PAIR, out_count=len(result.merged),
                          out_sum=total, in_count=len(result.merged), in_sum=total,
                          last_run=last_run, tiles_done=len(lengths), last_key=last_key,
                          committed=lengths, arrived=list(lengths))
        result.writes.append((desc.ckpt_addr, ckpt.pack(), True))
        memory.write(desc.ckpt_addr, ckpt.pack())
        result.notes.append("the run-table burst answers %s after every tile is "
                            "committed, so the job fails with WR_RESP and a checkpoint with "
                            "tiles_done %d" % (self.resp_name, len(lengths)))


def case_table_fault(name, seed, resp):
    case = TableFaultCase(name, seed)
    case.resp_name = {RESP_SLVERR: "SLVERR", RESP_DECERR: "DECERR"}[resp]
    cols = [Column(0, UNSIGNED, 8)]
    count = 2 * TILE_ENTRIES + 50
    desc = case.add_runform(unsorted_entries(case.rng, count, 1, cols), 1, cols)
    case.stop_job(desc, "table", checkpoint_at=count)
    case.add_resume_of(desc)
    table_bytes = 16 * -(-count // TILE_ENTRIES)
    case.checks.append("wr_bresp_jobs %012x %d 1" % (desc.table_out_addr, resp))
    case.checks.append("scrub_before 1 %012x %d" % (desc.table_out_addr, table_bytes))
    case.checks.append("forbid_ar 1 %012x %012x" % (desc.src_addr, desc.src_addr + DATA_STRIDE))
    case.notes.append("a run formation of %d entries of 32 bytes forms three tiles, and its "
                      "run-table burst answers %s. The resume of its checkpoint must read "
                      "nothing from the input region, which starts at %012x, and write the "
                      "whole run table again, which the testbench scrubs before the resume"
                      % (count, case.resp_name, desc.src_addr))
    return case


CASES = {
    "resume_desc_abort": lambda name: case_desc_stop(name, 901, "abort"),
    "resume_desc_preempt": lambda name: case_desc_stop(name, 902, "preempt"),
    "resume_run_bad_8": lambda name: case_run_bad(name, 903, 8),
    "resume_run_bad_12": lambda name: case_run_bad(name, 904, 12),
    "resume_walk_abort": lambda name: case_walk_stop(name, 905, "abort"),
    "resume_walk_preempt": lambda name: case_walk_stop(name, 906, "preempt"),
    "resume_start_abort_4": lambda name: case_start_stop(name, 913, "abort", 4),
    "resume_start_preempt_4": lambda name: case_start_stop(name, 914, "preempt", 4),
    "resume_start_abort_3": lambda name: case_start_stop(name, 915, "abort", 3),
    "resume_start_preempt_3": lambda name: case_start_stop(name, 916, "preempt", 3),
    "resume_chunk_early_a": lambda name: case_chunk_early(name, 909, 1, 20),
    "resume_chunk_early_b": lambda name: case_chunk_early(name, 909, 21, 40),
    "resume_chunk_late": lambda name: case_chunk_late(name, 910),
    "rf_table_slverr": lambda name: case_table_fault(name, 907, RESP_SLVERR),
    "rf_table_decerr": lambda name: case_table_fault(name, 912, RESP_DECERR),
    "wr_fault_offsets": lambda name: case_out_bursts(name, 908),
    "wr_fault_ckpt": lambda name: case_ckpt_bursts(name, 909),
    "wr_fault_records": lambda name: case_record_bursts(name, 911),
}


def write_case(case, out_dir):
    case.write(out_dir)
    name_generator(out_dir, GENERATOR)
    return "%-22s" % os.path.basename(out_dir)


def main():
    write_cases(CASES, write_case)


if __name__ == "__main__":
    main()
