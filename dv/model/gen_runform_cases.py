#!/usr/bin/env python3
# Run-formation and read-port case generator

import argparse
import copy
import os
import struct
import sys
import time

from gen_cases import (FULL, OUT_BASE, OUT_STRIDE, Case, random_runs, tagged_run,
                       type_layouts, unsorted_entries, value_pool)
from image import LINE, Expect
from keynorm import BINARY32, BINARY64, BYTES, SIGNED, UNSIGNED, Column, normalize
from model import (ABORTED, COUNTERS, ENTRY_BYTES, FAILED, MASK64, MAX_RUNFORM_TILES, MERGE,
                   PREEMPTED, RD_SLVERR,
                   RECORD_CKPT_STANDS, RECORD_CKPT_WRITTEN, RESUME, TILE_ENTRIES, UNIT_JOB,
                   UNIT_READ, Descriptor, Fault, run_job, runform_checkpoint, runform_job)

GENERATOR = "python3 dv/model/gen_runform_cases.py"

# Codes and counters that the shared model does not name
ABORTED_CODE = 0x05
PREEMPTED_CODE = 0x06
UNIT_STAGING = 3
PAY_ECC = 0x20
EXTRA_COUNTERS = {"CKPT_WRITTEN": 0x1A8, "RF_TILES": 0x1B0}
TIMING_FIELDS = ("out_count", "out_sum", "in_count", "in_sum")


def tiles_of(count):
    return -(-count // TILE_ENTRIES)


class RunformCase(Case):
    """A case whose jobs may be stopped live and may read what earlier jobs wrote."""

    def __init__(self, name, seed, ring_sizes=(4, 4, 4)):
        super().__init__(name, seed, ring_sizes)
        self.stops = {}
        self.extra_counters = {}
        self.extra_cycles = 0

    def stop_job(self, desc, kind, checkpoint_at=None, fault=None, original=None):
        """Mark the last submitted job as stopped by a preempt or a fatal fault.

        checkpoint_at is an output count inside the tile at which the
        checkpoint boundary is known, or None when it depends on timing. A
        stopped resume names the run-formation descriptor it continues in
        original. Kind "load" is a preempt while a resume loads its checkpoint.
        Kind "abort" clears CTRL.ENABLE, so the aborted job must be the last one
        of the case, and only the output of its finished tiles is compared.
        """
        self.stops[self.slots - 1] = (desc, kind, checkpoint_at, fault, original)

    def add_resume_of(self, desc, src_addr=None, ckpt_addr=None):
        src_addr = desc.ckpt_addr if src_addr is None else src_addr
        ckpt_addr = src_addr + 0x8_0000 if ckpt_addr is None else ckpt_addr
        resume = Descriptor(opcode=RESUME, tag=0x300 + self.slots, num_runs=0, num_cols=0,
                            src_addr=src_addr, ckpt_addr=ckpt_addr)
        self.add_descriptor(resume)
        return resume

    def add_merge_of_table(self, runform_desc, tiles):
        """Submit a merge over the run table that a run-formation job writes."""
        desc = Descriptor(opcode=MERGE, entry_size=runform_desc.entry_size,
                          tag=0x100 + len(self.jobs), num_runs=tiles,
                          num_cols=runform_desc.num_cols, src_addr=runform_desc.table_out_addr,
                          out_addr=self.region(OUT_BASE, OUT_STRIDE),
                          ckpt_addr=runform_desc.ckpt_addr + 0x8_0000,
                          cols=runform_desc.cols)
        self.add_descriptor(desc)
        self.jobs.append((desc, None))
        return desc

    def run_jobs(self):
        """Model every job on a copy of memory that also takes each job's writes."""
        memory = copy.deepcopy(self.memory)
        expect = Expect()
        counters = {name: 0 for name in list(COUNTERS) + list(EXTRA_COUNTERS)}
        unchecked = set()
        results = []
        cq_tail = eq_tail = 0
        eq_slots = 1 << self.rings.eq_size
        timed = {stop[0].ckpt_addr for stop in self.stops.values()
                 if stop[1] != "load" and stop[2] is None}
        for slot in range(self.slots):
            result = run_job(memory, self.rings.sq_base + slot * 64, self.faults, FULL)
            desc = result.descriptor
            if desc.opcode == 2 and result.good:
                counters["RF_TILES"] += tiles_of(desc.num_entries)
            if slot in self.stops:
                self.apply_stop(slot, result, memory, counters, unchecked)
            if desc.opcode == 3 and desc.src_addr in timed:
                result.notes = ["resume from the checkpoint that the failed job wrote, whose "
                                "tile boundary depends on timing"]
            results.append(result)
            for name, value in result.counters.items():
                counters[name] += value

            # Output, run table and checkpoint, also into the model memory
            out_addr = desc.out_addr if result.out_addr is None else result.out_addr
            if result.stream:
                expect.put(out_addr, result.stream, match=result.stream_exact)
                memory.write(out_addr, result.stream)
            for addr, data, match in result.writes:
                expect.put(addr, data, match=match)
                memory.write(addr, data)

            # Error record unless stopped by a command, then the completion record
            record = result.record
            data = record.pack()
            if record.status == FAILED:
                if (eq_tail + 1) % eq_slots == 0:
                    counters["ERR_DROPPED"] += 1
                else:
                    expect.put_line(self.rings.eq_base + eq_tail * 64, data,
                                    record.match_mask(), (1 << LINE) - 1)
                    eq_tail += 1
            expect.put_line(self.rings.cq_base + cq_tail * 64, data, record.match_mask(),
                            (1 << LINE) - 1)
            cq_tail += 1
        for name, value in self.extra_counters.items():
            counters[name] += value
        for name in unchecked:
            counters.pop(name, None)
        return results, expect, counters, (self.slots % (1 << self.rings.sq_size), cq_tail,
                                           eq_tail)

    def apply_stop(self, slot, result, memory, counters, unchecked):
        desc, kind, checkpoint_at, fault, original = self.stops[slot]
        record = result.record

        # Keep the job's RF_TILES share, because its resumes form exactly the tiles it left
        counters["JOBS_DONE"] -= 1
        counters["JOBS_FAILED"] += 1
        unchecked.add("OUT_ENTRIES_LO")

        # A resume preempted while it loads writes nothing and leaves its checkpoint standing
        if kind == "load":
            record.status, record.unit, record.code = PREEMPTED, UNIT_JOB, PREEMPTED_CODE
            record.dont_care = TIMING_FIELDS
            record.flags = RECORD_CKPT_STANDS
            result.stream, result.writes = b"", []
            result.notes.append("preempted while it loads its checkpoint, so it writes no "
                                "output and no checkpoint")
            return

        if kind == "preempt":
            record.status, record.unit, record.code = PREEMPTED, UNIT_JOB, PREEMPTED_CODE
            record.dont_care = TIMING_FIELDS
        elif kind == "abort":
            record.status, record.unit, record.code = ABORTED, UNIT_JOB, ABORTED_CODE
            record.dont_care = TIMING_FIELDS
        else:
            record.status = FAILED
            record.unit, record.code = fault
            record.dont_care = ("run", "offset") + TIMING_FIELDS
        record.flags = RECORD_CKPT_WRITTEN
        counters["CKPT_WRITTEN"] += 1

        # Take the boundary from the whole job, also for a resume that is stopped again
        whole = result if original is None else runform_job(memory, original, FULL)
        entry_bytes = ENTRY_BYTES[whole.descriptor.entry_size]
        if checkpoint_at is None:
            ckpt = runform_checkpoint(whole, 0)
            result.writes = [(desc.ckpt_addr, ckpt.pack(), False)]
            where = "at a tile boundary that depends on timing, so it is not compared"
        else:
            burst = 256 // entry_bytes
            ckpt = runform_checkpoint(whole, checkpoint_at - checkpoint_at % burst)
            result.writes = [(desc.ckpt_addr, ckpt.pack(), True)]
            where = "at tile %d" % ckpt.tiles_done
        memory.write(desc.ckpt_addr, ckpt.pack())

        # Nothing follows an abort, so compare the finished tiles and allow the rest
        if kind == "abort":
            if checkpoint_at is None or slot != self.slots - 1:
                raise ValueError("an aborted run formation must be the last job, at a known tile")
            done = ckpt.tiles_done * TILE_ENTRIES * entry_bytes
            result.writes = [(desc.out_addr, result.stream[:done], True),
                             (desc.out_addr + done, result.stream[done:], False)] + result.writes
            result.stream = b""
            counters["RF_TILES"] -= tiles_of(desc.num_entries) - ckpt.tiles_done
            result.notes.append("aborted, checkpoint %s. No resume follows, so the output of "
                                "the finished tiles is compared and the rest may be written"
                                % where)
            return
        result.notes.append("%s, checkpoint %s. The resume rewrites every tile from the "
                            "checkpoint on, so the whole output is compared after it" % (
                                "preempted" if kind == "preempt" else "fatal fault", where))

    def write(self, out_dir):
        results, expect, counters, tails = self.run_jobs()
        os.makedirs(out_dir, exist_ok=True)
        self.memory.dump(os.path.join(out_dir, "mem.hex"))
        expect.dump(os.path.join(out_dir, "expect.hex"))

        registers = dict(COUNTERS, **EXTRA_COUNTERS)
        lines = ["# generated by: %s --only %s" % (GENERATOR, self.name)]
        lines += ["sq_base %012x" % self.rings.sq_base, "sq_size %d" % self.rings.sq_size,
                  "cq_base %012x" % self.rings.cq_base, "cq_size %d" % self.rings.cq_size,
                  "eq_base %012x" % self.rings.eq_base, "eq_size %d" % self.rings.eq_size,
                  "timeout %s" % ("default" if self.timeout is None else self.timeout),
                  "num_desc %d" % self.slots, "expect_sq_head %d" % tails[0],
                  "expect_cq_tail %d" % tails[1], "expect_eq_tail %d" % tails[2],
                  "max_cycles %d" % self.max_cycles(results)]
        lines += ["%s %s" % item for item in self.settings.items()]
        lines += [fault.line() for fault in self.faults]
        lines += ["expect_counter %03x %d" % (registers[name], value)
                  for name, value in counters.items()]
        lines += ["expect_counter %03x %d" % item for item in self.status_registers(results)]
        lines += self.checks
        lines += ["notes " + note for note in self.notes]
        for slot, result in enumerate(results):
            for note in result.notes:
                lines.append("notes job %d: %s" % (slot, note))
        with open(os.path.join(out_dir, "job.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return results

    def status_registers(self, results):
        """CKPT_INFO and RF_STATUS after the last job, where the specification fixes them."""
        checks = []
        if results and results[-1].good:
            checks.append((0x080, 0))
        formed = 0
        for slot, result in enumerate(results):
            if result.descriptor.opcode == 2:
                formed = None if slot in self.stops else tiles_of(result.descriptor.num_entries)
            elif result.descriptor.opcode == 3:
                formed = None
        if formed is not None:
            checks.append((0x084, formed << 16))
        return checks

    def max_cycles(self, results):
        # Every tile waits one read latency before its merge starts
        cycles = super().max_cycles(results) + self.extra_cycles
        for result in results:
            if result.descriptor.opcode == 2:
                cycles += 4 * tiles_of(result.descriptor.num_entries) * 1_000

        # A run keeps only two chunks staged, and a merge stalls whenever the run that holds
        # the smallest key runs dry. Allow one read latency per four entries beyond the
        # eight staged at the start of every run.
        latency = int(self.settings.get("rd_latency", 500))
        for result in results:
            if result.descriptor.opcode == MERGE:
                for entry in result.table:
                    cycles += -(-max(entry[1] - 8, 0) // 4) * latency
        return cycles


def out_beats(count, entry_size):
    return count * ENTRY_BYTES[entry_size] // 64


def burst_of(desc, position):
    """Address of the four-entry input burst that holds an input position."""
    entry_bytes = ENTRY_BYTES[desc.entry_size]
    return desc.src_addr + position // 4 * 4 * entry_bytes


# Case definitions

def case_rf_perf(name, entry_size, seed):
    case = RunformCase(name, seed)
    cols = [Column(0, UNSIGNED, 8)]
    case.add_runform(unsorted_entries(case.rng, 32 * TILE_ENTRIES, entry_size, cols),
                     entry_size, cols)
    case.settings.update(rd_latency=500)
    case.checks.append("measure_rate 0.85")
    case.notes.append("run formation of 32 tiles of random 8-byte keys, %d-byte entries"
                      % ENTRY_BYTES[entry_size])
    return case


def case_rf_tile_ends(name):
    case = RunformCase(name, 504)
    cols = [Column(0, UNSIGNED, 8)]
    case.add_runform(unsorted_entries(case.rng, 8 * TILE_ENTRIES, 0, cols), 0, cols)
    case.settings.update(rd_latency=20)
    case.checks.append("report_rate")
    case.notes.append("eight tiles of 16-byte entries with a short read latency, so that the "
                      "tree and not the read side sets the rate")
    return case


def case_rf_lengths(name):
    case = RunformCase(name, 501, ring_sizes=(4, 4, 4))
    cols = [Column(4, SIGNED, 4, desc=1), Column(0, UNSIGNED, 2)]
    for count, entry_size in ((0, 0), (1, 1), (15, 2), (16, 0), (17, 1)):
        pools = [value_pool(case.rng, cols[0], 8), list(range(20))]
        case.add_runform(unsorted_entries(case.rng, count, entry_size, cols, pools),
                         entry_size, cols)
    case.settings.update(rd_interleave=1, rd_gap_pct=10)
    case.notes.append("run formation of 0, 1, 15, 16 and 17 entries at 16, 32 and 64 bytes")
    return case


def case_rf_tile_edges(name):
    case = RunformCase(name, 502)
    cols = [Column(8, UNSIGNED, 8)]
    for count, entry_size in ((8191, 2), (8192, 0), (8193, 1), (2 * 8192 + 777, 0)):
        case.add_runform(unsorted_entries(case.rng, count, entry_size, cols), entry_size, cols)
    case.settings.update(rd_interleave=1)
    case.notes.append("run formation of 8191, 8192 and 8193 entries and of two tiles and 777 "
                      "entries, so every last tile ends in a partial group except 8192")
    return case


def case_rf_types(name, entry_size, seed):
    case = RunformCase(name, seed, ring_sizes=(5, 5, 4))
    entry_bytes = ENTRY_BYTES[entry_size]

    # Floats with NaN, both zeros and infinities in both orders
    for desc in (1, 0):
        cols = [Column(0, BINARY64, 8, desc=desc)]
        pools = [[struct.unpack("<Q", struct.pack("<d", value))[0]
                  for value in (2.5, -1.0, 0.0, -0.0, float("inf"), -float("inf"))]
                 + [0x7FF8_0000_0000_0000, 0xFFF8_0000_0000_0000, 0x7FF0_0000_0000_0001]]
        case.add_runform(unsorted_entries(case.rng, 700, entry_size, cols, pools),
                         entry_size, cols)
    cols = [Column(entry_bytes - 4, BINARY32, 4, desc=1, null_en=1, null_offset=6),
            Column(0, BINARY32, 4)]
    pools = [[0x0000_0000, 0x8000_0000, 0x7FC0_0000, 0xFF80_0001, 0x3F80_0000, 0xBF80_0000]] * 2
    case.add_runform(unsorted_entries(case.rng, 900, entry_size, cols, pools, 0.2),
                     entry_size, cols)

    # Every type, order and null mode
    for cols in type_layouts(case.rng, entry_size):
        pools = [value_pool(case.rng, col, 6) for col in cols]
        count = case.rng.randint(200, 1200)
        case.add_runform(unsorted_entries(case.rng, count, entry_size, cols, pools, 0.25),
                         entry_size, cols)
    case.settings.update(rd_latency=200, rd_interleave=1, rd_gap_pct=10, aw_ready_pct=80)
    case.notes.append("run formation with every column type, order and null mode, NaN, -0.0 "
                      "and +0.0 in ascending and descending float columns")
    return case


def case_rf_equal_tile(name):
    case = RunformCase(name, 503)
    cols = [Column(0, UNSIGNED, 8)]
    entries = tagged_run(case.rng, 0, TILE_ENTRIES + 100, 2, 0x0123_4567_89AB_CDEF)
    case.add_runform(entries, 2, cols)
    case.notes.append("every key equal over a whole tile and a second short tile, so each "
                      "tile leaves in input order")
    return case


def case_rf_preempt(name, seed, where):
    case = RunformCase(name, seed)
    cols = [Column(8, UNSIGNED, 8), Column(0, BINARY32, 4)]
    entry_size = 0
    count = 6 * TILE_ENTRIES + 1000
    desc = case.add_runform(unsorted_entries(case.rng, count, entry_size, cols), entry_size,
                            cols)
    at, what = {"mid": (3 * TILE_ENTRIES + 3000, "3000 entries into tile 3"),
                "boundary": (2 * TILE_ENTRIES, "as the last output beat of tile 1 is written")}[where]
    case.checks.append("stop preempt out %d" % out_beats(at, entry_size))
    case.stop_job(desc, "preempt", checkpoint_at=at)
    case.add_resume_of(desc)
    case.notes.append("a run formation of %d entries is preempted %s and resumed, and the "
                      "output must equal the uninterrupted one" % (count, what))
    return case


def case_rf_stop_edges(name):
    case = RunformCase(name, 526)
    cols = [Column(8, UNSIGNED, 8), Column(0, BINARY32, 4)]

    # Preempt in tile 1, then abort while its checkpoint tables are written
    first = case.add_runform(unsorted_entries(case.rng, 3 * TILE_ENTRIES + 500, 0, cols), 0,
                             cols)
    first_stop = TILE_ENTRIES + 3000
    case.checks.append("stop preempt aw %012x" % out_at(first, first_stop))
    case.checks.append("stop abort aw %012x" % (first.ckpt_addr + 0x100))
    case.stop_job(first, "preempt", checkpoint_at=first_stop)
    case.add_resume_of(first)

    # Abort a second run formation in tile 1, which clears ENABLE and ends the case
    second = case.add_runform(unsorted_entries(case.rng, 2 * TILE_ENTRIES + 700, 1, cols), 1,
                              cols)
    second_stop = TILE_ENTRIES + 2000
    case.checks.append("stop abort aw %012x" % out_at(second, second_stop))
    case.stop_job(second, "abort", checkpoint_at=second_stop)
    case.notes.append("a run formation preempted in tile 1 takes an abort during its "
                      "checkpoint write, which it ignores, and its resume completes. A second "
                      "run formation is aborted in tile 1 and is the last job, because the "
                      "abort clears CTRL.ENABLE")
    return case


def case_rf_preempt_table(name):
    case = RunformCase(name, 511)
    cols = [Column(0, UNSIGNED, 8)]
    desc = case.add_runform(unsorted_entries(case.rng, 3 * TILE_ENTRIES + 50, 0, cols), 0, cols)
    case.checks.append("stop preempt aw %012x" % desc.table_out_addr)
    case.notes.append("a preempt while the run table is written comes after the last output "
                      "burst has been acknowledged, so it is ignored and the job completes good")
    return case


def case_rf_slverr(name):
    case = RunformCase(name, 512)
    cols = [Column(0, UNSIGNED, 8)]
    desc = case.add_runform(unsorted_entries(case.rng, 5 * TILE_ENTRIES + 300, 2, cols), 2, cols)
    case.faults.append(Fault("rd_slverr", burst_of(desc, 3 * TILE_ENTRIES + 2000), 3))
    case.stop_job(desc, "fault", fault=(UNIT_READ, RD_SLVERR))
    case.add_resume_of(desc)
    case.extra_counters = {"RD_SLVERR": 3, "RD_RETRY": 2}
    case.notes.append("an input burst of tile 3 answers SLVERR three times, the job fails with "
                      "a checkpoint, and the resume reads the burst again and completes good")
    return case


def case_rf_stage_ecc2(name):
    case = RunformCase(name, 513)
    cols = [Column(0, UNSIGNED, 8)]
    desc = case.add_runform(unsorted_entries(case.rng, 4 * TILE_ENTRIES + 64, 2, cols), 2, cols)
    case.checks.append("stage_ecc2 %012x" % burst_of(desc, 2 * TILE_ENTRIES + 1000))
    case.stop_job(desc, "fault", fault=(UNIT_STAGING, PAY_ECC))
    case.add_resume_of(desc)
    case.extra_counters = {"ECC_PAY_UNCORR": 1}
    case.notes.append("two bits flip in the staged payload of an input burst of tile 2, the job "
                      "fails with a checkpoint, and the resume completes good")
    return case


# Group assembly buffer fault, planted by the top-level testbench
UNIT_RUNFORM = 9
RF_ECC = 0x70
GROUP_ENTRIES = 16


class PlantedFaultCase(RunformCase):
    """A run-formation case whose fault record names a known run and offset."""

    def __init__(self, name, seed, run, offset):
        super().__init__(name, seed)
        self.fault_place = (run, offset)

    def apply_stop(self, slot, result, memory, counters, unchecked):
        super().apply_stop(slot, result, memory, counters, unchecked)
        record = result.record
        if record.status == FAILED:
            record.run, record.offset = self.fault_place
            record.dont_care = tuple(field for field in record.dont_care
                                     if field not in ("run", "offset"))


def gab_check(case, desc, slot, tile, offset, cols):
    """Job slot that must take the flip and the normalized key of the planned entry."""
    entry_bytes = ENTRY_BYTES[desc.entry_size]
    position = tile * TILE_ENTRIES + offset
    entry = case.memory.read(desc.src_addr + position * entry_bytes, entry_bytes)
    return "rf_gab_check %d %033x" % (slot, normalize(entry, cols))


def case_rf_gab_ecc2(name):
    tile, group, row, slot = 1, 100, 2, 3
    offset = GROUP_ENTRIES * group + 4 * row + slot
    case = PlantedFaultCase(name, 519, tile, offset)
    cols = [Column(0, UNSIGNED, 8)]
    desc = case.add_runform(unsorted_entries(case.rng, 3 * TILE_ENTRIES + 50, 0, cols), 0, cols)
    case.checks.append("rf_gab_flip %d %d %d %d" % (tile, group, row, slot))
    case.checks.append(gab_check(case, desc, 0, tile, offset, cols))
    case.stop_job(desc, "fault", fault=(UNIT_RUNFORM, RF_ECC))
    case.add_resume_of(desc)
    case.extra_counters = {"ECC_KEY_UNCORR": 1}
    case.notes.append("two bits flip in the group assembly buffer word of entry %d of tile %d, "
                      "the job fails with RF_ECC and a checkpoint, and the resume completes "
                      "good" % (offset, tile))
    return case


def case_rf_gab_ecc2_resumed(name):
    tile, group, row, slot = 2, 450, 1, 2
    offset = GROUP_ENTRIES * group + 4 * row + slot
    case = PlantedFaultCase(name, 520, tile, offset)
    cols = [Column(0, UNSIGNED, 8)]
    count = 3 * TILE_ENTRIES + 200
    desc = case.add_runform(unsorted_entries(case.rng, count, 0, cols), 0, cols)

    # Preempt early in tile 1, so the checkpoint holds tile 0
    first_stop = TILE_ENTRIES + 1000
    case.checks.append("stop preempt aw %012x" % out_at(desc, first_stop))
    case.stop_job(desc, "preempt", checkpoint_at=first_stop)

    # Fail the resume in tile 2. The flip counts the lane's tiles over both jobs (0 and 1,
    # then 1 and 2 again), and a lane late in the tile keeps the first job's partial load of
    # tile 2 out of the count.
    resumed = case.add_resume_of(desc)
    case.checks.append("rf_gab_flip %d %d %d %d" % (tile + 1, group, row, slot))
    case.checks.append(gab_check(case, desc, 1, tile, offset, cols))
    case.stop_job(resumed, "fault", fault=(UNIT_RUNFORM, RF_ECC), original=desc)
    case.add_resume_of(resumed)
    case.extra_counters = {"ECC_KEY_UNCORR": 1}
    case.notes.append("a run formation of %d entries is preempted in tile 1, its resume fails "
                      "with RF_ECC for entry %d of tile %d after two bits flip in the group "
                      "assembly buffer, and the resume of that checkpoint must give the "
                      "uninterrupted output" % (count, offset, tile))
    return case


def case_rf_two_pass(name):
    case = RunformCase(name, 514)
    cols = [Column(8, SIGNED, 4), Column(0, BYTES, 3, desc=1, null_en=1, null_offset=30)]
    pools = [value_pool(case.rng, cols[0], 60), [case.rng.getrandbits(24) for _ in range(40)]]
    count = 3 * TILE_ENTRIES + 1234
    desc = case.add_runform(unsorted_entries(case.rng, count, 1, cols, pools, 0.05), 1, cols)
    case.add_merge_of_table(desc, tiles_of(count))
    case.notes.append("run formation of %d entries, then a merge of the run table it wrote, "
                      "which gives the stable sort of the whole input" % count)
    return case


def out_at(desc, position):
    """Address of the output burst that holds an output position."""
    entry_bytes = ENTRY_BYTES[desc.entry_size]
    return desc.out_addr + position * entry_bytes // 256 * 256


def case_rf_fill_stops(name):
    case = RunformCase(name, 515)
    cols = [Column(0, UNSIGNED, 8)]

    # Preempt on an input burst of the first tile
    first = case.add_runform(unsorted_entries(case.rng, 2 * TILE_ENTRIES + 300, 0, cols), 0,
                             cols)
    case.checks.append("stop preempt ar %012x" % burst_of(first, 2000))
    case.stop_job(first, "preempt", checkpoint_at=0)

    # Preempt its resume while the first tile loads again
    resumed = case.add_resume_of(first)
    case.checks.append("stop preempt ar %012x" % burst_of(first, 4000))
    case.stop_job(resumed, "preempt", checkpoint_at=0, original=first)
    case.add_resume_of(resumed, ckpt_addr=first.ckpt_addr + 0xA_0000)

    # Three SLVERRs on an input burst of the first tile
    second = case.add_runform(unsorted_entries(case.rng, TILE_ENTRIES + 900, 2, cols), 2,
                              cols)
    case.faults.append(Fault("rd_slverr", burst_of(second, 1500), 3))
    case.stop_job(second, "fault", checkpoint_at=0, fault=(UNIT_READ, RD_SLVERR))
    case.add_resume_of(second)
    case.extra_counters = {"RD_SLVERR": 3, "RD_RETRY": 2}
    case.notes.append("two run formations stopped while the first tile still loads, one by a "
                      "preempt and one by a third SLVERR, and the first one's resume preempted "
                      "the same way. Every checkpoint holds no tile and is compared, and each "
                      "last resume forms every tile")
    return case


def case_rf_preempt_resumed(name):
    case = RunformCase(name, 516)
    cols = [Column(8, UNSIGNED, 8), Column(0, BINARY32, 4)]
    count = 3 * TILE_ENTRIES + 500
    desc = case.add_runform(unsorted_entries(case.rng, count, 0, cols), 0, cols)
    first_stop = TILE_ENTRIES + 3000
    case.checks.append("stop preempt aw %012x" % out_at(desc, first_stop))
    case.stop_job(desc, "preempt", checkpoint_at=first_stop)

    # Preempt the first resume while it loads, so the checkpoint still stands
    loading = case.add_resume_of(desc, ckpt_addr=desc.ckpt_addr + 0x9_0000)
    case.checks.append("stop preempt ar %012x" % (desc.ckpt_addr + 0x4000))
    case.stop_job(loading, "load")

    # Preempt the next resume inside a later tile, then resume its checkpoint
    resumed = case.add_resume_of(desc)
    second_stop = 2 * TILE_ENTRIES + 3000
    case.checks.append("stop preempt aw %012x" % out_at(desc, second_stop))
    case.stop_job(resumed, "preempt", checkpoint_at=second_stop, original=desc)
    case.add_resume_of(resumed)
    case.notes.append("a run formation of %d entries is preempted in tile 1, a resume is "
                      "preempted while it loads, the next resume is preempted in tile 2, and "
                      "the resume of that checkpoint must give the uninterrupted output" % count)
    return case


def bad_runform_checkpoints(good, full):
    """Checkpoints that break one run-formation rule each, with a label."""
    tiles = len(full.table)
    boundary = good.tiles_done * TILE_ENTRIES

    def variant(label, change):
        ckpt = copy.deepcopy(good)
        change(ckpt)
        return label, ckpt

    def partial(ckpt):
        ckpt.committed[good.tiles_done - 1] -= 4
        ckpt.committed[good.tiles_done] += 4
        ckpt.arrived = list(ckpt.committed)

    def mid_tile(ckpt):
        extra = full.merged[boundary : boundary + 256]
        added = sum(item[3] for item in extra)
        ckpt.committed[good.tiles_done] = ckpt.arrived[good.tiles_done] = 256
        ckpt.out_count = ckpt.in_count = boundary + 256
        ckpt.out_sum = ckpt.in_sum = (good.out_sum + added) & MASK64
        ckpt.last_key, ckpt.last_run = extra[-1][:2]

    def beyond(ckpt):
        ckpt.tiles_done = tiles + 1
        ckpt.committed = [length for _, length, _ in full.table]
        ckpt.arrived = list(ckpt.committed)
        ckpt.out_count = ckpt.in_count = sum(ckpt.committed)
        ckpt.out_sum = ckpt.in_sum = full.record.out_sum
        ckpt.last_key, ckpt.last_run = full.merged[-1][:2]

    return [
        variant("committed counts move four entries into the unfinished tile", partial),
        variant("arrived count of the unfinished tile is 256",
                lambda ckpt: ckpt.arrived.__setitem__(good.tiles_done, 256)),
        variant("tiles_done one below the finished tiles of the counts",
                lambda ckpt: setattr(ckpt, "tiles_done", good.tiles_done - 1)),
        variant("a consistent checkpoint 256 entries into the unfinished tile", mid_tile),
        variant("tiles_done beyond the tile count, every tile committed", beyond),
        variant("arrived count of a tile past the last tile",
                lambda ckpt: setattr(ckpt, "arrived", ckpt.arrived + [4])),
    ]


def case_rf_ckpt_bad(name):
    case = RunformCase(name, 517)
    cols = [Column(0, UNSIGNED, 8)]
    desc = case.add_runform(unsorted_entries(case.rng, 3 * TILE_ENTRIES + 500, 0, cols), 0,
                            cols, submit=False)
    full = runform_job(case.memory, desc, FULL)
    good = runform_checkpoint(full, 2 * TILE_ENTRIES)
    case.memory.write(desc.out_addr, full.stream[: 2 * TILE_ENTRIES * 16])

    # Every bad checkpoint sits in its own area, and the good one is resumed last
    for index, (label, ckpt) in enumerate(bad_runform_checkpoints(good, full)):
        area = desc.ckpt_addr + index * 0x1_0000
        case.memory.write(area, ckpt.pack())
        case.add_resume_of(desc, src_addr=area, ckpt_addr=area + 0x8_0000)
        case.notes.append("job %d: %s" % (index, label))
    area = desc.ckpt_addr + 0x7_0000
    case.memory.write(area, good.pack())
    case.add_resume_of(desc, src_addr=area, ckpt_addr=area + 0x8_0000)
    case.extra_counters = {"RF_TILES": 2}
    case.notes.append("run-formation checkpoints that break the tile-boundary rules fail their "
                      "resume with CKPT_BAD and write nothing, and the intact checkpoint at "
                      "tile 2 then resumes good")
    return case


def case_rf_desc_align(name):
    case = RunformCase(name, 518, ring_sizes=(4, 4, 4))
    cols = [Column(0, UNSIGNED, 4)]
    shifts = ((0, 16, False), (0, 48, False), (1, 32, False), (1, 64, False), (2, 64, False),
              (2, 192, False), (0, 64, True), (1, 128, True))
    for entry_size, shift, good in shifts:
        desc = case.add_runform(unsorted_entries(case.rng, 37, entry_size, cols), entry_size,
                                cols, submit=False)
        data = case.memory.read(desc.src_addr, 37 * ENTRY_BYTES[entry_size])
        desc.src_addr += shift
        case.memory.write(desc.src_addr, data)
        case.add_descriptor(desc)
    case.notes.append("run-formation descriptors whose src_addr is aligned to the entry size "
                      "but not to four entries fail with DESC_BAD, and two whose src_addr is "
                      "aligned to four entries but not to 256 bytes complete good")
    return case


class DescriptorOnlyCase(RunformCase):
    """Run-formation descriptors that fail their check, so no tile allowance is needed."""

    def max_cycles(self, results):
        kept = [result for result in results if result.record.code != 0x01]
        return super().max_cycles(kept) + 20_000 * (len(results) - len(kept))


def case_rf_desc_tiles(name):
    case = DescriptorOnlyCase(name, 523, ring_sizes=(4, 4, 4))
    cols = [Column(0, UNSIGNED, 8)]

    # Only the descriptor is read, so the input area stays empty
    for count in (MAX_RUNFORM_TILES * TILE_ENTRIES + 1, (1 << 40) - 1):
        desc = case.add_runform([], 0, cols, submit=False)
        desc.num_entries = count
        case.add_descriptor(desc)
    case.add_runform(unsorted_entries(case.rng, 100, 0, cols), 0, cols)
    case.notes.append("run-formation descriptors of %d tiles and one entry and of 2**40 - 1 "
                      "entries fail with DESC_BAD without reading input, and a job of 100 "
                      "entries then completes good" % MAX_RUNFORM_TILES)
    return case


def case_rf_ckpt_in_bad(name):
    case = RunformCase(name, 524)
    cols = [Column(0, UNSIGNED, 8)]
    desc = case.add_runform(unsorted_entries(case.rng, 3 * TILE_ENTRIES + 300, 0, cols), 0,
                            cols, submit=False)
    full = runform_job(case.memory, desc, FULL)
    good = runform_checkpoint(full, 2 * TILE_ENTRIES)
    case.memory.write(desc.out_addr, full.stream[: 2 * TILE_ENTRIES * 16])

    # Break only the input totals, so the counts and the output totals pass
    variants = [("in_count four above the tile boundary", "in_count", 4),
                ("in_count one tile short", "in_count", -TILE_ENTRIES),
                ("in_sum with bit 0 flipped", "in_sum", None)]
    for index, (label, field, delta) in enumerate(variants):
        ckpt = copy.deepcopy(good)
        if delta is None:
            ckpt.in_sum ^= 1
        else:
            setattr(ckpt, field, getattr(ckpt, field) + delta)
        area = desc.ckpt_addr + index * 0x1_0000
        case.memory.write(area, ckpt.pack())
        case.add_resume_of(desc, src_addr=area, ckpt_addr=area + 0x8_0000)
        case.notes.append("job %d: %s" % (index, label))
    area = desc.ckpt_addr + 0x7_0000
    case.memory.write(area, good.pack())
    case.add_resume_of(desc, src_addr=area, ckpt_addr=area + 0x8_0000)
    case.extra_counters = {"RF_TILES": 2}
    case.notes.append("run-formation checkpoints at the tile-2 boundary whose in_count or "
                      "in_sum is wrong fail their resume with CKPT_BAD and write nothing, and "
                      "the intact checkpoint then resumes good")
    return case


class StatusAfterResumeCase(RunformCase):
    """RF_STATUS after a resumed run formation shows every tile of the whole job."""

    def __init__(self, name, seed, original):
        super().__init__(name, seed)
        self.original = original

    def status_registers(self, results):
        checks = super().status_registers(results)
        last = results[-1]
        if last.descriptor.opcode == RESUME and last.good:
            checks.append((0x084, tiles_of(self.original.num_entries) << 16))
        return checks


def case_rf_status_resumed(name):
    case = StatusAfterResumeCase(name, 525, None)
    cols = [Column(0, UNSIGNED, 8)]
    count = 3 * TILE_ENTRIES + 700
    desc = case.add_runform(unsorted_entries(case.rng, count, 0, cols), 0, cols)
    case.original = desc
    at = TILE_ENTRIES + 2000
    case.checks.append("stop preempt out %d" % out_beats(at, 0))
    case.stop_job(desc, "preempt", checkpoint_at=at)
    case.add_resume_of(desc)
    case.notes.append("a run formation of %d entries is preempted in tile 1 and resumed, and "
                      "RF_STATUS then reads ACTIVE clear and %d committed tiles, the tiles "
                      "of the whole job with the checkpoint's tiles_done as the seed" % (
                          count, tiles_of(count)))
    return case


def case_merge_disjoint(name):
    case = RunformCase(name, 521)
    cols = [Column(0, UNSIGNED, 8)]
    runs = []
    for run in range(64):
        keys = sorted(case.rng.randrange(run << 40, (run + 1) << 40) for _ in range(24))
        runs.append([key.to_bytes(8, "little") + case.rng.randbytes(56) for key in keys])
    case.add_merge(runs, 2, cols)
    case.settings.update(rd_latency=500)
    case.checks.append("report_rate")

    # Only one run drains at a time, so allow one read round trip per chunk
    case.extra_cycles = 64 * 6 * 1_000
    case.notes.append("64 presorted disjoint runs of 24 entries, every key of run r below every "
                      "key of run r + 1")
    return case


def case_merge_few_keys(name):
    case = RunformCase(name, 522)
    cols = [Column(0, UNSIGNED, 2)]
    pools = [[7, 300, 4000]]
    lengths = [6] * 4096
    case.add_merge(random_runs(case.rng, lengths, 0, cols, pools), 0, cols)
    case.settings.update(rd_latency=500)
    case.checks.append("report_rate")
    case.notes.append("4096 runs of 6 entries over three distinct keys")
    return case


SMALL = {
    "rf_lengths": case_rf_lengths,
    "rf_tile_edges": case_rf_tile_edges,
    "rf_types_16b": lambda name: case_rf_types(name, 0, 531),
    "rf_types_32b": lambda name: case_rf_types(name, 1, 532),
    "rf_types_64b": lambda name: case_rf_types(name, 2, 533),
    "rf_equal_tile": case_rf_equal_tile,
    "rf_tile_ends": case_rf_tile_ends,
    "rf_preempt_mid": lambda name: case_rf_preempt(name, 541, "mid"),
    "rf_preempt_boundary": lambda name: case_rf_preempt(name, 542, "boundary"),
    "rf_preempt_table": case_rf_preempt_table,
    "rf_slverr_x3": case_rf_slverr,
    "rf_stage_ecc2": case_rf_stage_ecc2,
    "rf_gab_ecc2": case_rf_gab_ecc2,
    "rf_gab_ecc2_resumed": case_rf_gab_ecc2_resumed,
    "rf_two_pass": case_rf_two_pass,
    "rf_fill_stops": case_rf_fill_stops,
    "rf_preempt_resumed": case_rf_preempt_resumed,
    "rf_ckpt_bad": case_rf_ckpt_bad,
    "rf_desc_align": case_rf_desc_align,
    "merge_disjoint": case_merge_disjoint,
    "merge_few_keys": case_merge_few_keys,
    "rf_desc_tiles": case_rf_desc_tiles,
    "rf_ckpt_in_bad": case_rf_ckpt_in_bad,
    "rf_status_resumed": case_rf_status_resumed,
    "rf_stop_edges": case_rf_stop_edges,
}

LARGE = {
    "rf_perf_64b": lambda name: case_rf_perf(name, 2, 551),
    "rf_perf_16b": lambda name: case_rf_perf(name, 0, 552),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cases-runform")
    parser.add_argument("--large", action="store_true", help="write the 32-tile rate cases")
    parser.add_argument("--only", action="append", help="case name, can repeat")
    args = parser.parse_args()

    table = LARGE if args.large else SMALL
    names = args.only or list(table)
    for name in names:
        builder = SMALL.get(name) or LARGE.get(name)
        if builder is None:
            sys.exit("FAIL unknown case " + name)
        start = time.time()
        case = builder(name)
        results = case.write(os.path.join(args.out, name))
        good = sum(result.good for result in results)
        print("cases: %-22s %2d jobs (%d good) %7d entries  %.1f s" % (
            name, len(results), good, sum(len(r.order) for r in results), time.time() - start))
        sys.stdout.flush()


if __name__ == "__main__":
    main()
