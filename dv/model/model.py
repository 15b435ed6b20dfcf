# Ironbridge-Sort transaction-level model

import struct
from dataclasses import dataclass, field

from crc64 import MASK64, crc64_xz
from image import LINE, Expect
from keynorm import Column, normalize, width_fits_type

# Opcodes and statuses
MERGE = 1
RUN_FORMATION = 2
RESUME = 3

GOOD = 0
FAILED = 1
ABORTED = 2
PREEMPTED = 3

# Units and error codes
UNIT_JOB = 1
UNIT_READ = 2
UNIT_WRITE = 6
UNIT_INTEGRITY = 7

DESC_BAD = 0x01
RUN_BAD = 0x02
CKPT_BAD = 0x03
UNSUPPORTED = 0x04
RD_SLVERR = 0x10
RD_DECERR = 0x11
RD_TIMEOUT = 0x12
WR_RESP = 0x40
WR_TIMEOUT = 0x41
IN_ORDER = 0x50
COUNT = 0x52
CHECKSUM = 0x53

# Counter registers
COUNTERS = {
    "ECC_PAY_CORR": 0x100, "ECC_PAY_UNCORR": 0x104, "ECC_KEY_CORR": 0x108,
    "ECC_KEY_UNCORR": 0x10C, "RD_RETRY": 0x110, "RD_SLVERR": 0x114, "RD_DECERR": 0x118,
    "RD_TIMEOUT": 0x11C, "RD_STRAY": 0x120, "WR_ERR": 0x124, "WR_TIMEOUT": 0x128,
    "WR_STRAY": 0x12C, "IN_ORDER": 0x130, "OUT_ORDER": 0x134, "ERR_DROPPED": 0x138,
    "STATE_CORR": 0x13C, "STATE_UNCORR": 0x140, "TREE_PARITY": 0x144,
    "JOBS_DONE": 0x180, "JOBS_FAILED": 0x184, "OUT_ENTRIES_LO": 0x190,
}

ENTRY_BYTES = {0: 16, 1: 32, 2: 64}
ENTRIES_PER_CHUNK = 4
RUN_ENTRY_BYTES = 16
TABLE_BURST = 256
OUT_BURST = 256
MAX_RUN_LENGTH = (1 << 30) - 1
MAX_KEY_BYTES = 16
DEFAULT_TIMEOUT = 0x0010_0000
TILE_ENTRIES = 8192
MAX_RUNFORM_TILES = 4096

DESCRIPTOR_FORMAT = "<BBHHBBQQQ4IQQ"
RECORD_FORMAT = "<HBBBBBBIIQQQQQQ"
RECORD_FIELDS = {
    "tag": (0x00, 2), "opcode": (0x02, 1), "status": (0x03, 1), "unit": (0x04, 1),
    "code": (0x05, 1), "flags": (0x06, 1), "run": (0x08, 4), "offset": (0x0C, 4),
    "out_count": (0x10, 8), "out_sum": (0x18, 8), "in_count": (0x20, 8),
    "in_sum": (0x28, 8), "cycles": (0x30, 8),
}


@dataclass
class Descriptor:
    opcode: int = MERGE
    entry_size: int = 0
    tag: int = 0
    num_runs: int = 1
    num_cols: int = 1
    flags: int = 0
    src_addr: int = 0
    out_addr: int = 0
    ckpt_addr: int = 0
    cols: tuple = (0, 0, 0, 0)
    num_entries: int = 0
    table_out_addr: int = 0

    def pack(self):
        return struct.pack(DESCRIPTOR_FORMAT, self.opcode, self.entry_size, self.tag,
                           self.num_runs, self.num_cols, self.flags, self.src_addr,
                           self.out_addr, self.ckpt_addr, *self.cols, self.num_entries,
                           self.table_out_addr)

    @classmethod
    def unpack(cls, data):
        fields = struct.unpack(DESCRIPTOR_FORMAT, data)
        return cls(*fields[:9], tuple(fields[9:13]), *fields[13:])

    def columns(self):
        return [Column.unpack(word) for word in self.cols[: self.num_cols]]


@dataclass
class Record:
    tag: int = 0
    opcode: int = 0
    status: int = GOOD
    unit: int = 0
    code: int = 0
    flags: int = 0
    run: int = 0
    offset: int = 0
    out_count: int = 0
    out_sum: int = 0
    in_count: int = 0
    in_sum: int = 0
    dont_care: tuple = ()

    def pack(self):
        return struct.pack(RECORD_FORMAT, self.tag, self.opcode, self.status, self.unit,
                           self.code, self.flags, 0, self.run, self.offset, self.out_count,
                           self.out_sum, self.in_count, self.in_sum, 0, 0)

    def match_mask(self):
        mask = (1 << LINE) - 1
        for name in ("cycles",) + tuple(self.dont_care):
            start, size = RECORD_FIELDS[name]
            mask &= ~(((1 << size) - 1) << start)
        return mask


@dataclass
class Fault:
    kind: str
    addr: int
    value: int = 0

    def line(self):
        if self.kind in ("rd_slverr", "wr_bresp"):
            return "%s %012x %d" % (self.kind, self.addr, self.value)
        return "%s %012x" % (self.kind, self.addr)


@dataclass
class Options:
    levels: int = 12
    unsupported_runform: bool = False
    unsupported_resume: bool = False
    ckpt_manager: bool = True


@dataclass
class JobResult:
    descriptor: Descriptor
    record: Record
    stream: bytes = b""
    stream_exact: bool = True
    order: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    notes: list = field(default_factory=list)
    unchecked: set = field(default_factory=set)
    table: list = field(default_factory=list)
    merged: list = field(default_factory=list)
    out_addr: int = None
    writes: list = field(default_factory=list)

    @property
    def good(self):
        return self.record.status == GOOD


class JobFault(Exception):
    def __init__(self, unit, code, run=0, offset=0, note=""):
        super().__init__(note)
        self.unit = unit
        self.code = code
        self.run = run
        self.offset = offset
        self.note = note


def descriptor_problem(desc, options):
    """Return why a descriptor fails with DESC_BAD, or None."""
    if desc.opcode not in (MERGE, RUN_FORMATION, RESUME):
        return "opcode out of range"
    for name in ("src_addr", "out_addr", "ckpt_addr", "table_out_addr"):
        if getattr(desc, name) >> 48:
            return name + " has bits set above bit 47"
    if desc.opcode == RESUME:
        for name in ("src_addr", "ckpt_addr"):
            if getattr(desc, name) % 256:
                return name + " not 256-byte aligned"
        unused = ("entry_size", "num_runs", "num_cols", "flags", "out_addr", "num_entries",
                  "table_out_addr")
        if any(getattr(desc, name) for name in unused) or any(desc.cols):
            return "field unused by resume not 0"
        return None
    if desc.entry_size not in ENTRY_BYTES:
        return "entry size out of range"
    if desc.opcode == MERGE and not 1 <= desc.num_runs <= 1 << options.levels:
        return "run count out of range"
    if not 1 <= desc.num_cols <= 4:
        return "column count out of range"
    if desc.flags:
        return "flags not 0"
    if any(desc.cols[desc.num_cols:]):
        return "column beyond num_cols not 0"
    if desc.opcode == MERGE and (desc.num_entries or desc.table_out_addr):
        return "field unused by merge not 0"
    if desc.opcode == RUN_FORMATION and desc.num_runs:
        return "field unused by run formation not 0"
    if desc.opcode == RUN_FORMATION and desc.num_entries > MAX_RUNFORM_TILES * TILE_ENTRIES:
        return "more than %d tiles" % MAX_RUNFORM_TILES

    entry_bytes = ENTRY_BYTES[desc.entry_size]
    key_bytes = 0
    for col in desc.columns():
        if col.reserved:
            return "column reserved bits not 0"
        if not col.null_en and (col.nulls_last or col.null_offset or col.null_bit):
            return "null fields set without null_en"
        if not width_fits_type(col):
            return "column width does not fit its type"
        if col.offset + col.width > entry_bytes:
            return "column outside the entry"
        if col.null_en and col.null_offset >= entry_bytes:
            return "null byte outside the entry"
        key_bytes += col.width
    if key_bytes > MAX_KEY_BYTES:
        return "column widths sum to more than 16 bytes"

    aligned = ["out_addr", "ckpt_addr"]
    if desc.opcode == MERGE:
        aligned.append("src_addr")
    else:
        aligned.append("table_out_addr")
        if desc.src_addr % (ENTRIES_PER_CHUNK * entry_bytes):
            return "src_addr not aligned to four entries"
    for name in aligned:
        if getattr(desc, name) % 256:
            return name + " not 256-byte aligned"
    return None


def run_entry_problem(base, length, reserved, entry_bytes):
    """Return why a run-table entry fails with RUN_BAD, or None."""
    if base % (ENTRIES_PER_CHUNK * entry_bytes):
        return "base not aligned to four entries"
    if base >> 48:
        return "base bits [63:48] not 0"
    if length > MAX_RUN_LENGTH:
        return "length above 2**30 - 1"
    if reserved:
        return "reserved word not 0"
    return None


def chunks(length):
    return -(-length // ENTRIES_PER_CHUNK)


def read_faults(memory, desc, table, faults):
    """Apply read faults to this job's bursts. Returns counter updates or raises JobFault."""
    counters = {}
    entry_bytes = ENTRY_BYTES[desc.entry_size]
    chunk_bytes = ENTRIES_PER_CHUNK * entry_bytes
    table_end = desc.src_addr + desc.num_runs * RUN_ENTRY_BYTES

    def locate(addr):
        # Name the failed chunk by its first entry, and a control read by run 0
        if desc.src_addr <= addr < table_end and (addr - desc.src_addr) % TABLE_BURST == 0:
            return 0, 0
        for run, (base, length, _) in enumerate(table):
            if base <= addr < base + chunks(length) * chunk_bytes:
                if (addr - base) % chunk_bytes == 0:
                    return run, (addr - base) // chunk_bytes * ENTRIES_PER_CHUNK
        return None

    located = [(fault, locate(fault.addr)) for fault in faults if fault.kind.startswith("rd_")]
    located = [(fault, where) for fault, where in located if where is not None]
    fatal = None
    for fault, (run, offset) in located:
        if fault.kind == "rd_slverr":
            attempts = min(fault.value, 3)
            counters["RD_SLVERR"] = counters.get("RD_SLVERR", 0) + attempts
            counters["RD_RETRY"] = counters.get("RD_RETRY", 0) + min(attempts, 2)
            if attempts == 3:
                fatal = JobFault(UNIT_READ, RD_SLVERR, run, offset, "third SLVERR")
        elif fault.kind == "rd_decerr":
            counters["RD_DECERR"] = counters.get("RD_DECERR", 0) + 1
            fatal = JobFault(UNIT_READ, RD_DECERR, run, offset, "DECERR")
        elif fault.kind == "rd_noresp":
            counters["RD_TIMEOUT"] = counters.get("RD_TIMEOUT", 0) + 1
            fatal = JobFault(UNIT_READ, RD_TIMEOUT, run, offset, "read timeout")
        else:
            raise ValueError("unknown read fault " + fault.kind)
        if fatal and len(located) > 1:
            raise ValueError("a job takes at most one read fault when one is fatal")
    return counters, fatal


def write_fault(desc, total_bytes, faults):
    """Return (fault, burst index) for an output burst fault of this job, or (None, None)."""
    bursts = -(-total_bytes // OUT_BURST)
    for fault in faults:
        if fault.kind not in ("wr_bresp", "wr_nob"):
            continue
        delta = fault.addr - desc.out_addr
        if 0 <= delta < bursts * OUT_BURST and delta % OUT_BURST == 0:
            return fault, delta // OUT_BURST
    return None, None


def burst_first_entry(result, burst):
    """Run and entry offset of the first entry of one output burst of a merge."""
    entry_bytes = ENTRY_BYTES[result.descriptor.entry_size]
    position = burst * OUT_BURST // entry_bytes
    if position >= len(result.merged):
        raise ValueError("output burst %d is past the end of the output" % burst)
    _, run, index, _ = result.merged[position]
    return run, index


def merge_job(memory, desc, faults, options):
    entry_bytes = ENTRY_BYTES[desc.entry_size]
    cols = desc.columns()
    result = JobResult(desc, Record(tag=desc.tag, opcode=desc.opcode))

    # Check the run table
    table = []
    for run in range(desc.num_runs):
        base, length, reserved = struct.unpack(
            "<QII", memory.read(desc.src_addr + run * RUN_ENTRY_BYTES, RUN_ENTRY_BYTES))
        table.append((base, length, reserved))
    bad_run = next((run for run, entry in enumerate(table)
                    if run_entry_problem(*entry, entry_bytes)), None)
    table_fault = None
    if bad_run is None:
        counters, table_fault = read_faults(memory, desc, table, faults)
        result.counters.update(counters)

    # Gather runs and their keys
    entries = []
    keys = []
    in_order = None
    if bad_run is None:
        for run, (base, length, _) in enumerate(table):
            previous = None
            for index in range(length):
                entry = memory.read(base + index * entry_bytes, entry_bytes)
                key = normalize(entry, cols)
                if previous is not None and key < previous:
                    # Which of two unsorted runs is found first depends on timing
                    if in_order and in_order.run != run:
                        raise ValueError("only one run of a job may be unsorted")
                    in_order = in_order or JobFault(UNIT_INTEGRITY, IN_ORDER, run, index,
                                                    "entry below its predecessor")
                previous = key
                entries.append(entry)
                keys.append((key, run, index))

    # Merge on (normalized key, run index) and keep run order for equal pairs
    order = sorted(range(len(keys)), key=lambda i: keys[i])
    result.order = [keys[i][1:] for i in order]
    stream = b"".join(entries[i] for i in order)
    result.stream = stream
    sums = [crc64_xz(entry) for entry in entries]
    result.table = table
    result.merged = [keys[i] + (sums[i],) for i in order]
    total_sum = sum(sums) & MASK64
    total = len(entries)

    # Pick the first fatal fault
    if bad_run is not None:
        problem = run_entry_problem(*table[bad_run], entry_bytes)
        fatal = JobFault(UNIT_JOB, RUN_BAD, bad_run, 0, problem)
    else:
        fatal = table_fault
        if in_order:
            if fatal:
                raise ValueError("an unsorted run and a fatal read fault in one job")
            fatal = in_order
            result.counters["IN_ORDER"] = 1
            result.unchecked.add("OUT_ORDER")
            result.notes.append("OUT_ORDER is not checked because the low entry can reach "
                                "the output check while the job drains")
    out_fault, burst = write_fault(desc, len(stream), faults)
    if out_fault and fatal:
        raise ValueError("a write fault and another fatal fault in one job")

    record = result.record
    if fatal is None and out_fault is None:
        record.out_count = record.in_count = total
        record.out_sum = record.in_sum = total_sum
        result.counters["JOBS_DONE"] = 1
        result.counters["OUT_ENTRIES_LO"] = total
        return result

    record.status = FAILED
    result.stream_exact = False
    result.counters["JOBS_FAILED"] = 1
    if fatal and fatal.code == RUN_BAD:
        record.unit, record.code, record.run = fatal.unit, fatal.code, fatal.run
        record.dont_care = ("in_count", "in_sum")
        result.notes.append(
            "run %d: %s. Earlier runs may have been read, so in_count and in_sum are not "
            "compared. The bad run never shows a key, so nothing can be output." % (
                fatal.run, fatal.note))
        return result
    if fatal:
        record.unit, record.code = fatal.unit, fatal.code
        record.run, record.offset = fatal.run, fatal.offset
        record.dont_care = ("out_count", "out_sum", "in_count", "in_sum")
        result.notes.append(
            "%s at run %d offset %d, so the record counts and sums and the output area are "
            "timing dependent and not compared" % (fatal.note, fatal.run, fatal.offset))
        return result

    # An output burst fault names the run and entry offset of the burst's first entry, and
    # every input entry has arrived by then
    if out_fault.kind == "wr_bresp":
        record.unit, record.code = UNIT_WRITE, WR_RESP
        result.counters["WR_ERR"] = 1
    else:
        record.unit, record.code = UNIT_WRITE, WR_TIMEOUT
        result.counters["WR_TIMEOUT"] = 1
    record.run, record.offset = burst_first_entry(result, burst)
    record.in_count, record.in_sum = total, total_sum
    last_burst = burst == -(-len(stream) // OUT_BURST) - 1
    if last_burst:
        acked = burst * OUT_BURST // entry_bytes
        record.out_count = acked
        record.out_sum = sum(crc64_xz(stream[i * entry_bytes : (i + 1) * entry_bytes])
                             for i in range(acked)) & MASK64
        result.notes.append(
            "%s on the last output burst, so out_count covers the %d entries of the "
            "earlier bursts and the output area is not compared" % (out_fault.kind, acked))
    else:
        record.dont_care = ("out_count", "out_sum")
        result.notes.append(
            "%s on output burst %d, so out_count, out_sum and the output area are timing "
            "dependent and not compared" % (out_fault.kind, burst))
    return result


def runform_job(memory, desc, options):
    entry_bytes = ENTRY_BYTES[desc.entry_size]
    cols = desc.columns()
    total = desc.num_entries
    result = JobResult(desc, Record(tag=desc.tag, opcode=desc.opcode))

    # Read the input array once
    data = memory.read(desc.src_addr, total * entry_bytes)
    entries = [data[index * entry_bytes : (index + 1) * entry_bytes] for index in range(total)]
    keys = [normalize(entry, cols) for entry in entries]
    sums = [crc64_xz(entry) for entry in entries]

    # Sort every tile on (normalized key, input position)
    for tile, first in enumerate(range(0, total, TILE_ENTRIES)):
        last = min(first + TILE_ENTRIES, total)
        order = sorted(range(first, last), key=lambda position: (keys[position], position))
        result.table.append((desc.out_addr + first * entry_bytes, last - first, 0))
        result.merged += [(keys[p], tile, p - first, sums[p]) for p in order]
        result.order += [(tile, p) for p in order]
    result.stream = b"".join(entries[position] for _, position in result.order)

    # Append the formed run table
    if result.table:
        table = b"".join(struct.pack("<QII", *entry) for entry in result.table)
        result.writes.append((desc.table_out_addr, table, True))
    result.notes.append("%d input entries form %d run(s), run t at out_addr + t x %d x %d, "
                        "and the run table at table_out_addr" % (
                            total, len(result.table), TILE_ENTRIES, entry_bytes))

    record = result.record
    record.out_count = record.in_count = total
    record.out_sum = record.in_sum = sum(sums) & MASK64
    result.counters["JOBS_DONE"] = 1
    result.counters["OUT_ENTRIES_LO"] = total
    return result


CKPT_MAGIC = 0x4942_5343
CKPT_HEADER = 0x100
CKPT_FORMAT = "<IIQQQQII"
CKPT_VALID = 1
CKPT_LAST_PAIR = 2

RECORD_CKPT_WRITTEN = 1
RECORD_CKPT_STANDS = 2

def checkpoint_bytes(levels):
    return CKPT_HEADER + 8 * (1 << levels)


def areas_overlap(first, second, levels):
    """Two checkpoint areas of one build share a byte."""
    return abs(first - second) < checkpoint_bytes(levels)


def own_area_fault(desc, faults, levels):
    """Return the first refused or withheld B in the job's own checkpoint area, or None."""
    for fault in faults:
        if fault.kind in ("wr_bresp", "wr_nob") and \
                0 <= fault.addr - desc.ckpt_addr < checkpoint_bytes(levels):
            return fault
    return None


def started_resume_flags(src_addr, ckpt_addr, write_ok, levels):
    """Record flags of a started resume that wrote the counts it reached.

    A failed write in an area apart from the loaded one leaves the loaded checkpoint
    standing. An own area that overlaps the loaded one counts as the loaded area.
    """
    if write_ok:
        return RECORD_CKPT_WRITTEN
    if areas_overlap(src_addr, ckpt_addr, levels):
        return 0
    return RECORD_CKPT_STANDS


@dataclass
class Checkpoint:
    descriptor: Descriptor
    magic: int = CKPT_MAGIC
    flags: int = CKPT_VALID
    out_count: int = 0
    out_sum: int = 0
    in_count: int = 0
    in_sum: int = 0
    last_run: int = 0
    tiles_done: int = 0
    last_key: int = 0
    committed: list = field(default_factory=list)
    arrived: list = field(default_factory=list)

    def pack(self, levels=12):
        runs = 1 << levels
        if len(self.committed) > runs or len(self.arrived) > runs:
            raise ValueError("more counts than the checkpoint holds")
        header = self.descriptor.pack() + struct.pack(
            CKPT_FORMAT, self.magic, self.flags, self.out_count, self.out_sum, self.in_count,
            self.in_sum, self.last_run, self.tiles_done)
        header += self.last_key.to_bytes(32, "little")
        header += bytes(CKPT_HEADER - len(header))
        committed = list(self.committed) + [0] * (runs - len(self.committed))
        arrived = list(self.arrived) + [0] * (runs - len(self.arrived))
        return header + struct.pack("<%dI" % runs, *committed) + struct.pack("<%dI" % runs,
                                                                              *arrived)

    @classmethod
    def unpack(cls, data, levels=12):
        runs = 1 << levels
        fields = struct.unpack_from(CKPT_FORMAT, data, 0x40)
        return cls(Descriptor.unpack(data[:64]), *fields,
                   int.from_bytes(data[0x70:0x90], "little"),
                   list(struct.unpack_from("<%dI" % runs, data, CKPT_HEADER)),
                   list(struct.unpack_from("<%dI" % runs, data, CKPT_HEADER + 4 * runs)))


def stop_points(result):
    """Committed output counts at which an abort can leave a checkpoint."""
    entry_bytes = ENTRY_BYTES[result.descriptor.entry_size]
    return range(0, len(result.merged), OUT_BURST // entry_bytes)


def arrived_choices(length, committed):
    """Legal arrived counts of one run, from its committed count up to its length."""
    return [count for count in range(committed, length + 1)
            if count % ENTRIES_PER_CHUNK == 0 or count == length]


def committed_counts(result, out_count):
    committed = [0] * len(result.table)
    for _, run, _, _ in result.merged[:out_count]:
        committed[run] += 1
    return committed


def merge_checkpoint(result, out_count, arrived):
    """Checkpoint of a merge job stopped after out_count committed entries.

    arrived[r] depends on timing in hardware, so the caller picks it from
    arrived_choices(). Every other field follows from out_count, because the
    merge is stable.
    """
    if out_count not in stop_points(result):
        raise ValueError("%d is not a burst boundary before the last burst" % out_count)
    committed = committed_counts(result, out_count)
    for run, (_, length, _) in enumerate(result.table):
        if arrived[run] not in arrived_choices(length, committed[run]):
            raise ValueError("run %d: arrived count %d is not legal" % (run, arrived[run]))

    done = result.merged[:out_count]
    last_key, last_run = done[-1][:2] if done else (0, 0)
    in_sum = sum(crc for _, run, index, crc in result.merged if index < arrived[run])
    return Checkpoint(result.descriptor, flags=CKPT_VALID | (CKPT_LAST_PAIR if done else 0),
                      out_count=out_count, out_sum=sum(item[3] for item in done) & MASK64,
                      in_count=sum(arrived), in_sum=in_sum & MASK64, last_run=last_run,
                      last_key=last_key, committed=committed, arrived=list(arrived))


def runform_checkpoint(result, out_count):
    """Checkpoint of a run-formation job stopped after out_count committed entries.

    The checkpoint falls back to the last whole tile, and its committed and
    arrived counts are the lengths of the finished tiles.
    """
    if out_count not in stop_points(result):
        raise ValueError("%d is not a burst boundary before the last burst" % out_count)
    tiles_done = out_count // TILE_ENTRIES
    boundary = tiles_done * TILE_ENTRIES
    done = result.merged[:boundary]
    total = sum(item[3] for item in done) & MASK64
    committed = [length if tile < tiles_done else 0
                 for tile, (_, length, _) in enumerate(result.table)]
    last_key, last_run = done[-1][:2] if done else (0, 0)
    return Checkpoint(result.descriptor, flags=CKPT_VALID | (CKPT_LAST_PAIR if done else 0),
                      out_count=boundary, out_sum=total, in_count=boundary, in_sum=total,
                      last_run=last_run, tiles_done=tiles_done, last_key=last_key,
                      committed=committed, arrived=list(committed))


def checkpoint_image(result, out_count, arrived=None, levels=12):
    if result.descriptor.opcode == RUN_FORMATION:
        return runform_checkpoint(result, out_count).pack(levels)
    return merge_checkpoint(result, out_count, arrived).pack(levels)


def header_problem(ckpt, options):
    """Return why a loaded checkpoint fails before its run lengths are known, or None."""
    if ckpt.magic != CKPT_MAGIC:
        return "magic 0x%08x" % ckpt.magic
    if not ckpt.flags & CKPT_VALID:
        return "valid flag clear"
    desc = ckpt.descriptor
    if desc.opcode not in (MERGE, RUN_FORMATION):
        return "descriptor copy has opcode %d" % desc.opcode
    problem = descriptor_problem(desc, options)
    if problem:
        return "descriptor copy: " + problem
    if sum(ckpt.committed) != ckpt.out_count:
        return "committed counts sum to %d, out_count is %d" % (sum(ckpt.committed),
                                                               ckpt.out_count)
    if desc.opcode == RUN_FORMATION and (ckpt.in_count, ckpt.in_sum) != (ckpt.out_count,
                                                                          ckpt.out_sum):
        return "input totals differ from the output totals at the tile boundary"
    return None


def bounds_problem(ckpt, lengths):
    """Return why committed[r] <= arrived[r] <= length fails, or None."""
    for run, (committed, arrived) in enumerate(zip(ckpt.committed, ckpt.arrived)):
        length = lengths[run] if run < len(lengths) else 0
        if not committed <= arrived <= length:
            return "run %d: committed %d, arrived %d, length %d" % (run, committed, arrived,
                                                                   length)
    if ckpt.descriptor.opcode == RUN_FORMATION:
        whole = [length if tile < ckpt.tiles_done else 0 for tile, length in enumerate(lengths)]
        if ckpt.tiles_done > len(lengths) or ckpt.committed[: len(whole)] != whole:
            return "committed counts are not the %d finished tiles" % ckpt.tiles_done
        if ckpt.arrived[: len(whole)] != whole:
            return "arrived counts are not the %d finished tiles" % ckpt.tiles_done
    return None


def resume_job(memory, desc, faults, options):
    result = JobResult(desc, Record(tag=desc.tag, opcode=desc.opcode))
    record = result.record

    # Load and check the checkpoint
    image = memory.read(desc.src_addr, checkpoint_bytes(options.levels))
    ckpt = Checkpoint.unpack(image, options.levels)
    problem = header_problem(ckpt, options)
    full = None
    if problem is None:
        original = ckpt.descriptor
        if original.opcode == MERGE:
            full = merge_job(memory, original, faults, options)
        else:
            full = runform_job(memory, original, options)
        if full.record.code == RUN_BAD:
            full.record.tag, full.record.opcode = desc.tag, desc.opcode
            full.record.flags = RECORD_CKPT_STANDS
            full.descriptor = desc
            full.stream = b""
            return full
        problem = bounds_problem(ckpt, [length for _, length, _ in full.table])
    if problem:
        record.status, record.unit, record.code = FAILED, UNIT_JOB, CKPT_BAD
        record.flags = RECORD_CKPT_STANDS
        result.counters["JOBS_FAILED"] = 1
        result.notes.append("checkpoint at %012x fails its check: %s" % (desc.src_addr, problem))
        return result
    original = ckpt.descriptor
    entry_bytes = ENTRY_BYTES[original.entry_size]
    if not full.good:
        return failed_resume(result, full, ckpt, entry_bytes, options, faults)

    # Take every entry past the committed prefix of its run or tile
    kept = [place for place, (_, run, index, _) in enumerate(full.merged)
            if index >= ckpt.committed[run]]
    result.stream = b"".join(full.stream[place * entry_bytes : (place + 1) * entry_bytes]
                             for place in kept)
    result.out_addr = original.out_addr + ckpt.out_count * entry_bytes
    result.order = [full.order[place] for place in kept]
    result.merged = [full.merged[place] for place in kept]
    result.table = full.table
    result.writes = full.writes

    # Seed the totals from the header and count input only past arrived[r]
    fresh = [crc for _, run, index, crc in full.merged if index >= ckpt.arrived[run]]
    record.out_count = ckpt.out_count + len(kept)
    record.out_sum = (ckpt.out_sum + sum(item[3] for item in result.merged)) & MASK64
    record.in_count = ckpt.in_count + len(fresh)
    record.in_sum = (ckpt.in_sum + sum(fresh)) & MASK64
    result.counters["OUT_ENTRIES_LO"] = len(kept)
    result.notes.append("resume of opcode %d from %d committed entries (%d tiles done), output "
                        "continues at %012x" % (original.opcode, ckpt.out_count,
                                                ckpt.tiles_done, result.out_addr))

    # Check the totals at job end
    if record.in_count != record.out_count or record.in_sum != record.out_sum:
        record.status, record.unit = FAILED, UNIT_INTEGRITY
        record.code = COUNT if record.in_count != record.out_count else CHECKSUM
        record.flags = RECORD_CKPT_WRITTEN
        cleared = Checkpoint(original)
        result.writes = result.writes + [(desc.ckpt_addr, cleared.pack(options.levels), True)]
        result.counters["JOBS_FAILED"] = 1
        result.notes.append("the end-of-job check fails, so a checkpoint with nothing "
                            "committed is written")
        return result
    result.counters["JOBS_DONE"] = 1
    return result


def failed_resume(result, full, ckpt, entry_bytes, options, faults=()):
    """Records of a resume whose continued job meets a fatal fault past the committed point."""
    record = result.record
    fault = full.record
    if fault.code in (WR_RESP, WR_TIMEOUT):
        raise ValueError("output burst faults of a resumed job are placed by the testbench")
    record.status, record.unit, record.code = FAILED, fault.unit, fault.code
    record.run, record.offset = fault.run, fault.offset
    if fault.code == IN_ORDER and fault.offset < ckpt.committed[fault.run]:
        raise ValueError("the unsorted entry lies inside the committed prefix")
    record.dont_care = ("out_count", "out_sum", "in_count", "in_sum")
    result.stream_exact = False
    result.unchecked = full.unchecked
    result.table = full.table
    kept = [place for place, (_, run, index, _) in enumerate(full.merged)
            if index >= ckpt.committed[run]]
    result.stream = bytes(len(kept) * entry_bytes)
    result.out_addr = full.descriptor.out_addr + ckpt.out_count * entry_bytes
    result.counters = {name: value for name, value in full.counters.items()
                       if name != "OUT_ENTRIES_LO"}
    result.notes.append("the resumed job fails with unit %d code 0x%02x at run %d offset %d, "
                        "so its totals and output are timing dependent" % (
                            record.unit, record.code, record.run, record.offset))
    add_fault_checkpoint(result, options)

    # A refused burst of its own checkpoint leaves the record without flag [0]
    desc = result.descriptor
    if own_area_fault(desc, faults, options.levels):
        record.flags = started_resume_flags(desc.src_addr, desc.ckpt_addr, False,
                                            options.levels)
        result.notes.append("a burst of the checkpoint at %012x is refused, so the record "
                            "carries flags %d" % (desc.ckpt_addr, record.flags))
    return result


def add_fault_checkpoint(result, options):
    """Put the checkpoint of a failed job in the write mask, with timing-dependent contents."""
    record = result.record
    if record.status == GOOD or record.unit == UNIT_JOB or record.flags & RECORD_CKPT_WRITTEN:
        return
    record.flags |= RECORD_CKPT_WRITTEN
    result.writes.append((result.descriptor.ckpt_addr, bytes(checkpoint_bytes(options.levels)),
                          False))
    result.notes.append("the checkpoint is written, and its counts depend on timing")


def descriptor_read_faults(slot_addr, faults):
    """Return the counters and the fatal code of faults on a descriptor read."""
    counters = {}
    code = None
    for fault in faults:
        if fault.addr != slot_addr or not fault.kind.startswith("rd_"):
            continue
        if fault.kind == "rd_slverr":
            attempts = min(fault.value, 3)
            counters["RD_SLVERR"] = attempts
            counters["RD_RETRY"] = min(attempts, 2)
            if attempts == 3:
                code = RD_SLVERR
        elif fault.kind == "rd_decerr":
            counters["RD_DECERR"] = 1
            code = RD_DECERR
        elif fault.kind == "rd_noresp":
            counters["RD_TIMEOUT"] = 1
            code = RD_TIMEOUT
        else:
            raise ValueError("unknown read fault " + fault.kind)
    return counters, code


def run_job(memory, slot_addr, faults, options):
    read_counters, read_code = descriptor_read_faults(slot_addr, faults)

    # A slot that never arrives completes with tag 0 and opcode 0
    if read_code is not None:
        record = Record(status=FAILED, unit=UNIT_READ, code=read_code)
        result = JobResult(Descriptor(opcode=0, num_runs=0, num_cols=0), record,
                           counters=dict(read_counters, JOBS_FAILED=1))
        result.notes.append("the descriptor read at %012x fails with code 0x%02x"
                            % (slot_addr, read_code))
        return result
    result = run_slot(memory, slot_addr, faults, options)
    for name, value in read_counters.items():
        result.counters[name] = result.counters.get(name, 0) + value
    return result


def run_slot(memory, slot_addr, faults, options):
    desc = Descriptor.unpack(memory.read(slot_addr, 64))
    problem = descriptor_problem(desc, options)
    if problem:
        record = Record(tag=desc.tag, opcode=desc.opcode, status=FAILED, unit=UNIT_JOB,
                        code=DESC_BAD)
        result = JobResult(desc, record, counters={"JOBS_FAILED": 1})
        result.notes.append("descriptor with tag 0x%04x: %s" % (desc.tag, problem))
        return result
    unsupported = ((desc.opcode == RUN_FORMATION and options.unsupported_runform)
                   or (desc.opcode == RESUME and options.unsupported_resume))
    if unsupported:
        record = Record(tag=desc.tag, opcode=desc.opcode, status=FAILED, unit=UNIT_JOB,
                        code=UNSUPPORTED)
        return JobResult(desc, record, counters={"JOBS_FAILED": 1},
                         notes=["opcode %d is not available in this build" % desc.opcode])
    if desc.opcode == RUN_FORMATION:
        result = runform_job(memory, desc, options)
    elif desc.opcode == RESUME:
        result = resume_job(memory, desc, faults, options)
    else:
        result = merge_job(memory, desc, faults, options)

    # Only a build with the checkpoint manager writes a checkpoint on a fault
    if (options.ckpt_manager and desc.opcode == MERGE) or (
            not options.unsupported_resume and desc.opcode in (MERGE, RESUME)):
        add_fault_checkpoint(result, options)
    return result


@dataclass
class Rings:
    sq_base: int
    sq_size: int
    cq_base: int
    cq_size: int
    eq_base: int
    eq_size: int


def run_case(memory, rings, num_desc, faults, options):
    """Run every descriptor of the submission ring. Returns (results, expect, counters)."""
    expect = Expect()
    counters = {name: 0 for name in COUNTERS}
    results = []
    cq_tail = 0
    eq_tail = 0
    cq_slots = 1 << rings.cq_size
    eq_slots = 1 << rings.eq_size
    if num_desc > (1 << rings.sq_size) - 1 or num_desc > cq_slots - 1:
        raise ValueError("the rings cannot hold every job of the case")

    for slot in range(num_desc):
        result = run_job(memory, rings.sq_base + slot * 64, faults, options)
        results.append(result)
        for name, value in result.counters.items():
            counters[name] += value

        # Output area
        desc = result.descriptor
        if result.stream:
            out_addr = desc.out_addr if result.out_addr is None else result.out_addr
            expect.put(out_addr, result.stream, match=result.stream_exact)
        for addr, data, match in result.writes:
            expect.put(addr, data, match=match)

        # Error record, then completion record
        record = result.record
        data = record.pack()
        if record.status != GOOD:
            if (eq_tail + 1) % eq_slots == 0:
                counters["ERR_DROPPED"] += 1
                result.notes.append("error ring full, so the error record is dropped")
            else:
                expect.put_line(rings.eq_base + eq_tail * 64, data, record.match_mask(),
                                (1 << LINE) - 1)
                eq_tail += 1
        expect.put_line(rings.cq_base + cq_tail * 64, data, record.match_mask(), (1 << LINE) - 1)
        cq_tail += 1

    # Drop counters that depend on timing
    for result in results:
        for name in result.unchecked:
            counters.pop(name, None)
    if any(not result.stream_exact for result in results):
        del counters["OUT_ENTRIES_LO"]
    if any(fault.kind == "rd_noresp" for fault in faults):
        del counters["RD_STRAY"]
    if any(fault.kind == "wr_nob" for fault in faults):
        del counters["WR_STRAY"]
    return results, expect, counters, (num_desc % (1 << rings.sq_size), cq_tail, eq_tail)
