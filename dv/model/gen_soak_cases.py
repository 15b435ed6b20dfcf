#!/usr/bin/env python3
# Random job soak case generator

import argparse
import os
import sys
import time

from gen_cases import Case, random_runs, unsorted_entries
from image import Expect
from keynorm import BINARY64, BYTES, SIGNED, UNSIGNED, Column
from model import (ENTRY_BYTES, FAILED, GOOD, OUT_BURST, TABLE_BURST, Fault, Options,
                   checkpoint_bytes, descriptor_read_faults, merge_job, run_slot, runform_job)

# A resume output burst does not keep the fresh job's addresses, so resumes take chunk faults only
CHUNK_FAULTS = ("chunk_decerr", "chunk_slverr")

GENERATOR = "python3 dv/model/gen_soak_cases.py"

# Original descriptors are kept here, and the testbench copies them into the ring
STORE_BASE = 0x0000_0005_0000
SQ_BASE = 0x0000_0001_0000
CQ_BASE = 0x0000_0002_0000
EQ_BASE = 0x0000_0003_0000
RING_SIZE = 5
AREA_B_OFFSET = 0x8_0000

RESP_SLVERR = 2
RESP_DECERR = 3

# Seeds that make test runs, by LEVELS
COMMITTED = {12: (1, 2)}

# A run formation stays within one tile at both LEVELS
RUNFORM_MAX = 500

WATCHDOG = 150_000
TIMEOUT_MIN = 5_000
TIMEOUT_MAX = 0x0010_0000

# Stops counted from a read-port event are placed this many cycles after it at most
EVENT_STOP_MAX = 60

# Shares of the own checkpoint area of a later attempt, which is mostly a resume
OWN_AREAS = (("apart", 0.5), ("equal", 0.25), ("overlap", 0.25))
REFUSE_SHARE = 0.6
REFUSE_FRESH_SHARE = 0.1
RESUME_FAULT_SHARE = 0.2


def fixed_timing(rd_latency, b_latency):
    """Memory model settings without jitter, interleaving or back-pressure."""
    return {"rd_latency": rd_latency, "rd_latency_jitter": 0, "rd_interleave": 0,
            "rd_gap_pct": 0, "ar_ready_pct": 100, "aw_ready_pct": 100, "w_ready_pct": 100,
            "b_latency": b_latency, "b_latency_jitter": 0}


def sweep_cycles(levels):
    """Cycles the units take to clear their tables after a flush, one entry per cycle."""
    return (1 << levels) + 8


def random_cols(rng, entry_size):
    entry_bytes = ENTRY_BYTES[entry_size]
    choice = rng.randrange(4)
    if choice == 0:
        return [Column(0, UNSIGNED, 8)]
    if choice == 1:
        return [Column(4, SIGNED, 4), Column(8, BYTES, 3, desc=1)]
    if choice == 2:
        return [Column(entry_bytes - 8, BINARY64, 8)]
    return [Column(0, UNSIGNED, 2), Column(2, UNSIGNED, 2, desc=1)]


class SoakCase:
    def __init__(self, levels, seed):
        self.levels = levels
        self.seed = seed
        self.name = "soak_l%d_s%d" % (levels, seed)
        self.case = Case(self.name, 1000 * levels + seed, ring_sizes=(RING_SIZE,) * 3)
        self.case.rings.sq_base = STORE_BASE
        self.options = Options(levels=levels)
        self.chains = []
        self.attempts = []
        self.settings = {}
        self.fixed = False
        self.sweep = sweep_cycles(levels)

    @property
    def rng(self):
        return self.case.rng

    # Jobs

    def add_merge_chain(self):
        rng = self.rng
        entry_size = rng.choice([0, 0, 1, 2])
        cols = random_cols(rng, entry_size)
        lengths = [rng.choice([0, 1, 3, 4, 5, 8, 13, 20, 40]) for _ in range(rng.randint(1, 8))]
        desc, table = self.case.add_merge(random_runs(rng, lengths, entry_size, cols),
                                          entry_size, cols)
        result = merge_job(self.case.memory, desc, [], self.options)
        if not result.good:
            raise ValueError("a soak merge must complete good without faults")
        self.chains.append({"kind": "merge", "desc": desc, "table": table, "result": result})

    def add_runform_chain(self):
        rng = self.rng
        entry_size = rng.choice([0, 1, 2])
        cols = random_cols(rng, entry_size)
        self.append_runform(rng.randint(1, RUNFORM_MAX), entry_size, cols)

    def append_runform(self, count, entry_size, cols):
        """Add a run formation of drawn entries as a chain and return its index and descriptor."""
        desc = self.case.add_runform(unsorted_entries(self.rng, count, entry_size, cols),
                                     entry_size, cols)
        result = runform_job(self.case.memory, desc, self.options)
        self.chains.append({"kind": "runform", "desc": desc, "table": None, "result": result})
        return len(self.chains) - 1, desc

    def job_cycles(self, chain):
        """A rough length of one attempt, to spread the stops over it."""
        latency = self.settings["rd_latency"] + self.settings["rd_latency_jitter"]
        entries = len(chain["result"].merged)
        entry_bytes = ENTRY_BYTES[chain["desc"].entry_size]
        return (self.sweep + 6 * latency + entries * entry_bytes // 16 * 2
                + 3 * (self.settings["b_latency"] + self.settings["b_latency_jitter"]) + 200)

    # Draws

    def draw_settings(self):
        rng = self.rng
        self.settings = {
            "rd_latency": rng.choice([1, 5, 20, 60, 150, 300, 500]),
            "rd_latency_jitter": rng.choice([0, 0, 10, 40, 120]),
            "rd_interleave": rng.randint(0, 1),
            "rd_gap_pct": rng.choice([0, 0, 10, 30]),
            "ar_ready_pct": rng.choice([100, 100, 70, 40]),
            "aw_ready_pct": rng.choice([100, 100, 70, 40]),
            "w_ready_pct": rng.choice([100, 100, 80, 50]),
            "b_latency": rng.choice([1, 10, 50, 200, 500]),
            "b_latency_jitter": rng.choice([0, 0, 20, 100]),
        }
        strays = rng.choice([0, 0, 2, 8, 64, 512])
        if strays:
            self.settings["rd_stray_every"] = strays

        # Give about a third of the seeds fixed latencies and ready signals, so that every
        # attempt of a job shape puts its start at the same distance from its reads
        self.fixed = rng.random() < 0.35
        if self.fixed:
            self.settings.update(rd_latency_jitter=0, rd_interleave=0, rd_gap_pct=0,
                                 ar_ready_pct=100, aw_ready_pct=100, w_ready_pct=100,
                                 b_latency_jitter=0)
            self.settings.pop("rd_stray_every", None)

    def draw_gap(self, after_stop=False):
        rng = self.rng

        # Let the block go idle after half of the stopped jobs, so that CKPT_INFO can be read
        if after_stop and rng.random() < 0.5:
            return rng.randint(self.sweep + 200, 2 * self.sweep + 800)
        pick = rng.random()
        if pick < 0.25:
            return rng.randint(0, 30)
        if pick < 0.55:
            return rng.randint(self.sweep - 120, self.sweep + 80)
        if pick < 0.85:
            return rng.randint(0, 2 * self.sweep + 500)
        return rng.randint(0, 8_000)

    def draw_stop(self, chain, first):
        """A stop as kind, anchor and distance in cycles from the anchor."""
        rng = self.rng
        kind = rng.choice(["abort", "preempt"])
        latency = self.settings["rd_latency"] + self.settings["rd_latency_jitter"]

        # Place more stops of later attempts, which are mostly resumes, just after the
        # last beat of the check walk, where a resume passes its check and starts
        walk_share = 0.35 if first else 0.45
        pick = rng.random()
        if pick < walk_share:
            return kind, "walk_end", rng.randint(1, rng.choice([30, EVENT_STOP_MAX]))
        if pick < walk_share + 0.1:
            return kind, "chunk_ar", rng.randint(1, EVENT_STOP_MAX)
        if pick < walk_share + 0.2:
            return kind, "desc_ar", rng.randint(1, EVENT_STOP_MAX)
        pick = rng.random()
        if pick < 0.33:
            at = rng.randint(0, 3 * latency + 60)
        elif pick < 0.6:
            at = rng.randint(max(0, self.sweep - 60), self.sweep + 4 * latency + 200)
        else:
            at = rng.randint(0, self.job_cycles(chain))
        return kind, "doorbell", at

    def area_steps(self):
        return checkpoint_bytes(self.levels) // 256

    def draw_own(self):
        """Where a resume puts its own checkpoint against the area it loads."""
        rng = self.rng
        pick = rng.random()
        for kind, share in OWN_AREAS:
            if pick < share:
                break
            pick -= share
        if kind == "equal":
            return kind, 0
        if kind == "overlap":
            return kind, rng.randint(1, self.area_steps() - 1)
        return kind, rng.choice([0, rng.randrange(self.area_steps())])

    def draw_refuse(self):
        """One refused burst of the attempt's own checkpoint, header burst included."""
        rng = self.rng
        return rng.randrange(self.area_steps()), rng.choice([RESP_SLVERR, RESP_DECERR])

    def draw_fault(self, chain, allowed=None):
        """A fault for an attempt of a merge, with the model's record of a fresh job."""
        rng = self.rng
        desc = chain["desc"]
        result = chain["result"]
        entry_bytes = ENTRY_BYTES[desc.entry_size]
        chunk_bytes = 4 * entry_bytes
        runs = [(base, length) for base, length, _ in chain["table"] if length]
        bursts = -(-len(result.stream) // OUT_BURST)
        kinds = ["table_decerr", "table_slverr"]
        if runs:
            kinds += ["chunk_decerr", "chunk_slverr", "chunk_slverr"]
        if bursts:
            kinds += ["out_bresp", "out_bresp"]
        if allowed is not None:
            kinds = [kind for kind in kinds if kind in allowed]
        kind = rng.choice(kinds)
        table_bursts = -(-desc.num_runs * 16 // TABLE_BURST)
        if kind.startswith("table"):
            addr = desc.src_addr + rng.randrange(table_bursts) * TABLE_BURST
        elif kind.startswith("chunk"):
            base, length = rng.choice(runs)
            addr = base + rng.randrange(-(-length // 4)) * chunk_bytes
        else:
            addr = desc.out_addr + rng.randrange(bursts) * OUT_BURST
        if kind.endswith("decerr"):
            fault = Fault("rd_decerr", addr)
        elif kind.endswith("slverr"):
            fault = Fault("rd_slverr", addr, rng.randint(1, 3))
        else:
            fault = Fault("wr_bresp", addr, rng.choice([RESP_SLVERR, RESP_DECERR]))

        # Take the record from the model as the job's own slot would give it
        slot = self.case.rings.sq_base + 64 * self.chains.index(chain)
        record = run_slot(self.case.memory, slot, [fault], self.options).record
        return fault, record

    def build(self, chains, attempts_max):
        rng = self.rng
        self.draw_settings()
        for _ in range(chains):
            if rng.random() < 0.3:
                self.add_runform_chain()
            else:
                self.add_merge_chain()

        # Give each chain a few attempts and interleave them in a random order
        counts = [rng.randint(2, 4) for _ in self.chains]
        while sum(counts) > attempts_max:
            counts[counts.index(max(counts))] -= 1
        order = [chain for chain, count in enumerate(counts) for _ in range(count)]
        rng.shuffle(order)
        left = list(counts)
        seen = set()
        previous_noresp = False
        previous_stop = False
        for chain_index in order:
            chain = self.chains[chain_index]
            left[chain_index] -= 1
            attempt = {"chain": chain_index, "gap": self.draw_gap(previous_stop)}

            # A lost or failed descriptor read now and then, ahead of the chain's own attempt
            if rng.random() < 0.06:
                kind = rng.choice(["rd_decerr", "rd_noresp"])
                extra = {"chain": chain_index, "gap": self.draw_gap(previous_stop),
                         "desc_fault": kind}
                _, code = descriptor_read_faults(0, [Fault(kind, 0)])
                extra["expect"] = (FAILED, 2, code, 0, 0, 0)
                # Keep the short TIMEOUT above the B latency, so that the records still land
                if kind == "rd_noresp":
                    b_latency = self.settings["b_latency"] + self.settings["b_latency_jitter"]
                    extra["timeout"] = rng.randint(300, 1_500) + b_latency + 200
                self.attempts.append(extra)
                previous_noresp = kind == "rd_noresp"
                previous_stop = False

            # Put a normal TIMEOUT back after a short one, and rewrite it now and then
            if previous_noresp or rng.random() < 0.25:
                attempt["timeout"] = rng.randint(TIMEOUT_MIN, TIMEOUT_MAX)
            previous_noresp = False

            first = chain_index not in seen
            if not first:
                attempt["own"] = self.draw_own()
            if left[chain_index] > 0:
                has_chunks = chain["kind"] == "merge" and any(
                    length for _, length, _ in chain["table"])
                if first and chain["kind"] == "merge" and rng.random() < 0.35:
                    fault, record = self.draw_fault(chain)
                    attempt["fault"] = fault
                    attempt["expect"] = (record.status, record.unit, record.code, record.run,
                                         record.offset, record.flags)
                elif not first and has_chunks and rng.random() < RESUME_FAULT_SHARE:
                    # A resume may never read the chunk, so a good record is accepted too
                    fault, record = self.draw_fault(chain, CHUNK_FAULTS)
                    attempt["fault"] = fault
                    attempt["expect"] = (record.status, record.unit, record.code, record.run,
                                         record.offset, record.flags)
                    attempt["may_pass"] = True
                elif rng.random() < 0.8:
                    attempt["stop"] = self.draw_stop(chain, first)
                busy = "stop" in attempt or "fault" in attempt
                if busy and rng.random() < (REFUSE_FRESH_SHARE if first else REFUSE_SHARE):
                    attempt["refuse"] = self.draw_refuse()
            seen.add(chain_index)
            self.attempts.append(attempt)
            previous_stop = "stop" in attempt

    # Output

    def write(self, out_dir):
        case = self.case
        os.makedirs(out_dir, exist_ok=True)
        for name in os.listdir(out_dir):
            os.remove(os.path.join(out_dir, name))
        case.memory.dump(os.path.join(out_dir, "mem.hex"))

        # Final output of every chain, and the areas every attempt may write
        expect = Expect()
        size = checkpoint_bytes(self.levels)
        for chain in self.chains:
            desc = chain["desc"]
            result = chain["result"]
            expect.put(desc.out_addr, result.stream)
            for addr, data, match in result.writes:
                expect.put(addr, data, match=match)
            # A resume can place its own area at any 256-byte step of either family
            moved = any("own" in attempt for attempt in self.attempts)
            family = size + (self.area_steps() - 1) * 256 * moved
            expect.put(desc.ckpt_addr, bytes(family), match=False)
            expect.put(desc.ckpt_addr + AREA_B_OFFSET, bytes(family), match=False)
        ring = 64 << RING_SIZE
        expect.put(CQ_BASE, bytes(ring), match=False)
        expect.put(EQ_BASE, bytes(ring), match=False)
        expect.dump(os.path.join(out_dir, "expect.hex"))

        # Uninterrupted order of every merge
        for index, chain in enumerate(self.chains):
            if chain["kind"] != "merge":
                continue
            lines = ["length %d %d" % (run, length)
                     for run, (_, length, _) in enumerate(chain["table"])]
            lines += ["entry %d %d %016x %033x" % (run, offset, crc, key)
                      for key, run, offset, crc in chain["result"].merged]
            with open(os.path.join(out_dir, "order_%d.txt" % index), "w") as handle:
                handle.write("\n".join(lines) + "\n")

        slots = 1 << RING_SIZE
        failed = sum(1 for attempt in self.attempts if attempt.get("expect", (GOOD,))[0] == FAILED)
        lines = ["# generated by: %s --levels %d --seed %d" % (GENERATOR, self.levels, self.seed),
                 "sq_base %012x" % SQ_BASE, "sq_size %d" % RING_SIZE,
                 "cq_base %012x" % CQ_BASE, "cq_size %d" % RING_SIZE,
                 "eq_base %012x" % EQ_BASE, "eq_size %d" % RING_SIZE,
                 "timeout default", "num_desc 0",
                 "expect_sq_head %d" % (len(self.attempts) % slots),
                 "expect_cq_tail %d" % (len(self.attempts) % slots),
                 "expect_eq_tail %d" % (failed % slots),
                 "max_cycles %d" % WATCHDOG]
        lines += ["%s %d" % item for item in self.settings.items()]
        lines += ["soak_levels %d" % self.levels, "soak_attempts %d" % len(self.attempts)]
        for index, chain in enumerate(self.chains):
            record = chain["result"].record
            lines.append("soak_chain %d %s %012x" % (index, chain["kind"],
                                                      STORE_BASE + 64 * index))
            lines.append("soak_totals %d %d %016x %d %016x" % (
                index, record.out_count, record.out_sum, record.in_count, record.in_sum))
        for number, attempt in enumerate(self.attempts):
            lines.append("soak_plan %d %d %d" % (number, attempt["chain"], attempt["gap"]))
            if "timeout" in attempt:
                lines.append("soak_timeout %d %d" % (number, attempt["timeout"]))
            if "desc_fault" in attempt:
                lines.append("soak_desc_fault %d %s" % (number, attempt["desc_fault"]))
            if "fault" in attempt:
                fault = attempt["fault"]
                lines.append("soak_fault %d %s %012x %d" % (number, fault.kind, fault.addr,
                                                            fault.value))
            if "stop" in attempt:
                kind, anchor, at = attempt["stop"]
                lines.append("soak_stop %d %s %d %s" % (number, kind, at, anchor))
            if "expect" in attempt:
                lines.append("soak_expect %d %d %d %d %d %d %d" % ((number,) + attempt["expect"]))
            if attempt.get("may_pass"):
                lines.append("soak_may_pass %d" % number)
            if "own" in attempt:
                lines.append("soak_own %d %s %d" % ((number,) + attempt["own"]))
            if "refuse" in attempt:
                lines.append("soak_refuse %d %d %d" % ((number,) + attempt["refuse"]))
        stops = [attempt["stop"][1] for attempt in self.attempts if "stop" in attempt]
        faults = sum(1 for attempt in self.attempts if "fault" in attempt)
        resume_faults = sum(1 for attempt in self.attempts if attempt.get("may_pass"))
        refusals = sum(1 for attempt in self.attempts if "refuse" in attempt)
        owns = [attempt["own"][0] for attempt in self.attempts if "own" in attempt]
        lines.append("notes %d jobs (%d merges, %d run formations) in %d attempts at LEVELS %d "
                     "with %d stops (%d after the check walk), %d memory faults (%d on later "
                     "attempts), %d refused checkpoint bursts, own areas %d apart, %d equal and "
                     "%d overlapping, and %d "
                     "descriptor read faults, %s timing, drawn with seed %d" % (
                         len(self.chains),
                         sum(1 for chain in self.chains if chain["kind"] == "merge"),
                         sum(1 for chain in self.chains if chain["kind"] == "runform"),
                         len(self.attempts), self.levels, len(stops),
                         stops.count("walk_end"), faults, resume_faults, refusals,
                         owns.count("apart"), owns.count("equal"), owns.count("overlap"),
                         sum(1 for attempt in self.attempts if "desc_fault" in attempt),
                         "fixed" if self.fixed else "random", self.seed))
        with open(os.path.join(out_dir, "job.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")


def make_case(levels, seed):
    soak = SoakCase(levels, seed)
    if levels >= 12:
        soak.build(chains=soak.rng.randint(3, 5), attempts_max=12)
    else:
        soak.build(chains=soak.rng.randint(6, 10), attempts_max=28)
    return soak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--levels", type=int, default=8)
    parser.add_argument("--seed", type=int, action="append", help="seed, can repeat")
    parser.add_argument("--committed", action="store_true",
                        help="write the seeds that make test runs")
    args = parser.parse_args()

    plan = []
    if args.committed:
        plan += [(levels, seed) for levels, seeds in COMMITTED.items() for seed in seeds]
    plan += [(args.levels, seed) for seed in args.seed or []]
    if not plan:
        sys.exit("FAIL give --seed or --committed")
    for levels, seed in plan:
        start = time.time()
        soak = make_case(levels, seed)
        soak.write(os.path.join(args.out, soak.name))
        print("cases: %-16s %2d jobs, %2d attempts  %.1f s" % (
            soak.name, len(soak.chains), len(soak.attempts), time.time() - start))


if __name__ == "__main__":
    main()
