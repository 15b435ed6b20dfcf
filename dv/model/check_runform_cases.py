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


def whole_stream(expect, desc, order, data, label, mem=None, prefix=0):
    """Compare the output area of a job with the NumPy order, every byte compared.

    The first prefix bytes were committed before the case starts, so they come
    from mem.hex and must not be written again.
    """
    stream = data[order].tobytes()
    expected, match, write = expected_bytes(expect, desc["out_addr"], len(stream) + 64)
    problems = []
    if prefix:
        if read_bytes(mem, desc["out_addr"], prefix) != stream[:prefix] or write[:prefix].any():
            problems.append("%s: committed output in mem.hex differs from NumPy or may be "
                            "written again" % label)
    if expected[prefix : len(stream)] != stream[prefix:] or not match[prefix : len(stream)].all():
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


CKPT_BYTES = 0x100 + 8 * 4096


def image_problems(mem, desc, image, tiles, label, all_tiles=False):
    """Compare a run-formation checkpoint with the NumPy order at a tile boundary.

    Only a job whose run-table write fails checkpoints every tile.
    """
    data, order, _, _ = cross_check.runform_input(mem, desc["raw"])
    total = data.shape[0]
    lengths = np.zeros(4096, dtype=np.int64)
    count = -(-total // cross_check.TILE_ENTRIES)
    lengths[:count] = np.minimum(total - np.arange(count) * cross_check.TILE_ENTRIES,
                                 cross_check.TILE_ENTRIES)
    if tiles > count or (tiles == count and not all_tiles):
        return ["%s: checkpoint boundary at tile %d of %d" % (label, tiles, count)]
    lengths[tiles:] = 0
    boundary = min(tiles * cross_check.TILE_ENTRIES, total)
    done = int(cross_check.crc64_rows(data[order[:boundary]]).sum(dtype=np.uint64))
    header = struct.unpack_from("<IIQQQQII", image, 0x40)
    wanted = (0x4942_5343, 3 if tiles else 1, boundary, done, boundary, done,
              max(tiles - 1, 0), tiles)
    counts = np.frombuffer(image[0x100:CKPT_BYTES], dtype="<u4").reshape(2, 4096)
    problems = []
    if image[:64] != desc["raw"]:
        problems.append("%s: checkpoint descriptor copy differs from the job" % label)
    if header != wanted:
        problems.append("%s: checkpoint header differs from tile %d of the NumPy order"
                        % (label, tiles))
    if image[0x90:0x100] != bytes(0x70) or not (counts == lengths).all():
        problems.append("%s: checkpoint counts are not the %d finished tiles" % (label, tiles))
    return problems


def stop_lines(case_dir):
    stops = []
    with open(os.path.join(case_dir, "job.txt")) as handle:
        for text in handle:
            parts = text.split()
            if parts[:1] == ["stop"]:
                stops.append((parts[2], int(parts[3], 16 if parts[2] != "out" else 10)))
    return stops


def stop_tile(stop, desc, slot):
    """Tile boundary that a stop fixes for a run-formation job, or None."""
    entry_bytes = cross_check.ENTRY_BYTES[desc["entry_size"]]
    size = desc["num_entries"] * entry_bytes
    trigger, value = stop
    if trigger == "out" and slot == 0:
        return value * 64 // entry_bytes // cross_check.TILE_ENTRIES
    if trigger == "aw" and desc["out_addr"] <= value < desc["out_addr"] + size:
        return (value - desc["out_addr"]) // entry_bytes // cross_check.TILE_ENTRIES
    if trigger == "ar" and desc["src_addr"] <= value < desc["src_addr"] + size:
        if (value - desc["src_addr"]) // entry_bytes < cross_check.TILE_ENTRIES:
            return 0
    return None


def drop_ckpt_stops(stops, desc):
    """Drop the stops that land in the checkpoint write of a job already stopped."""
    while stops and stops[0][0] == "aw" and \
            desc["ckpt_addr"] <= stops[0][1] < desc["ckpt_addr"] + CKPT_BYTES:
        stops.pop(0)


def finished_tiles(mem, expect, desc, tiles, label):
    """Compare the output of the finished tiles of a job that is never resumed."""
    if tiles is None:
        return ["%s: no stop fixes the tile boundary of an aborted job" % label]
    data, order, _, _ = cross_check.runform_input(mem, desc["raw"])
    done = tiles * cross_check.TILE_ENTRIES
    stream = data[order[:done]].tobytes()
    expected, match, _ = expected_bytes(expect, desc["out_addr"], len(stream))
    if expected != stream or not match.all():
        return ["%s: output of the %d finished tiles differs from NumPy or is not fully "
                "compared" % (label, tiles)]
    return written_problems(expect, desc["table_out_addr"], 256, label)


def fault_tile(job, desc):
    """Tile 0 when a fatal read fault hits the first tile of the job, every tile when its
    run-table write fails, else None."""
    entry_bytes = cross_check.ENTRY_BYTES[desc["entry_size"]]
    if "wr_bresp_jobs" in job and int(job["wr_bresp_jobs"][0], 16) == desc["table_out_addr"]:
        return -(-desc["num_entries"] // cross_check.TILE_ENTRIES)
    addr = int(job["rd_slverr"][0], 16) if "rd_slverr" in job else None
    if addr is not None and 0 <= addr - desc["src_addr"] < cross_check.TILE_ENTRIES * entry_bytes:
        return 0
    return None


def written_problems(expect, addr, length, label):
    _, _, write = expected_bytes(expect, addr, length)
    return ["%s: may write at %012x" % (label, addr)] if write.any() else []


def stopped_checkpoint(mem, expect, desc, original, tiles, label, all_tiles=False):
    """Check the checkpoint of a stopped job when the case compares it."""
    image, match, _ = expected_bytes(expect, desc["ckpt_addr"], CKPT_BYTES)
    if not match.any():
        return []
    if not match.all():
        return ["%s: checkpoint only partly compared" % label]
    if tiles is None:
        return ["%s: checkpoint compared, but no stop fixes its tile boundary" % label]
    return image_problems(mem, original, image, tiles, label, all_tiles)


def check_case(case_dir):
    job = cross_check.load_job(os.path.join(case_dir, "job.txt"))
    mem = cross_check.load_hex(os.path.join(case_dir, "mem.hex"), 2)
    expect = cross_check.load_hex(os.path.join(case_dir, "expect.hex"), 4)
    sq_base = int(job["sq_base"][0], 16)
    cq_base = int(job["cq_base"][0], 16)
    jobs = int(job["num_desc"][0])
    stops = stop_lines(case_dir)
    problems = []
    stopped = {}
    resumed = set()
    formed = {}
    for slot in range(jobs):
        desc = descriptor(mem, sq_base + 64 * slot)
        record, _, _ = expected_bytes(expect, cq_base + 64 * slot, 64)
        status, unit, code, flags = record[3], record[4], record[5], record[6]
        label = "job %d" % slot
        stop = stops.pop(0) if status in (2, 3) and stops else None
        if status in (2, 3):
            drop_ckpt_stops(stops, desc)

        # A run formation whose src_addr breaks the four-entry rule or that has more
        # than 4,096 tiles of 8,192 entries writes nothing
        if desc["opcode"] == 2 and (unit, code) == (1, 1):
            entry_bytes = cross_check.ENTRY_BYTES.get(desc["entry_size"], 64)
            if desc["src_addr"] % (4 * entry_bytes) == 0 and desc["num_entries"] <= 4096 * 8192:
                problems.append("%s: DESC_BAD for a descriptor NumPy finds good" % label)
            for name in ("out_addr", "table_out_addr", "ckpt_addr"):
                problems += written_problems(expect, desc[name], 256, label)
            continue

        # A stopped run formation is judged by its checkpoint and the resume that follows
        if desc["opcode"] == 2 and status != 0:
            stopped[desc["ckpt_addr"]] = desc
            tiles = stop_tile(stop, desc, slot) if stop else fault_tile(job, desc)
            all_tiles = stop is None and (unit, code) == (6, 0x40)
            problems += stopped_checkpoint(mem, expect, desc, desc, tiles, label, all_tiles)

            # An abort clears CTRL.ENABLE, so the last job of a case may be an aborted one
            if status == 2 and slot == jobs - 1:
                problems += finished_tiles(mem, expect, desc, tiles, label)
                resumed.add(desc["ckpt_addr"])
            continue
        if desc["opcode"] == 3:
            original = stopped.get(desc["src_addr"])
            image = None
            if original is None:
                image = read_bytes(mem, desc["src_addr"], CKPT_BYTES)
                original = descriptor(mem, desc["src_addr"])
                if original["opcode"] != 2:
                    problems.append("%s: resume of a checkpoint that no job of the case "
                                    "wrote" % label)
                    continue
                tiles = struct.unpack_from("<I", image, 0x6C)[0]
                bad = image_problems(mem, original, image, tiles, label)
            else:
                image, bad = None, []
            resumed.add(desc["src_addr"])

            # A checkpoint that breaks the tile-boundary rules fails and writes nothing
            if bad:
                if (status, unit, code, flags) != (1, 1, 3, 2) or any(record[0x10:0x30]):
                    problems.append("%s: resume of a bad checkpoint (%s) is not CKPT_BAD with "
                                    "flag [1] and zero counts" % (label, bad[0]))
                problems += written_problems(expect, desc["ckpt_addr"], CKPT_BYTES, label)
                continue
            if status != 0 and flags & 2:
                problems += written_problems(expect, desc["ckpt_addr"], CKPT_BYTES, label)
                continue
            if status != 0:
                stopped[desc["ckpt_addr"]] = original
                tiles = stop_tile(stop, original, slot) if stop else None
                problems += stopped_checkpoint(mem, expect, desc, original, tiles, label)
                continue
            data, order, _, _ = cross_check.runform_input(mem, original["raw"])
            prefix = 0
            if image is not None:
                prefix = struct.unpack_from("<Q", image, 0x48)[0] * data.shape[1]
            problems += whole_stream(expect, original, order, data, label, mem, prefix)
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
    for addr in stopped:
        if addr not in resumed:
            problems.append("a stopped job with checkpoint %012x is never resumed" % addr)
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
