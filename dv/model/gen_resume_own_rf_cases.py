#!/usr/bin/env python3
# Run-formation resume own checkpoint case generator

import os

from gen_cases import name_generator, u64_key, write_cases
from gen_soak_cases import AREA_B_OFFSET, RESP_DECERR, RESP_SLVERR, SoakCase, fixed_timing
from model import (FAILED, RECORD_CKPT_WRITTEN, UNIT_WRITE, WR_RESP, Fault,
                   checkpoint_bytes)

GENERATOR = "python3 dv/model/gen_resume_own_rf_cases.py"

RUNFORM_ENTRIES = 400
RD_LATENCY = 20
B_LATENCY = 10

# Stop a resume this many cycles after its first input read, so that it has started
RESUME_STOP = 20


class ResumeOwnCase(SoakCase):
    """A run formation stopped once, then resumes that write their own checkpoint apart
    from the loaded one and have one burst of it refused."""

    def __init__(self, name, levels, seed):
        super().__init__(levels, seed)
        self.name = name
        self.case.name = name
        self.settings = fixed_timing(RD_LATENCY, B_LATENCY)
        _, self.desc = self.append_runform(RUNFORM_ENTRIES, 0, u64_key())
        self.gap = self.sweep + 400
        self.story = []

        # Stop the first job once it has started after the sweeps that follow reset
        first_stop = self.sweep + 2 * RD_LATENCY + 60
        self.attempts.append({"chain": 0, "gap": 0, "stop": ("preempt", "doorbell", first_stop),
                              "flags": 1})

    def first_arrived_burst(self):
        """Burst that starts the arrived counts, with the header as burst 0."""
        return 1 + (checkpoint_bytes(self.levels) - 256) // 512

    def stopped_resume(self, kind, burst, resp):
        self.attempts.append({"chain": 0, "gap": self.gap, "own": ("apart", 0),
                              "stop": (kind, "chunk_ar", RESUME_STOP), "refuse": (burst, resp),
                              "flags": 2})
        self.story.append("a resume taking CTRL %s %d cycles after its first input read, with "
                          "the B of its checkpoint burst at +0x%x answered %s"
                          % (kind.upper(), RESUME_STOP, 256 * burst, resp_name(resp)))

    def table_failed_resume(self, burst, resp):
        # A run-table burst holds no entry, so the record names run 0 and offset 0. The
        # model does not follow run-table writes, so the record is built here.
        fault = Fault("wr_bresp", self.desc.table_out_addr, RESP_SLVERR)
        expect = (FAILED, UNIT_WRITE, WR_RESP, 0, 0, RECORD_CKPT_WRITTEN)
        self.attempts.append({"chain": 0, "gap": self.gap, "own": ("apart", 0), "fault": fault,
                              "expect": expect, "refuse": (burst, resp), "flags": 2})
        self.story.append("a resume whose run-table burst is answered SLVERR, so it fails "
                          "with WR_RESP, and the B of its checkpoint burst at +0x%x answered %s"
                          % (256 * burst, resp_name(resp)))

    def write(self, out_dir):
        self.attempts.append({"chain": 0, "gap": self.gap, "own": ("apart", 0)})
        super().write(out_dir)
        path = os.path.join(out_dir, "job.txt")
        with open(path) as handle:
            lines = [line for line in handle.read().rstrip("\n").split("\n")
                     if not line.startswith("notes ")]
        lines += ["soak_expect_flags %d %d" % (number, attempt["flags"])
                  for number, attempt in enumerate(self.attempts) if "flags" in attempt]
        lines.append("notes a run formation of %d entries at LEVELS %d is preempted once it has "
                     "started and writes its checkpoint to area A. Then come %s. Each resume "
                     "loads A and writes its own checkpoint to area B, 0x%x bytes above A, so its "
                     "record must carry flag [1] alone, CKPT_INFO.STANDS must be set, its "
                     "totals must be at least those of A, and A must be unchanged. The last "
                     "resume of A forms the whole tile"
                     % (RUNFORM_ENTRIES, self.levels, " and ".join(self.story),
                        AREA_B_OFFSET))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")


def resp_name(resp):
    return {RESP_SLVERR: "SLVERR", RESP_DECERR: "DECERR"}[resp]


def stop_case(levels, seed):
    def build(name):
        plan = ResumeOwnCase(name, levels, seed)
        plan.stopped_resume("preempt", 7, RESP_SLVERR)
        plan.stopped_resume("abort", 0, RESP_DECERR)
        plan.stopped_resume("preempt", plan.first_arrived_burst(), RESP_DECERR)
        return plan
    return build


def table_case(levels, seed):
    def build(name):
        plan = ResumeOwnCase(name, levels, seed)
        plan.table_failed_resume(3, RESP_DECERR)
        plan.table_failed_resume(0, RESP_SLVERR)
        return plan
    return build


CASES = {
    "resume_own_rf_stop": stop_case(8, 1401),
    "resume_own_rf_table": table_case(8, 1402),
    "resume_own_rf_stop_l12": stop_case(12, 1403),
    "resume_own_rf_table_l12": table_case(12, 1404),
}


def write_case(plan, out_dir):
    plan.write(out_dir)
    name_generator(out_dir, GENERATOR)
    return "%-28s %3d jobs" % (os.path.basename(out_dir), len(plan.attempts))


def main():
    write_cases(CASES, write_case)


if __name__ == "__main__":
    main()
