#!/usr/bin/env python3
# Root idle trace of a merge job

import argparse
import collections
import heapq
import sys

STATES = ("unraised", "forecast", "ahead", "bus", "landing", "none")
STATE_NAMES = {
    "unraised": "next chunk not yet requested",
    "forecast": "request waiting in the forecast tree",
    "ahead": "picked, waiting for its AR",
    "bus": "refill on the bus (AR to RLAST)",
    "landing": "refill landed, keys not yet visible",
    "none": "no refill outstanding",
}


class Run:
    def __init__(self):
        self.pops = []
        self.avails = []
        self.takes = []
        self.raises = []
        self.ars = []
        self.rlasts = []
        self.keys = []


def read_trace(path):
    runs = collections.defaultdict(Run)
    outputs = []
    idle = []
    samples = []
    slots = {}
    open_run = {}
    finished = False
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if len(fields) < 2:
                raise ValueError(f"unparsed trace line: {line!r}")
            cycle = int(fields[0])
            code = fields[1]
            if code == "P":
                runs[int(fields[2])].pops.append(cycle)
            elif code == "V":
                runs[int(fields[2])].avails.append((cycle, int(fields[3]), int(fields[4])))
            elif code == "L":
                runs[int(fields[2])].takes.append((cycle, False))
            elif code == "Q":
                runs[int(fields[2])].takes.append((cycle, fields[3] == "1"))
            elif code == "RT":
                runs[int(fields[2])].raises.append(cycle)
            elif code == "A":
                run = int(fields[2])
                runs[run].ars.append(cycle)
                open_run[int(fields[3])] = run
            elif code == "E":
                arid = int(fields[2])
                if arid in open_run:
                    runs[open_run.pop(arid)].rlasts.append(cycle)
            elif code == "O":
                run = int(fields[2])
                outputs.append((cycle, run))
                runs[run].keys.append(int(fields[3], 16))
            elif code == "I":
                idle.append((cycle,) + tuple(int(field) for field in fields[2:7]))
            elif code == "N":
                samples.append((cycle, int(fields[2]), int(fields[3])))
            elif code == "W":
                slots[cycle] = (int(fields[2], 16), int(fields[3], 16))
            elif code == "Z":
                finished = True
            elif code in ("S", "F", "D", "HF", "HT", "RQ", "DM", "TO", "GR", "MN", "CR", "PS",
                          "IS", "IB", "BT", "CE", "KW"):
                pass
            else:
                raise ValueError(f"unknown trace code {code!r}")
    if not finished:
        raise SystemExit(f"FAIL idle trace: {path} ends before the job's last root entry")
    return runs, outputs, idle, samples, slots


def slot_report(slots, idle, low, high, window_entries, levels=12):
    span = high - low
    lost = [0] * (levels + 1)
    served = [0] * (levels + 1)
    for cycle, (lost_mask, retry_mask) in slots.items():
        if low <= cycle < high:
            for level in range(1, levels + 1):
                lost[level] += lost_mask >> (level - 1) & 1
                served[level] += retry_mask >> (level - 1) & 1
    print("idle trace: compare slots per window cycle (lost: an item that pops nothing, "
          "retry: a served retry):")
    for level in range(1, levels + 1):
        print(f"idle trace:   cell {level:2d}  lost {lost[level] / span:.4f}  "
              f"retry {served[level] / span:.4f}")
    print(f"MEASURE trace_leaf_lost_slots {lost[levels] / span:.4f} per cycle")
    print(f"MEASURE trace_root_lost_slots {lost[1] / span:.4f} per cycle")
    print(f"idle trace: leaf cell slots used per cycle {window_entries / span + lost[levels] / span:.4f} "
          f"(one per root entry plus the lost ones)")
    idle_cycles = [row[0] for row in idle if low <= row[0] < high]
    after_root_loss = sum(1 for cycle in idle_cycles if slots.get(cycle - 1, (0, 0))[0] & 1)
    print(f"idle trace: idle root cycles one cycle after a lost root slot: {after_root_loss} of "
          f"{len(idle_cycles)}")


def dry_leaves(chunk_of, low, high):
    """Mean number of dry leaves over the window, split by the state of their next chunk."""
    parts = collections.Counter()
    for chunks in chunk_of.values():
        for chunk in chunks:
            if chunk["dry"] is None or None in (chunk["raised"], chunk["take"], chunk["ar"],
                                                chunk["rlast"]):
                continue
            marks = [chunk["dry"]] + [max(chunk["dry"], chunk[name]) for name in
                                      ("raised", "take", "ar", "rlast", "visible")]
            for state, start, end in zip(STATES, marks, marks[1:]):
                start = max(start, low)
                end = min(end, high)
                if end > start:
                    parts[state] += end - start
    return {state: parts[state] / (high - low) for state in STATES[:5]}


def refill_times(run):
    """Raise, pick, AR, RLAST and visible cycles of every chunk after the first. The request of
    chunk c is the run's raise number c - 1 into the forecast tree, and its pick the run's pick
    number c - 1 (the first chunk is loaded, not picked)."""
    chunks = []
    for chunk in range(1, len(run.avails)):
        raised = run.raises[chunk - 1] if chunk - 1 < len(run.raises) else None
        take = run.takes[chunk][0] if chunk < len(run.takes) else None
        dry_pick = run.takes[chunk][1] if chunk < len(run.takes) else False
        ar = run.ars[chunk] if chunk < len(run.ars) else None
        rlast = run.rlasts[chunk] if chunk < len(run.rlasts) else None
        visible = run.avails[chunk][0]
        dry_index = 4 * chunk - 1
        dry = run.pops[dry_index] if dry_index < len(run.pops) else None
        chunks.append({"chunk": chunk, "raised": raised, "take": take, "dry_pick": dry_pick,
                       "ar": ar, "rlast": rlast, "visible": visible, "dry": dry})
    return chunks


def blocker_state(chunk, cycle):
    if chunk is None:
        return "none"
    if chunk["raised"] is None or cycle < chunk["raised"]:
        return "unraised"
    if chunk["take"] is None or cycle < chunk["take"]:
        return "forecast"
    if chunk["ar"] is None or cycle < chunk["ar"]:
        return "ahead"
    if chunk["rlast"] is None or cycle < chunk["rlast"]:
        return "bus"
    return "landing"


def analyse(args):
    print(f"idle trace: reading {args.trace}", flush=True)
    runs, outputs, idle, samples, slots = read_trace(args.trace)
    total = len(outputs)
    if total < 1000:
        raise SystemExit(f"FAIL idle trace: only {total} root entries in {args.trace}")
    low = outputs[total // 10][0]
    high = outputs[total - 1 - total // 10][0]
    span = high - low
    window_entries = sum(1 for cycle, _ in outputs if low <= cycle < high)
    print(f"idle trace: {total} root entries, window cycles {low} to {high} ({span} cycles)")
    print(f"MEASURE trace_window_rate {window_entries / span:.4f}")
    if not slots:
        raise SystemExit("FAIL idle trace: no compare slot records in the trace")
    slot_report(slots, idle, low, high, window_entries)

    # Events per cycle
    events = collections.defaultdict(list)
    chunk_of = {}
    for number, run in runs.items():
        chunks = refill_times(run)
        chunk_of[number] = chunks
        for index, (cycle, count, last) in enumerate(run.avails):
            events[cycle].append(("avail", number, count, last, index))
        for cycle in run.pops:
            events[cycle].append(("pop", number))

    dry = dry_leaves(chunk_of, low, high)
    print(f"MEASURE trace_dry_leaves {sum(dry.values()):.1f} mean (leaves with every landed key "
          f"popped, waiting for their next chunk)")
    for state, count in dry.items():
        print(f"idle trace:   {STATE_NAMES[state]:44s} {count:5.1f} leaves")

    # Replay leaves and name the driest leaf of every idle cycle
    arrived = collections.Counter()
    popped = collections.Counter()
    finished = set()
    dry_heap = []
    by_state = collections.Counter()
    by_kind = collections.Counter()
    blockers = collections.Counter()
    stretch_rows = []
    idle_at = {row[0]: row for row in idle if low <= row[0] < high}
    stretch = None
    last_cycle = max(max(events), high) + 1
    for cycle in range(0, last_cycle):
        for event in events.get(cycle, ()):
            if event[0] == "avail":
                _, run, count, last, _ = event
                arrived[run] += count
                if last:
                    finished.add(run)
            else:
                run = event[1]
                popped[run] += 1
                if popped[run] == arrived[run] and run not in finished:
                    key = runs[run].keys[popped[run] - 1]
                    heapq.heappush(dry_heap, (key, run, popped[run]))
        if not low <= cycle < high:
            continue
        row = idle_at.get(cycle)
        if row is None:
            if stretch is not None:
                stretch_rows.append(stretch)
                stretch = None
            continue
        _, credit, pred_hold, ids_full, beat_stall, at_limit = row
        if not credit:
            by_kind["output back-pressure"] += 1
            continue
        if pred_hold:
            by_kind["predictor hold"] += 1
            continue
        while dry_heap:
            key, run, count = dry_heap[0]
            if popped[run] == count and arrived[run] == count and run not in finished:
                break
            heapq.heappop(dry_heap)
        if not dry_heap:
            by_kind["no dry leaf (tree pipeline)"] += 1
            continue
        key, run, count = dry_heap[0]
        pending = next((chunk for chunk in chunk_of[run] if chunk["visible"] > cycle), None)
        state = blocker_state(pending, cycle)
        by_kind["dry leaf"] += 1
        by_state[state] += 1
        blockers[run] += 1
        if stretch is None or stretch["run"] != run:
            if stretch is not None:
                stretch_rows.append(stretch)
            stretch = {"start": cycle, "run": run, "cycles": 0, "chunk": pending,
                       "states": collections.Counter(), "ids_full": 0, "at_limit": 0}
        stretch["cycles"] += 1
        stretch["states"][state] += 1
        stretch["ids_full"] += ids_full
        stretch["at_limit"] += at_limit
    if stretch is not None:
        stretch_rows.append(stretch)

    idle_cycles = sum(by_kind.values())
    print(f"idle trace: {idle_cycles} idle root cycles in the window "
          f"({100.0 * idle_cycles / span:.3f}%)")
    for kind, cycles in by_kind.most_common():
        print(f"idle trace:   {kind:44s} {cycles:7d}  {100.0 * cycles / span:6.3f}%")
    print("idle trace: dry-leaf idle cycles by the state of the blocking leaf's next chunk:")
    for state in STATES:
        cycles = by_state[state]
        print(f"idle trace:   {STATE_NAMES[state]:44s} {cycles:7d}  {100.0 * cycles / span:6.3f}%")
        print(f"MEASURE trace_idle_{state} {100.0 * cycles / span:.3f}%")

    # Refills of the blocking leaves against every refill in the window
    def summary(rows, label):
        rows = [row for row in rows if row["raised"] is not None and row["take"] is not None
                and row["ar"] is not None and row["rlast"] is not None]
        if not rows:
            return
        count = len(rows)
        forecast = sum(row["take"] - row["raised"] for row in rows) / count
        ahead = sum(row["ar"] - row["take"] for row in rows) / count
        bus = sum(row["rlast"] - row["ar"] for row in rows) / count
        landing = sum(row["visible"] - row["rlast"] for row in rows) / count
        dry_picks = sum(row["dry_pick"] for row in rows) / count
        late = sum(1 for row in rows if row["dry"] is not None and row["dry"] < row["take"]) / count
        print(f"idle trace: {label}: {count} refills, raise to pick {forecast:.1f}, "
              f"pick to AR {ahead:.1f}, AR to RLAST {bus:.1f}, RLAST to visible "
              f"{landing:.1f} cycles mean, dry picks {100.0 * dry_picks:.1f}%, "
              f"picked after the leaf ran dry {100.0 * late:.1f}%")
        return forecast, ahead

    window_refills = [chunk for chunks in chunk_of.values() for chunk in chunks
                      if low <= chunk["visible"] < high]
    waits = summary(window_refills, "every refill landing in the window")
    if waits is None:
        raise SystemExit("FAIL idle trace: no refill in the window has a raise, pick, AR and RLAST")
    print(f"MEASURE trace_raise_to_pick {waits[0]:.1f} cycles mean (window)")
    print(f"MEASURE trace_pick_to_ar {waits[1]:.1f} cycles mean (window)")
    blocking = [stretch["chunk"] for stretch in stretch_rows if stretch["chunk"] is not None]
    summary(blocking, "refills of the blocking leaves")
    late = sum(1 for chunk in window_refills if chunk["dry"] is not None
               and chunk["take"] is not None and chunk["dry"] < chunk["take"])
    print(f"MEASURE trace_late_refills {100.0 * late / max(1, len(window_refills)):.1f}% "
          f"(picked after the leaf ran dry, window)")

    # Where the blocking leaves sit in the merge
    distinct = len(blockers)
    print(f"idle trace: {len(stretch_rows)} idle stretches, {distinct} distinct blocking leaves")
    if samples:
        inside = [sample for sample in samples if low <= sample[0] < high]
        if inside:
            print(f"idle trace: admission count A {min(s[1] for s in inside)} to "
                  f"{max(s[1] for s in inside)}, mean {sum(s[1] for s in inside) / len(inside):.0f}; "
                  f"ARIDs in use mean {sum(s[2] for s in inside) / len(inside):.1f}")
    at_limit = sum(stretch["at_limit"] for stretch in stretch_rows)
    ids_full = sum(stretch["ids_full"] for stretch in stretch_rows)
    cycles = max(1, sum(stretch["cycles"] for stretch in stretch_rows))
    print(f"idle trace: in dry-leaf idle cycles every ARID was taken {100.0 * ids_full / cycles:.1f}% "
          f"and the pool was at its limit {100.0 * at_limit / cycles:.1f}% of the time")

    # Longest stretches with their refill history
    print("idle trace: longest stretches (start, cycles, run, chunk, raised, picked, AR, RLAST, "
          "visible, dry since, dry pick):")
    for stretch in sorted(stretch_rows, key=lambda row: -row["cycles"])[:args.show]:
        chunk = stretch["chunk"] or {}
        print(f"idle trace:   {stretch['start']:8d} {stretch['cycles']:5d} run {stretch['run']:4d} "
              f"chunk {chunk.get('chunk')} {chunk.get('raised')} {chunk.get('take')} "
              f"{chunk.get('ar')} {chunk.get('rlast')} {chunk.get('visible')} {chunk.get('dry')} "
              f"{int(chunk.get('dry_pick', 0))}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--show", type=int, default=12)
    return analyse(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
