#!/usr/bin/env python3
# Round trip of runs drained alone

import argparse
import collections
import statistics
import sys

from gen_fcst_cases import DRAIN_ROUND_TRIP

LEVELS = 12

# Stage boundaries in loop order. A chunk's loop starts at the free of the key half that raises
# its request and ends when its own half is freed.
MARKS = ("free", "raise_push", "raise", "group_root", "minimum", "pick_stage", "pick",
         "issue", "burst", "ar", "first_beat", "rlast", "last_beat", "key_write", "chunk_event",
         "avail", "freed")

# Stages of the round trip, each over a span of marks, with the count that the derivation in
# doc/staging.rst takes and the page that gives it, or None where no page gives a count
STAGES = (
    ("raise queue", "free", "raise", 8, "doc/staging.rst, Key halves and requests"),
    ("replay", "raise", "group_root", None, "counted with the group minimum"),
    ("group minimum", "group_root", "pick_stage", None, "counted with the replay"),
    ("replay and group minimum", "raise", "pick_stage", 2 * (LEVELS - 4) + 7,
     "doc/staging.rst, forecast tree latencies"),
    ("pick", "pick_stage", "pick", 3, "doc/staging.rst, forecast tree latencies"),
    ("pick-ahead entry", "pick", "issue", 0, "doc/read_sched.rst, Pick-ahead"),
    ("issue pipeline", "issue", "burst", None, "doc/read_sched.rst gives no count"),
    ("AR queue and AR register", "burst", "ar", None,
     "doc/read_sched.rst counts 1 for the AR register and none for the queue"),
    ("read latency", "ar", "first_beat", 500, "doc/interface.rst, Performance targets"),
    ("four beats", "first_beat", "rlast", 3, "doc/read_sched.rst, ARID loop"),
    ("R beat path to staging", "rlast", "last_beat", None, "doc/read_sched.rst gives no count"),
    ("normalizer", "last_beat", "key_write", 3, "doc/staging.rst, Key slots (KEYNORM_LAT)"),
    ("key slot write to keys.avail", "key_write", "avail", 2,
     "doc/staging.rst, Key slots"),
    ("chunk event after the last beat", "last_beat", "chunk_event", None,
     "doc/staging.rst allows the cycle of the last beat"),
    ("pops of the four keys", "avail", "freed", None, "doc/tree.rst gives no count"),
)


# The AR register's cycle, which the derivation counts beside the stages above
AR_REGISTER = 1


class Run:
    def __init__(self):
        self.lists = collections.defaultdict(list)


def read_trace(path):
    runs = collections.defaultdict(Run)
    outputs = []
    open_run = {}
    finished = False
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if len(fields) < 2:
                raise SystemExit(f"FAIL drain trace: unparsed line {line!r}")
            cycle = int(fields[0])
            code = fields[1]
            if code == "O":
                args = [int(fields[2]), int(fields[3], 16)]
            elif code == "W":
                args = [int(field, 16) for field in fields[2:]]
            else:
                args = [int(field) for field in fields[2:]]
            if code == "O":
                outputs.append((cycle, args[0]))
            elif code == "A":
                runs[args[0]].lists["ar"].append(cycle)
                open_run[args[1]] = args[0]
            elif code in ("F", "E"):
                run = open_run.get(args[0])
                if run is None:
                    continue
                runs[run].lists["first_beat" if code == "F" else "rlast"].append(cycle)
                if code == "E":
                    del open_run[args[0]]
            elif code == "HF":
                runs[args[0]].lists["freed"].append(cycle)
            elif code == "RQ":
                runs[args[0]].lists["raise_push"].append(cycle)
            elif code == "RT":
                runs[args[0]].lists["raise"].append(cycle)
            elif code == "GR":
                if args[1] == args[0] and args[2] == 1:
                    runs[args[0]].lists["group_root"].append(cycle)
            elif code == "MN":
                runs[args[0]].lists["minimum"].append(cycle)
            elif code == "PS":
                runs[args[0]].lists["pick_stage"].append(cycle)
            elif code == "Q":
                runs[args[0]].lists["pick"].append(cycle)
            elif code == "IS":
                if args[1] == 0:
                    runs[args[0]].lists["issue"].append(cycle)
            elif code == "IB":
                runs[args[0]].lists["burst"].append(cycle)
            elif code == "BT":
                if args[2] == 3:
                    runs[args[0]].lists["last_beat"].append(cycle)
            elif code == "CE":
                runs[args[0]].lists["chunk_event"].append(cycle)
                runs[args[0]].lists["chunk_number"].append(args[2])
            elif code == "V":
                runs[args[0]].lists["avail"].append(cycle)
            elif code == "P":
                runs[args[0]].lists["pop"].append(cycle)
            elif code == "Z":
                finished = True
            elif code == "KW":
                runs[args[0]].lists["key_write"].append(cycle)
            elif code in ("S", "L", "D", "I", "W", "N", "HT", "DM", "TO", "CR"):
                pass
            else:
                raise SystemExit(f"FAIL drain trace: unknown trace code {code!r}")
    if not finished:
        raise SystemExit(f"FAIL drain trace: {path} ends before the job's last root entry")
    return runs, outputs


def first_at_or_after(values, start, end=None):
    for value in values:
        if value >= start and (end is None or value <= end):
            return value
    return None


def chunk_marks(run, chunk):
    """Cycles of every mark in the loop of one chunk, or None for a chunk that did not take the
    plain path (raised at a free, picked by the forecast tree)."""
    lists = run.lists
    if chunk < 2 or chunk >= len(lists["avail"]) or chunk >= len(lists["freed"]):
        return None
    if lists["chunk_number"][chunk] != chunk:
        raise SystemExit(f"FAIL drain trace: chunk events out of order ({lists['chunk_number']})")
    marks = {"free": lists["freed"][chunk - 2]}

    # Requests of chunks 1 on are raised in order, so index chunk - 1 names this chunk
    for name in ("raise_push", "raise", "pick", "issue"):
        if chunk - 1 >= len(lists[name]):
            return None
        marks[name] = lists[name][chunk - 1]
    for name in ("burst", "ar", "first_beat", "rlast", "last_beat", "chunk_event", "avail",
                 "freed"):
        if chunk >= len(lists[name]):
            return None
        marks[name] = lists[name][chunk]

    # Every beat of a 64-byte chunk writes one key
    if 4 * chunk + 3 >= len(lists["key_write"]):
        return None
    marks["key_write"] = lists["key_write"][4 * chunk + 3]

    # A request raised later than a few cycles after the free was owed, raised at a pick
    if not 0 < marks["raise_push"] - marks["free"] < 16:
        return None
    marks["group_root"] = first_at_or_after(lists["group_root"], marks["raise"], marks["pick"])
    marks["pick_stage"] = first_at_or_after(lists["pick_stage"], marks["pick"] - 3, marks["pick"])
    marks["minimum"] = first_at_or_after(lists["minimum"], marks["group_root"] or marks["raise"],
                                         marks["pick_stage"])
    if None in marks.values():
        return None
    return marks


def spans(rows, start, end):
    return [row[end] - row[start] for row in rows]


def analyse(args):
    print(f"drain trace: reading {args.trace}", flush=True)
    runs, outputs = read_trace(args.trace)
    if len(outputs) <= args.tail_entries:
        raise SystemExit(f"FAIL drain trace: {len(outputs)} root entries, fewer than the tail")
    tail = outputs[-args.tail_entries:]
    drained = sorted({run for _, run in tail})
    print(f"drain trace: {len(outputs)} root entries, the last {args.tail_entries} from runs "
          f"{', '.join(str(run) for run in drained)}")

    # Take every chunk but each run's first two and its last
    rows = []
    skipped = 0
    for number in drained:
        run = runs[number]
        chunks = len(run.lists["avail"])
        for chunk in range(2, chunks - 1):
            marks = chunk_marks(run, chunk)
            if marks is None:
                skipped += 1
                continue
            rows.append(marks)
    if len(rows) < 10:
        raise SystemExit(f"FAIL drain trace: only {len(rows)} chunks raised at a free")
    print(f"drain trace: {len(rows)} chunks raised at the free of a key half, {skipped} raised "
          f"otherwise (owed until a pick) left out, and so are each run's first two chunks and "
          f"its last")

    print("drain trace: marks in loop order, cycles from the free (min, median, max):")
    for mark in MARKS:
        values = spans(rows, "free", mark)
        print(f"drain trace:   {mark:12s} {min(values):5d} {statistics.median(values):8.1f} "
              f"{max(values):5d}")

    # A chunk fetched ahead for a run still waiting behind the drained one stays staged until
    # that run's turn, so its pops and its loop are given by their median
    print("drain trace: stages (stated count and page, then min, median and max measured):")
    longer = []
    for name, start, end, count, page in STAGES:
        values = spans(rows, start, end)
        low, median, high = min(values), statistics.median(values), max(values)
        shown = "-" if count is None else str(count)
        print(f"drain trace:   {name:34s} stated {shown:>4s}  measured {low:4d} {median:7.1f} "
              f"{high:5d}  ({page})")
        key = name.replace(" ", "_").replace(".", "_")
        print(f"MEASURE drain_stage_{key} {median:.1f} cycles median, {low} min"
              + ("" if count is None else f" (stated {count})"))
        if count is not None and low > count:
            longer.append((name, count, low, median))

    # Sum the stated counts from the free to the keys in the leaf
    round_trip = AR_REGISTER + sum(count for _, _, _, count, _ in STAGES if count is not None)
    print(f"MEASURE drain_stated_round_trip {round_trip} cycles (stated counts from the free to "
          f"the keys in the leaf), limit {8.0 / round_trip:.6f} entries per cycle")
    if round_trip != DRAIN_ROUND_TRIP:
        print(f"FAIL drain trace: the stage counts give {round_trip} cycles, the cases take "
              f"{DRAIN_ROUND_TRIP}")
        return 1
    loops = spans(rows, "free", "freed")
    to_leaf = spans(rows, "free", "avail")
    loop = statistics.median(loops)
    print(f"MEASURE drain_free_to_leaf {statistics.mean(to_leaf):.1f} cycles mean, "
          f"{min(to_leaf)} min (free of a key half to its next chunk's keys in the leaf)")
    print(f"MEASURE drain_loop {loop:.1f} cycles median, {min(loops)} min (free to the next free "
          f"of the same half)")
    print(f"MEASURE drain_loop_rate {8.0 / loop:.4f} entries per cycle (two chunks of four per "
          f"loop)")

    # Time of each drained run at the root
    for number in drained:
        cycles = [cycle for cycle, run in outputs if run == number]
        print(f"drain trace:   run {number}: {len(cycles)} root entries in "
              f"{cycles[-1] - cycles[0] + 1} cycles")

    for name, count, low, median in longer:
        print(f"drain trace: {name} takes longer than stated: stated {count}, measured {low} "
              f"min, {median:.1f} median")
    if longer:
        print(f"FAIL drain trace: {len(longer)} stages take longer than stated")
        return 1
    print("PASS drain trace: no stage takes longer than stated")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--tail-entries", type=int, default=576)
    return analyse(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
