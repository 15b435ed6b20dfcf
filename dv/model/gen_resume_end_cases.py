#!/usr/bin/env python3
# Resume end case generator

import os

from gen_cases import Case, name_generator, random_runs, u64_key, write_cases
from gen_ckpt import AREA_B_OFFSET, GOOD_RECORD, Arm, Attempt, CkptCase, failed, stopped
from gen_soak_cases import SoakCase, fixed_timing
from model import (FAILED, RD_DECERR, RD_SLVERR, RD_TIMEOUT, RECORD_CKPT_STANDS,
                   RECORD_CKPT_WRITTEN, UNIT_READ)

GENERATOR = "python3 dv/model/gen_resume_end_cases.py"
WRITTEN = RECORD_CKPT_WRITTEN
STANDS = RECORD_CKPT_STANDS

# Room for every attempt of a sweep without a CQ_HEAD write
RING_SIZE = 8

RUNFORM_ENTRIES = 400
TIMEOUT_RESET = 0x0010_0000

RESP_SLVERR = 2

READ_CODES = {"rd_decerr": RD_DECERR, "rd_slverr": RD_SLVERR, "rd_noresp": RD_TIMEOUT}


def stop_record(kind, flags):
    """Record of a resume stopped by a command. Abort wins when both are written."""
    return stopped("abort" if kind == "both" else kind, flags)


class ResumeEndCase(CkptCase):
    """A merge stopped at its first chunk read, then resumes that end near their start."""

    def __init__(self, name, seed, runs, rd_latency, b_latency, timeout=None):
        super().__init__(name, seed)
        self.case = Case(name, seed, ring_sizes=(RING_SIZE,) * 3)
        cols = u64_key()
        lengths = [self.rng.randint(8, 40) for _ in range(runs)]
        self.merge(random_runs(self.rng, lengths, 0, cols), 0, cols)
        self.case.settings.update(rd_latency=rd_latency, b_latency=b_latency)
        self.case.timeout = timeout
        self.case.checks.append("check_reads 1")
        self.add(Attempt(stopped("preempt"), stops=[("preempt", "data_ars", 1)]))
        self.sweeps = []
        self.runs = runs

    @property
    def table_burst(self):
        return self.desc.src_addr

    @property
    def first_chunk(self):
        return self.table[0][0]

    def probe(self, outcomes, stops=(), arms=(), rewalk=()):
        """Add one resume that may end with any of the outcomes. A failed outcome is
        planned and the others accepted, so expect.hex leaves room for its error record."""
        for outcome in outcomes:
            if outcome[5] not in (WRITTEN, STANDS):
                raise ValueError("a resume that does not complete must name a checkpoint")
        unique = []
        for outcome in outcomes:
            if outcome not in unique:
                unique.append(outcome)
        outcomes = sorted(unique, key=lambda outcome: outcome[0] != FAILED)
        number = len(self.attempts)
        for outcome in outcomes[1:]:
            self.case.checks.append("ckpt_expect_alt %d %d %d %d %d %d %d"
                                    % ((number,) + outcome))
        for kind, addr, value in rewalk:
            self.case.checks.append("rewalk_fault %d %s %012x %d" % (number, kind, addr, value))
        self.add(Attempt(outcomes[0], stops=list(stops), arms=list(arms)))

    # Commands alone

    def command_sweep(self, kind, distances, trigger="walk_rlast"):
        outcomes = [stop_record(kind, STANDS), stop_record(kind, WRITTEN)]
        for distance in distances:
            self.probe(outcomes, stops=[(kind, trigger, distance)])
        self.sweeps.append("CTRL %s %s cycles after walk_rlast" % (kind.upper(), span(distances)))

    def chunk_command_sweep(self, kind, distances):
        for distance in distances:
            self.probe([stop_record(kind, WRITTEN)], stops=[(kind, "data_ar", distance)])
        self.sweeps.append("CTRL %s %s cycles after data_ar" % (kind.upper(), span(distances)))

    # Faults of the check walk, of the walk after the start and of the first chunk

    def walk_fault(self, fault, value=0, kind=None, distances=()):
        code = READ_CODES[fault]
        arms = [Arm(fault, self.table_burst, value or None)]
        if fault == "rd_slverr" and value < 3:
            # The retry passes, so a command decides the end
            for distance in distances:
                self.probe([stop_record(kind, STANDS), stop_record(kind, WRITTEN)],
                           stops=[(kind, "walk_rlast", distance)], arms=arms)
            self.sweeps.append("%s on the check walk, CTRL %s at walk_rlast %s"
                               % (fault_text(fault, value), kind.upper(), span(distances)))
            return
        outcome = failed(UNIT_READ, code, flags=STANDS)
        if kind is None:
            self.probe([outcome], arms=arms)
            self.sweeps.append("%s on the check walk" % fault_text(fault, value))
            return
        for distance in distances:
            self.probe([outcome, stop_record(kind, STANDS)],
                       stops=[(kind, "table_rlast", distance)], arms=arms)
        self.sweeps.append("%s on the check walk, CTRL %s at table_rlast %s"
                           % (fault_text(fault, value), kind.upper(), span(distances)))

    def rewalk_fault(self, fault, value=0, kind=None, distances=(), trigger="walk_rlast"):
        code = READ_CODES[fault]
        rewalk = [(fault, self.table_burst, value)]
        outcome = failed(UNIT_READ, code, flags=WRITTEN)
        if fault == "rd_slverr" and value < 3:
            outcomes = [stop_record(kind, WRITTEN)]
        else:
            outcomes = [outcome]
        if kind is None:
            self.probe(outcomes, rewalk=rewalk)
            self.sweeps.append("%s on the run-table read after the check"
                               % fault_text(fault, value))
            return
        outcomes = outcomes + [stop_record(kind, WRITTEN)]
        if trigger == "walk_rlast":
            outcomes.append(stop_record(kind, STANDS))
        for distance in distances:
            self.probe(outcomes, stops=[(kind, trigger, distance)], rewalk=rewalk)
        self.sweeps.append("%s on the run-table read after the check, CTRL %s at %s %s"
                           % (fault_text(fault, value), kind.upper(), trigger, span(distances)))

    def chunk_fault(self, fault, value=0, kind=None, distances=()):
        code = READ_CODES[fault]
        arms = [Arm(fault, self.first_chunk, value or None)]
        if fault == "rd_slverr" and value < 3:
            outcomes = [stop_record(kind, WRITTEN)]
        else:
            outcomes = [failed(UNIT_READ, code, 0, 0, WRITTEN)]
        if kind is None:
            self.probe(outcomes, arms=arms)
            self.sweeps.append("%s on chunk 0 of run 0" % fault_text(fault, value))
            return
        outcomes = outcomes + [stop_record(kind, WRITTEN)]
        for distance in distances:
            self.probe(outcomes, stops=[(kind, "data_ar", distance)], arms=arms)
        self.sweeps.append("%s on chunk 0 of run 0, CTRL %s at data_ar %s"
                           % (fault_text(fault, value), kind.upper(), span(distances)))

    def ckpt_fault(self, kind, distances, trigger="walk_rlast"):
        """A started resume whose own checkpoint header answers SLVERR. Its own area lies
        apart from the loaded one, so the loaded checkpoint still stands."""
        areas = (self.desc.ckpt_addr, self.desc.ckpt_addr + AREA_B_OFFSET)
        arms = [Arm("wr_bresp", area, RESP_SLVERR) for area in areas]
        for distance in distances:
            self.add(Attempt(stop_record(kind, STANDS), stops=[(kind, trigger, distance)], arms=arms,
                             lost=["ckpt"]))
        self.sweeps.append("SLVERR on the B of the own checkpoint header, CTRL %s at %s %s"
                           % (kind.upper(), trigger, span(distances)))

    def good(self):
        self.add(Attempt(GOOD_RECORD))

    def finish(self):
        self.good()
        settings = self.case.settings
        self.case.notes.append(
            "a merge of %d runs of 16-byte entries, reads answered %d cycles after AR and B "
            "%d cycles after the last W beat, is preempted at its first chunk read. Each "
            "resume of the standing checkpoint then meets: %s. Every record must carry "
            "flag [0] or flag [1], CKPT_INFO.STANDS must equal flag [1] once idle, and the "
            "last resume must give the uninterrupted output"
            % (len(self.table), settings["rd_latency"], settings["b_latency"],
               "; ".join(self.sweeps)))
        return self


def fault_text(fault, value):
    if fault == "rd_slverr":
        return "%d SLVERR" % value
    return {"rd_decerr": "DECERR", "rd_noresp": "no response"}[fault]


def span(distances):
    distances = list(distances)
    step = distances[1] - distances[0] if len(distances) > 1 else 1
    if distances != list(range(distances[0], distances[-1] + 1, step)):
        return ", ".join(str(distance) for distance in distances)
    if step == 1:
        return "%d to %d" % (distances[0], distances[-1])
    return "%d to %d in steps of %d" % (distances[0], distances[-1], step)


# Run formation resumed and stopped around its start

class RunformEndCase(SoakCase):
    def __init__(self, name, seed, rd_latency, b_latency, stops, gap):
        super().__init__(8, seed)
        self.name = name
        self.case.name = name
        self.settings = fixed_timing(rd_latency, b_latency)
        _, desc = self.append_runform(RUNFORM_ENTRIES, 0, u64_key())

        # Stop the first job once it has started after the sweeps that follow reset. Every
        # later doorbell waits for the sweeps, so each resume has the same timing.
        first_stop = self.sweep + 2 * rd_latency + 60
        self.attempts.append({"chain": 0, "gap": 0, "stop": ("preempt", "doorbell", first_stop)})
        for kind, at, timeout in stops:
            attempt = {"chain": 0, "gap": gap, "stop": (kind, "doorbell", at)}
            if timeout:
                attempt["timeout"] = timeout
            self.attempts.append(attempt)
        self.attempts.append({"chain": 0, "gap": gap})
        self.stops = stops

    def write(self, out_dir):
        super().write(out_dir)
        path = os.path.join(out_dir, "job.txt")
        with open(path) as handle:
            lines = handle.read().rstrip("\n").split("\n")
        lines[0] = "# generated by: %s --only %s" % (GENERATOR, self.name)
        kinds = sorted({kind.upper() for kind, _, _ in self.stops})
        lines.append("notes a run formation of %d entries is preempted once it has started, "
                     "then %d resumes of its checkpoint take CTRL %s %s cycles after "
                     "their doorbell, which rings %d cycles after the last record. Each must "
                     "end with flag [0] or flag [1] and CKPT_INFO.STANDS equal to flag [1], "
                     "and the last resume forms the whole tile"
                     % (len(self.chains[0]["result"].merged), len(self.stops),
                        " and ".join(kinds), span(sorted({at for _, at, _ in self.stops})),
                        self.attempts[1]["gap"]))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")


# Whole probe, run outside make test by make probe-resume-end

MERGE_RUNS = (2, 3, 4, 16)
RD_LATENCIES = (5, 20, 57, 200)
B_LATENCIES = (1, 10, 60)
PROBE_ATTEMPTS = 200


def pieces(distances, size=100):
    distances = list(distances)
    return [distances[first : first + size] for first in range(0, len(distances), size)]


def fault_timeout(rd_latency):
    return 4 * rd_latency + 600


def split(name, seed, runs, rd_latency, b_latency, steps, timeout=None):
    """Spread sweep steps over as few cases as the rings allow."""
    plans = {}
    plan = None
    for step in steps:
        if plan is None or len(plan.attempts) + step[0] > PROBE_ATTEMPTS:
            plan = ResumeEndCase("%s_%d" % (name, len(plans)), seed + len(plans), runs,
                                 rd_latency, b_latency, timeout)
            plans[plan.case.name] = plan
        step[1](plan)
        plan.good()
    return {key: (lambda plan: lambda _: plan.finish())(plan) for key, plan in plans.items()}


def command_steps(rd_latency, full):
    last = 2 * rd_latency + 40 if full else 40
    steps = []
    for part in pieces(range(1, last + 1)):
        steps.append((len(part), lambda plan, part=part: plan.command_sweep("preempt", part)))
    steps.append((40, lambda plan: plan.command_sweep("abort", range(1, 41))))
    steps.append((40, lambda plan: plan.command_sweep("both", range(1, 41))))
    steps.append((18, lambda plan: (plan.chunk_command_sweep("preempt", range(1, 7)),
                                    plan.chunk_command_sweep("abort", range(1, 7)),
                                    plan.chunk_command_sweep("both", range(1, 7)))))
    return steps


def fault_steps(rd_latency):
    window = range(1, rd_latency + 41)
    late = range(1, 3 * rd_latency + 61)
    chunk = range(1, 2 * rd_latency + 11)
    start = START_DISTANCE
    steps = [
        (1, lambda plan: plan.walk_fault("rd_decerr")),
        (24, lambda plan: (plan.walk_fault("rd_decerr", kind="preempt", distances=range(1, 13)),
                           plan.walk_fault("rd_decerr", kind="both", distances=range(1, 13)))),
        (40, lambda plan: plan.walk_fault("rd_slverr", 2, "abort", range(1, 41))),
        (2, lambda plan: (plan.walk_fault("rd_slverr", 3), plan.walk_fault("rd_noresp"))),
        (1, lambda plan: plan.rewalk_fault("rd_decerr")),
        (7, lambda plan: plan.rewalk_fault("rd_slverr", 1, "preempt", range(1, 8), "data_ar")),
        (2, lambda plan: (plan.rewalk_fault("rd_slverr", 3), plan.rewalk_fault("rd_noresp"))),
        (1, lambda plan: plan.chunk_fault("rd_decerr")),
        (24, lambda plan: (plan.chunk_fault("rd_decerr", 0, "preempt", range(1, 13)),
                           plan.chunk_fault("rd_decerr", 0, "both", range(1, 13)))),
        (1, lambda plan: plan.chunk_fault("rd_noresp")),
        (12, lambda plan: (plan.ckpt_fault("preempt", range(start[plan.runs],
                                                            start[plan.runs] + 8)),
                           plan.ckpt_fault("abort", range(1, 5), "data_ar"))),
    ]

    # Split the long sweeps, so no case outgrows its rings
    for part in pieces(window):
        steps.append((len(part), lambda plan, part=part:
                      plan.walk_fault("rd_slverr", 1, "preempt", part)))
        steps.append((len(part), lambda plan, part=part:
                      plan.rewalk_fault("rd_decerr", 0, "preempt", part)))
    for part in pieces(late):
        steps.append((len(part), lambda plan, part=part:
                      plan.rewalk_fault("rd_slverr", 2, "abort", part)))
    for part in pieces(chunk):
        steps.append((len(part), lambda plan, part=part:
                      plan.chunk_fault("rd_slverr", 2, "abort", part)))
    return steps


def probe_cases():
    cases = {}
    seed = 2000
    for runs in MERGE_RUNS:
        for rd_latency in RD_LATENCIES:
            for b_latency in B_LATENCIES:
                seed += 10
                name = "probe_cmd_r%d_rd%d_b%d" % (runs, rd_latency, b_latency)
                cases.update(split(name, seed, runs, rd_latency, b_latency,
                                   command_steps(rd_latency, b_latency == 10)))
            seed += 10
            name = "probe_fault_r%d_rd%d" % (runs, rd_latency)
            cases.update(split(name, seed, runs, rd_latency, 10, fault_steps(rd_latency),
                               fault_timeout(rd_latency)))
    for rd_latency in RD_LATENCIES:
        for kind in ("preempt", "abort"):
            seed += 10
            start = 2 * rd_latency + 20
            stops = [(kind, at, None) for at in range(start, start + 140)]
            name = "probe_rf_rd%d_%s" % (rd_latency, kind)
            cases[name] = (lambda name, seed, rd_latency, stops: lambda _: RunformEndCase(
                name, seed, rd_latency, 10, stops, 600))(
                    name, seed, rd_latency, stops)
    return cases


# Committed cases

def commands(name, seed, runs, rd_latency, b_latency, sweeps):
    plan = ResumeEndCase(name, seed, runs, rd_latency, b_latency)
    for kind, trigger, distances in sweeps:
        if trigger == "walk_rlast":
            plan.command_sweep(kind, distances)
        else:
            plan.chunk_command_sweep(kind, distances)
    return plan.finish()


def faults(name, seed, runs, rd_latency, b_latency):
    plan = ResumeEndCase(name, seed, runs, rd_latency, b_latency, fault_timeout(rd_latency))
    start = START_DISTANCE[runs]
    around = range(start - 4, start + 5)
    plan.walk_fault("rd_decerr")
    plan.walk_fault("rd_decerr", kind="preempt", distances=range(1, 9))
    plan.walk_fault("rd_slverr", 1, "abort", around)
    plan.walk_fault("rd_slverr", 2, "both", around)
    plan.walk_fault("rd_slverr", 3)
    plan.walk_fault("rd_noresp")
    plan.good()
    plan.rewalk_fault("rd_decerr")
    plan.rewalk_fault("rd_decerr", 0, "preempt", range(start - 2, start + rd_latency + 24, 2))
    plan.rewalk_fault("rd_slverr", 2, "abort", range(start, start + 3 * rd_latency + 40, 8))
    plan.rewalk_fault("rd_slverr", 3)
    plan.rewalk_fault("rd_noresp")
    plan.good()
    plan.chunk_fault("rd_decerr")
    plan.chunk_fault("rd_decerr", 0, "both", range(rd_latency + 4, rd_latency + 18))
    plan.chunk_fault("rd_slverr", 2, "preempt", range(1, 2 * rd_latency + 11, 4))
    plan.chunk_fault("rd_noresp")
    return plan.finish()


# Cycles from walk_rlast to the first CTRL write that finds the job started,
# measured by make probe-resume-end. The committed sweeps are centred on it.
START_DISTANCE = {2: 14, 3: 15, 4: 16, 16: 28}


def level12(name):
    plan = ResumeEndCase(name, 1308, 4, 20, 10, fault_timeout(20))
    plan.command_sweep("preempt", range(12, 21))
    plan.command_sweep("both", range(14, 19))
    plan.walk_fault("rd_decerr", kind="abort", distances=range(2, 6))
    plan.rewalk_fault("rd_decerr")
    plan.chunk_fault("rd_noresp")
    plan.chunk_command_sweep("abort", range(1, 3))
    return plan.finish()


def runform(name):
    stops = [("preempt", at, None) for at in range(98, 116)]
    stops += [("abort", at, TIMEOUT_RESET if at == 98 else None) for at in range(98, 116)]
    stops += [("preempt", at, TIMEOUT_RESET) for at in range(98, 116)]
    return RunformEndCase(name, 1307, 20, 10, stops, 600)


CASES = {
    "resume_end_cmd_2": lambda name: commands(name, 1301, 2, 5, 1, [
        ("preempt", "walk_rlast", range(1, 25)), ("both", "walk_rlast", range(8, 21)),
        ("abort", "data_ar", range(1, 4))]),
    "resume_end_cmd_3": lambda name: commands(name, 1302, 3, 57, 60, [
        ("abort", "walk_rlast", range(6, 27)), ("preempt", "walk_rlast", range(30, 150, 10)),
        ("both", "data_ar", range(1, 4))]),
    "resume_end_cmd_4": lambda name: commands(name, 1303, 4, 20, 10, [
        ("preempt", "walk_rlast", range(1, 41)), ("abort", "walk_rlast", range(10, 23)),
        ("both", "walk_rlast", range(10, 23)), ("preempt", "data_ar", range(1, 5))]),
    "resume_end_cmd_16": lambda name: commands(name, 1304, 16, 200, 10, [
        ("preempt", "walk_rlast", range(20, 37)), ("abort", "walk_rlast", range(20, 37)),
        ("both", "walk_rlast", range(24, 33)), ("preempt", "walk_rlast", range(40, 480, 40)),
        ("abort", "data_ar", range(1, 4))]),
    "resume_end_faults_4": lambda name: faults(name, 1305, 4, 20, 10),
    "resume_end_faults_16": lambda name: faults(name, 1306, 16, 57, 60),
    "resume_end_l12": level12,
    "resume_end_rf": runform,
}


def write_case(plan, out_dir):
    plan.write(out_dir)
    name_generator(out_dir, GENERATOR)
    return "%-28s %3d jobs" % (os.path.basename(out_dir), len(plan.attempts))


def main():
    write_cases(CASES, write_case, probe=probe_cases)


if __name__ == "__main__":
    main()
