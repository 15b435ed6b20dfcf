#!/usr/bin/env python3
# Resumes whose own checkpoint write is refused

import os

from gen_cases import name_generator, random_runs, u64_key, write_cases
from gen_ckpt import AREA_B_OFFSET, GOOD_RECORD, Arm, Attempt, CkptCase, failed, stopped
from image import LINE
from model import (ENTRIES_PER_CHUNK, FAILED, RECORD_CKPT_STANDS, RESUME, UNIT_READ,
                   Descriptor, Fault, Options, checkpoint_bytes, committed_counts,
                   merge_checkpoint, merge_job, resume_job, started_resume_flags, stop_points)

GENERATOR = "python3 dv/model/gen_resume_own_cases.py"
RESP_SLVERR = 2
RESP_DECERR = 3
RESP_NAMES = {RESP_SLVERR: "SLVERR", RESP_DECERR: "DECERR"}
DESC_CKPT_ADDR = 0x18
CKPT_COUNTS = 0x100
LEVELS_BOTH = (8, 12)

# Far from the loaded area at either LEVELS, and outside the area the testbench names
FAR_OFFSET = 0x9_0000


def arrived_table(levels):
    return CKPT_COUNTS + 4 * (1 << levels)


class OwnAreaCase(CkptCase):
    """Checkpoint plan whose resumes write their own checkpoint where the case puts it."""

    def __init__(self, name, seed, levels=LEVELS_BOTH):
        super().__init__(name, seed)
        self.levels = levels
        self.write_errors = 0
        self.ckpt = None
        self.case.settings.update(rd_latency=20, rd_latency_jitter=20, b_latency=12)
        self.case.checks.append("check_stop_traffic 1")

    @property
    def loaded(self):
        return self.desc.ckpt_addr

    def flags_apart(self, own):
        """Record flags of a started resume into own whose write fails, the same at each LEVELS."""
        flags = {started_resume_flags(self.loaded, own, False, levels) for levels in self.levels}
        if len(flags) != 1:
            raise ValueError("area %012x gives different flags at LEVELS %s" % (own, self.levels))
        return flags.pop()

    def redirect(self, own):
        """Pokes that turn the testbench's resume area into own in the next submission slot.

        The testbench writes each resume's ckpt_addr as the other of its two areas and
        judges checkpoint AWs only there. Moving the area keeps the refused write out of
        that judgement, so the record and CKPT_INFO carry the verdict.
        """
        rings = self.case.rings
        slot = rings.sq_base + LINE * (len(self.attempts) % (1 << rings.sq_size))
        planned = self.loaded + AREA_B_OFFSET
        change = (planned ^ own).to_bytes(8, "little")
        size = max(checkpoint_bytes(levels) for levels in self.levels)
        if own != self.loaded and own not in [addr for addr, _ in self.areas]:
            self.areas.append((own, size))
        return [(slot + DESC_CKPT_ADDR + index, mask) for index, mask in enumerate(change) if mask]

    def refuse(self, own, offset, resp):
        self.write_errors += 1
        return Arm("wr_bresp", own + offset, resp)

    def add_stop(self, kind, distance, own, offset, resp, counts=None):
        flags = self.flags_apart(own)
        self.add(Attempt(stopped(kind, flags), stops=[(kind, "data_ar", distance)],
                         pokes=self.redirect(own), arms=[self.refuse(own, offset, resp)],
                         counts=counts))
        return flags

    def add_read_fault(self, kind, value, run, own, offset, resp, record, counts=None):
        addr, _ = self.chunk_of(run)
        self.add(Attempt(failed(*record), pokes=self.redirect(own),
                         arms=[Arm(kind, addr, value), self.refuse(own, offset, resp)],
                         counts=counts))

    def chunk_of(self, run, entry=0):
        base, _, _ = self.table[run]
        chunk = entry // ENTRIES_PER_CHUNK
        return base + chunk * ENTRIES_PER_CHUNK * self.entry_bytes, chunk * ENTRIES_PER_CHUNK

    def finish(self):
        good = sum(attempt.expect == GOOD_RECORD for attempt in self.attempts)
        self.counters = {"WR_ERR": self.write_errors, "JOBS_DONE": good,
                         "JOBS_FAILED": len(self.attempts) - good}
        return self


def read_fault_record(plan, kind, value, run, levels):
    """Unit, code, run and offset of a read fault on a chunk that the resumed job reads."""
    addr, _ = plan.chunk_of(run)
    fault = Fault(kind, addr, value)
    records = set()
    for level in levels:
        record = merge_job(plan.case.memory, plan.desc, [fault], Options(levels=level)).record
        records.add((record.status, record.unit, record.code, record.run, record.offset))
    if len(records) != 1:
        raise ValueError("the read fault gives different records at each LEVELS")
    _, unit, code, run, offset = records.pop()
    if unit != UNIT_READ:
        raise ValueError("the fault must end the job in the read scheduler")
    return unit, code, run, offset


def eight_run_merge(plan):
    """The merge of the reported fault: 8 runs, 303 entries of 32 bytes, one key column."""
    cols = u64_key()
    lengths = [plan.rng.randint(30, 45) for _ in range(7)]
    lengths.append(303 - sum(lengths))
    plan.merge(random_runs(plan.rng, lengths, 1, cols), 1, cols)
    return lengths


def preempt_first_chunks(plan, fresh=False):
    plan.add(Attempt(stopped("preempt"), stops=[("preempt", "data_ars", len(plan.table))],
                     fresh=fresh))


# A started resume stopped by a command, with one burst of a separate own area refused

STOP_BURSTS = [(75, 0x700, RESP_DECERR), (10, 0x000, RESP_SLVERR), (30, 0x100, RESP_DECERR),
               (50, 0x400, RESP_SLVERR), (90, 0x800, RESP_DECERR)]


def case_stop(name, seed, kind):
    plan = OwnAreaCase(name, seed)
    lengths = eight_run_merge(plan)
    preempt_first_chunks(plan)

    # The area lies apart from the loaded one at both LEVELS
    own = plan.loaded + FAR_OFFSET
    for distance, offset, resp in STOP_BURSTS:
        plan.add_stop(kind, distance, own, offset, resp)
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append(
        "a merge of 8 runs of %s entries of 32 bytes with one key column is preempted once its "
        "first 8 chunk reads are accepted, with reads answered 20 to 40 cycles after AR and B "
        "12 cycles after the last W. Five resumes of its checkpoint write their own at %012x, "
        "apart from the loaded one, take CTRL %s %s cycles after their first chunk AR, and get "
        "the B of the burst at offset %s of their own area answered %s. Each must end with "
        "flag [1] alone and CKPT_INFO.STANDS, and the last resume of the same checkpoint gives "
        "the uninterrupted output and record"
        % ("+".join(str(length) for length in lengths), own, kind.upper(),
           ", ".join(str(stop[0]) for stop in STOP_BURSTS),
           ", ".join("0x%x" % stop[1] for stop in STOP_BURSTS),
           ", ".join(RESP_NAMES[stop[2]] for stop in STOP_BURSTS)))
    return plan.finish()


# A started resume ended by a read fault, with one burst of a separate own area refused

def case_fault(name, seed):
    plan = OwnAreaCase(name, seed)
    eight_run_merge(plan)
    preempt_first_chunks(plan)
    own = plan.loaded + FAR_OFFSET
    faults = [("rd_decerr", 0, 3, 0x000, RESP_SLVERR), ("rd_slverr", 3, 5, 0x200, RESP_DECERR),
              ("rd_decerr", 0, 7, 0x800, RESP_SLVERR)]
    for kind, value, run, offset, resp in faults:
        record = read_fault_record(plan, kind, value, run, plan.levels)
        plan.add_read_fault(kind, value, run, own, offset, resp,
                            record + (plan.flags_apart(own),))
        plan.case.notes.append(
            "%s on chunk 0 of run %d, which a resume of the checkpoint reads after its start, "
            "and the B of offset 0x%x of its own area at %012x answered %s: %s with flag [1]"
            % ("DECERR" if kind == "rd_decerr" else "three SLVERRs", run, offset, own,
               RESP_NAMES[resp], "RD_DECERR" if kind == "rd_decerr" else "RD_SLVERR"))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("the merge is preempted once its first 8 chunk reads are accepted, "
                           "and the last resume of its checkpoint gives the uninterrupted "
                           "output and record")
    return plan.finish()


# A resume whose own area is the loaded one or overlaps it

def case_same(name, seed):
    plan = OwnAreaCase(name, seed)
    eight_run_merge(plan)
    size = min(checkpoint_bytes(levels) for levels in plan.levels)
    loaded = plan.loaded
    preempt_first_chunks(plan)
    plan.add_stop("abort", 20, loaded, CKPT_COUNTS, RESP_DECERR)

    # The failed write has changed the loaded area, so the merge runs again from its start
    preempt_first_chunks(plan, fresh=True)
    plan.add_stop("preempt", 20, loaded + 0x100, 0x000, RESP_SLVERR)
    preempt_first_chunks(plan, fresh=True)
    record = read_fault_record(plan, "rd_decerr", 0, 3, plan.levels)
    plan.add_read_fault("rd_decerr", 0, 3, loaded - 0x100, 0x200, RESP_DECERR,
                        record + (plan.flags_apart(loaded - 0x100),))
    if any(attempt.expect[5] & 2 for attempt in plan.attempts):
        raise ValueError("an own area that overlaps the loaded one must give neither flag")

    # Set a separate area against them, which must give flag [1]
    preempt_first_chunks(plan, fresh=True)
    if plan.add_stop("abort", 20, loaded + FAR_OFFSET, CKPT_COUNTS, RESP_DECERR) != 2:
        raise ValueError("a separate own area must give flag [1]")
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append(
        "the merge of 8 runs is preempted once its first 8 chunk reads are accepted, and three "
        "resumes of its checkpoint at %012x write their own at the same address, 0x100 above "
        "it and 0x100 below it, which overlap it at LEVELS 8 (%d bytes) and 12. They are "
        "aborted 20 cycles after their first chunk AR with the B of their first count burst "
        "answered DECERR, preempted the same way with the B of their header answered SLVERR, "
        "and ended by DECERR on chunk 0 of run 3 with the B of offset 0x200 answered DECERR. "
        "Each record must carry neither flag and CKPT_INFO must read 0, and the merge runs "
        "again from its start after each of them. A fourth resume writes its own area at "
        "%012x, apart from the loaded one, and is aborted with the B of its first count burst "
        "answered DECERR. It must carry flag [1] alone, and the last resume of that checkpoint "
        "gives the uninterrupted output" % (loaded, size, loaded + FAR_OFFSET))
    return plan.finish()


# Model checkpoint whose input has all arrived, so the record totals are exact

def start_plan(name, seed, levels):
    plan = OwnAreaCase(name, seed, (levels,))
    plan.case.settings.update(rd_latency=40)
    eight_run_merge(plan)
    lengths = [length for _, length, _ in plan.table]

    # Stop nearest the middle where two runs resume at a chunk boundary past their start
    middle = len(plan.result.merged)
    points = sorted(stop_points(plan.result), key=lambda point: abs(2 * point - middle))
    committed = next(point for point in points if len(boundary_runs(
        committed_counts(plan.result, point), lengths)) >= 2)
    ckpt = merge_checkpoint(plan.result, committed, [length for _, length, _ in plan.table])
    image = ckpt.pack(levels)
    plan.case.memory.write(plan.loaded, image)
    plan.case.memory.write(plan.desc.out_addr, plan.result.stream[: committed * plan.entry_bytes])
    plan.start = plan.loaded
    plan.held.append((plan.loaded, image))
    return plan, ckpt


def boundary_runs(committed, lengths):
    """Runs whose next entry to merge opens a chunk, with entries on both sides of it."""
    return [run for run, (done, length) in enumerate(zip(committed, lengths))
            if done % ENTRIES_PER_CHUNK == 0 and 0 < done < length]


def resume_fault_record(plan, own, kind, value, run, offset, resp, levels):
    """Record of a resume into own that meets a read fault, from the model's resume."""
    addr, _ = plan.chunk_of(run, plan.ckpt.committed[run])
    desc = Descriptor(opcode=RESUME, tag=0x300 + len(plan.attempts), src_addr=plan.loaded,
                      ckpt_addr=own)
    faults = [Fault(kind, addr, value), Fault("wr_bresp", own + offset, resp)]
    record = resume_job(plan.case.memory, desc, faults, Options(levels=levels)).record
    return addr, (record.status, record.unit, record.code, record.run, record.offset,
                  record.flags)


def case_totals(name, seed, levels):
    plan, ckpt = start_plan(name, seed, levels)
    plan.ckpt = ckpt
    size = checkpoint_bytes(levels)
    loaded = plan.loaded
    arrived = arrived_table(levels)
    counts = (ckpt.out_count, 1)

    # Own areas far away and right against the loaded one on either side
    far, above, below = loaded + FAR_OFFSET, loaded + size, loaded - size
    stops = [("abort", 5, far, 0x000, RESP_DECERR),
             ("preempt", 15, above, CKPT_COUNTS, RESP_SLVERR),
             ("abort", 25, below, arrived, RESP_DECERR),
             ("preempt", 10, far, size - 0x100, RESP_SLVERR)]
    for kind, distance, own, offset, resp in stops:
        if plan.add_stop(kind, distance, own, offset, resp, counts=counts) != 2:
            raise ValueError("a separate own area must give flag [1]")

    # Fault the chunk that opens the rest of a run, so nothing more can be merged
    runs = boundary_runs(ckpt.committed, [length for _, length, _ in plan.table])
    faults = [("rd_decerr", 0, runs[0], far, arrived, RESP_SLVERR),
              ("rd_slverr", 3, runs[-1], above, 0x000, RESP_DECERR)]
    for kind, value, run, own, offset, resp in faults:
        addr, record = resume_fault_record(plan, own, kind, value, run, offset, resp, levels)
        if record[0] != FAILED or record[5] != RECORD_CKPT_STANDS:
            raise ValueError("the model must fail the resume with flag [1]")
        plan.add(Attempt(failed(*record[1:]), pokes=plan.redirect(own),
                         arms=[Arm(kind, addr, value), plan.refuse(own, offset, resp)],
                         counts=counts))
    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append(
        "the model writes a checkpoint of the merge of 8 runs at %012x with %d of %d entries "
        "committed and every entry counted on input (LEVELS %d, %d bytes). Four resumes write "
        "their own area at %012x, %012x and %012x, the last two right against the loaded one, "
        "take CTRL ABORT or PREEMPT 5 to 25 cycles after their first chunk AR, before any "
        "chunk returns, and get one B of the header, the committed counts or the arrived counts "
        "refused. Two more meet DECERR and three SLVERRs on the chunk that opens the rest of "
        "runs %d and %d, whose committed counts end on a chunk boundary, so the merge can "
        "commit nothing more. Each record must carry flag [1] "
        "alone, CKPT_INFO.STANDS and exactly the loaded totals (ckpt_counts), the loaded area "
        "must keep its image unwritten, and the last resume gives the uninterrupted output"
        % (loaded, ckpt.out_count, len(plan.result.merged), levels, size, far, above, below,
           runs[0], runs[-1]))
    return plan.finish()


# Own areas that overlap the loaded one by its last or first line

def case_edge(name, seed, levels):
    plan = OwnAreaCase(name, seed, (levels,))
    eight_run_merge(plan)
    size = checkpoint_bytes(levels)
    loaded = plan.loaded
    preempt_first_chunks(plan)
    plan.add_stop("abort", 20, loaded + size - 0x100, 0x000, RESP_DECERR)
    preempt_first_chunks(plan, fresh=True)
    plan.add_stop("preempt", 20, loaded - size + 0x100, size - 0x100, RESP_SLVERR)
    preempt_first_chunks(plan, fresh=True)
    plan.add_stop("abort", 40, loaded + size, 0x000, RESP_DECERR)
    plan.add(Attempt(GOOD_RECORD))
    if [attempt.expect[5] for attempt in plan.attempts[1:6:2]] != [0, 0, 2]:
        raise ValueError("the edge areas give the wrong flags")
    plan.case.notes.append(
        "at LEVELS %d the checkpoint area holds %d bytes. The merge of 8 runs is preempted once "
        "its first 8 chunk reads are accepted, and resumes of its checkpoint at %012x write "
        "their own at %012x and %012x, which share one 256-byte line with it, and at %012x, "
        "right above it. They take ABORT or PREEMPT 20 or 40 cycles after their first chunk AR "
        "and get the B of the burst in that line or of the header answered DECERR or SLVERR. "
        "The two overlapping areas must give neither flag, and the merge runs again from its "
        "start after each. The area right above must give flag [1], and the last resume of that "
        "checkpoint gives the uninterrupted output"
        % (levels, size, loaded, loaded + size - 0x100, loaded - size + 0x100, loaded + size))
    return plan.finish()


# Read fault on the chunk that holds a resumed run's seed entry and its next one

def case_part_chunk(name, seed, levels):
    plan, ckpt = start_plan(name, seed, levels)
    plan.ckpt = ckpt
    own = plan.loaded + AREA_B_OFFSET

    # The second resume writes its checkpoint over the loaded area
    plan.held.clear()

    # The first failed resume commits nothing more, so the checkpoint it writes holds the
    # loaded counts and the second resume, which loads it, reads the same chunks
    runs = [run for run, (_, length, _) in enumerate(plan.table)
            if ckpt.committed[run] % ENTRIES_PER_CHUNK and ckpt.committed[run] < length]
    for kind, value, run in (("rd_decerr", 0, runs[0]), ("rd_slverr", 3, runs[-1])):
        addr, _ = plan.chunk_of(run, ckpt.committed[run])
        desc = Descriptor(opcode=RESUME, tag=0x300 + len(plan.attempts), src_addr=plan.loaded,
                          ckpt_addr=own)
        record = resume_job(plan.case.memory, desc, [Fault(kind, addr, value)],
                            Options(levels=levels)).record
        plan.add(Attempt(failed(record.unit, record.code, record.run, record.offset,
                                record.flags), arms=[Arm(kind, addr, value)]))
        plan.case.notes.append(
            "job %d: %s on the chunk of run %d that holds entries %d to %d, where the loaded "
            "checkpoint has committed %d. The record must name run %d and offset %d, the first "
            "entry of the failed chunk" % (len(plan.attempts) - 1, "DECERR" if kind ==
            "rd_decerr" else "three SLVERRs", run, record.offset, record.offset + 3,
            ckpt.committed[run], record.run, record.offset))

    plan.add(Attempt(GOOD_RECORD))
    plan.case.notes.append("the model writes a checkpoint of the merge of 8 runs with %d of %d "
                           "entries committed and every entry counted on input (LEVELS %d), "
                           "and the last resume gives the uninterrupted output"
                           % (ckpt.out_count, len(plan.result.merged), levels))
    return plan.finish()


CASES = {
    "resume_own_abort": lambda name: case_stop(name, 931, "abort"),
    "resume_own_preempt": lambda name: case_stop(name, 932, "preempt"),
    "resume_own_fault": lambda name: case_fault(name, 933),
    "resume_own_same": lambda name: case_same(name, 934),
    "resume_own_totals_l8": lambda name: case_totals(name, 935, 8),
    "resume_own_totals_l12": lambda name: case_totals(name, 936, 12),
    "resume_own_edge_l8": lambda name: case_edge(name, 937, 8),
    "resume_own_edge_l12": lambda name: case_edge(name, 938, 12),
    "resume_part_chunk_l8": lambda name: case_part_chunk(name, 939, 8),
    "resume_part_chunk_l12": lambda name: case_part_chunk(name, 940, 12),
}


def write_case(case, out_dir):
    case.write(out_dir)
    name_generator(out_dir, GENERATOR)
    return "%-22s %2d jobs" % (os.path.basename(out_dir), len(case.attempts))


def main():
    write_cases(CASES, write_case)


if __name__ == "__main__":
    main()
