#!/usr/bin/env python3
# NumPy cross-check of the run-formation and read-port cases

import argparse
import os
import struct
import sys

import numpy as np

import cross_check
from cross_check import expected_bytes, read_bytes


def descriptor(mem, addr):
    desc = read_bytes(mem, addr, 64)
    fields = dict(zip(("opcode", "entry_size", "tag", "num_runs", "num_cols"),
                      struct.unpack_from("<BBHHB", desc, 0)))
    fields.update(zip(("src_addr", "out_addr", "ckpt_addr"), struct.unpack_from("<QQQ", desc, 8)))
    fields.update(zip(("num_entries", "table_out_addr"), struct.unpack_from("<QQ", desc, 0x30)))
    fields["raw"] = desc
    return fields


def whole_stream(expect, desc, order, data, label):
    """Compare the output area of a job with the NumPy order, every byte compared."""
    stream = data[order].tobytes()
    expected, match, write = expected_bytes(expect, desc["out_addr"], len(stream) + 64)
    problems = []
    if expected[: len(stream)] != stream or not match[: len(stream)].all():
        problems.append("%s: output differs from the NumPy order or is not fully compared"
                        % label)
    if write[len(stream) :].any():
        problems.append("%s: bytes past the output may be written" % label)
    return problems


def good_totals(expect, cq_base, slot, data, label):
    record, match, _ = expected_bytes(expect, cq_base + 64 * slot, 64)
    total = data.shape[0]
    total_sum = int(cross_check.crc64_rows(data).sum(dtype=np.uint64)) if total else 0
    found = struct.unpack_from("<QQQQ", record, 0x10)
    if record[3] != 0 or not match[:0x30].all():
        return ["%s: record is not a good, fully compared record" % label]
    if found != (total, total_sum, total, total_sum):
        return ["%s: record totals differ from NumPy" % label]
    return []


def checkpoint_problems(mem, expect, desc, stop_beats, label):
    """Check a compared run-formation checkpoint against the tiles finished before the stop."""
    image, match, _ = expected_bytes(expect, desc["ckpt_addr"], 0x100 + 8 * 4096)
    if not match.any():
        return []
    if not match.all():
        return ["%s: checkpoint only partly compared" % label]
    entry_bytes = cross_check.ENTRY_BYTES[desc["entry_size"]]
    tiles = stop_beats * 64 // entry_bytes // cross_check.TILE_ENTRIES
    boundary = tiles * cross_check.TILE_ENTRIES
    data, order, _, _ = cross_check.runform_input(mem, desc["raw"])
    done = int(cross_check.crc64_rows(data[order[:boundary]]).sum(dtype=np.uint64))
    header = struct.unpack_from("<IIQQQQII", image, 0x40)
    wanted = (0x4942_5343, 3 if tiles else 1, boundary, done, boundary, done,
              max(tiles - 1, 0), tiles)
    counts = np.frombuffer(image[0x100:], dtype="<u4").reshape(2, 4096)
    lengths = np.zeros(4096, dtype=np.int64)
    lengths[:tiles] = cross_check.TILE_ENTRIES
    problems = []
    if image[:64] != desc["raw"]:
        problems.append("%s: checkpoint descriptor copy differs from the job" % label)
    if header != wanted:
        problems.append("%s: checkpoint header differs from tile %d of the NumPy order"
                        % (label, tiles))
    if image[0x90:0x100] != bytes(0x70) or not (counts == lengths).all():
        problems.append("%s: checkpoint counts are not the %d finished tiles" % (label, tiles))
    return problems


def check_case(case_dir):
    job = cross_check.load_job(os.path.join(case_dir, "job.txt"))
    mem = cross_check.load_hex(os.path.join(case_dir, "mem.hex"), 2)
    expect = cross_check.load_hex(os.path.join(case_dir, "expect.hex"), 4)
    sq_base = int(job["sq_base"][0], 16)
    cq_base = int(job["cq_base"][0], 16)
    jobs = int(job["num_desc"][0])
    problems = []
    stopped = {}
    formed = {}
    for slot in range(jobs):
        desc = descriptor(mem, sq_base + 64 * slot)
        record, _, _ = expected_bytes(expect, cq_base + 64 * slot, 64)
        label = "job %d" % slot

        # A stopped run formation is judged by the resume that follows it
        if desc["opcode"] == 2 and record[3] != 0:
            stopped[desc["ckpt_addr"]] = desc
            if "stop" in job and job["stop"][1] == "out":
                problems += checkpoint_problems(mem, expect, desc, int(job["stop"][2]), label)
            continue
        if desc["opcode"] == 3:
            original = stopped.pop(desc["src_addr"], None)
            if original is None:
                problems.append("%s: resume of a checkpoint that no job of the case wrote" % label)
                continue
            data, order, _, _ = cross_check.runform_input(mem, original["raw"])
            problems += whole_stream(expect, original, order, data, label)
            problems += good_totals(expect, cq_base, slot, data, label)
            continue

        # A merge over a formed run table must give the stable sort of the whole input
        if desc["opcode"] == 1 and desc["src_addr"] in formed:
            source = formed[desc["src_addr"]]
            data, _, _, _ = cross_check.runform_input(mem, source["raw"])
            keys = cross_check.sort_keys(data, struct.unpack_from("<4I", source["raw"], 0x20),
                                         source["num_cols"])
            order = np.lexsort([np.arange(data.shape[0])] + keys[::-1])
            problems += whole_stream(expect, desc, order, data, label)
            problems += good_totals(expect, cq_base, slot, data, label)
            continue
        problems += cross_check.check_job(mem, expect, cq_base, slot, sq_base + 64 * slot)
        if desc["opcode"] == 2:
            formed[desc["table_out_addr"]] = desc
    for desc in stopped.values():
        problems.append("a stopped job with checkpoint %012x is never resumed" % desc["ckpt_addr"])
    return jobs, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="+", help="case directories")
    args = parser.parse_args()
    failed = 0
    checked = 0
    for case_dir in args.cases:
        if not os.path.exists(os.path.join(case_dir, "job.txt")):
            print("FAIL cross-check: %s has no job.txt" % case_dir)
            sys.exit(1)
        jobs, problems = check_case(case_dir)
        for problem in problems:
            print("  %s: %s" % (os.path.basename(case_dir), problem))
        print("cross-check: %-22s %2d jobs %s" % (os.path.basename(case_dir), jobs,
                                                   "FAIL" if problems else "ok"))
        sys.stdout.flush()
        failed += bool(problems)
        checked += 1
    if failed:
        print("FAIL cross-check: %d case(s) disagree with NumPy" % failed)
        sys.exit(1)
    print("PASS cross-check: %d cases agree with NumPy" % checked)


if __name__ == "__main__":
    main()
