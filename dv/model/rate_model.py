#!/usr/bin/env python3
# Merge rate model of the tree, staging and the read loop

import argparse
import collections
import heapq
import os
import sys
import time

import numpy as np

LEVELS = 12
DEEP_LEVELS = 7
POOL_LINES = 32768
DEPTH_E = 9824
LATENCY = 500
ARIDS = 128
REQUEST_HOP = 3
CELL_PUSH = 4
LEAF_PUSH = 7
ROOT_LATENCY = 3
ROOT_CREDITS = 32
REQUEST_SLOTS = 8
PREDICTOR_SLOTS = 16
WINDOW = 9
TABLE_START = 1010
AGE_LIMIT = 512
URGENT_SLOTS = 16
AR_QUEUE = 5
ISSUE_DELAY = 4
RAISE_HOLD = 4
KEY_DELAY = 19
FINISHED = 1 << 62
LINES_PER_CHUNK = {64: 4, 32: 2, 16: 1}
ENTRIES_PER_LINE = {64: 1, 32: 2, 16: 4}
ORDERS = ("classes", "forecast")
STATES = ("admission", "arid", "bus", "landing")


# Keys of a job as ranks in the merged (key, run) order

def ranks_from_values(values):
    runs = len(values)
    lengths = [len(row) for row in values]
    flat = np.array([value for row in values for value in row], dtype=np.uint64)
    run_index = np.repeat(np.arange(runs), lengths)
    order = np.lexsort((run_index, flat))
    ranks = np.empty(len(flat), dtype=np.int64)
    ranks[order] = np.arange(len(flat))
    result = []
    start = 0
    for length in lengths:
        result.append(ranks[start:start + length].tolist())
        start += length
    return result


def case_values(name):
    """Keys of a generated performance case, drawn exactly as the case generator draws them."""
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen_cases
    from keynorm import UNSIGNED, Column

    seeds = {"perf_4096x64b": (2, 301), "perf_4096x16b": (0, 302)}
    entry_size, seed = seeds[name]
    case = gen_cases.Case(name, seed)
    cols = [Column(0, UNSIGNED, 8)]
    runs = gen_cases.random_runs(case.rng, [62] * 4096, entry_size, cols)
    return [[int.from_bytes(entry[0:8], "little") for entry in run] for run in runs]


def make_values(keys, runs, length, seed):
    rng = np.random.default_rng(seed)
    if keys == "random":
        return np.sort(rng.integers(0, 2**63, size=(runs, length), dtype=np.int64), axis=1).tolist()
    if keys == "equal":
        return [[0] * length for _ in range(runs)]
    if keys == "presorted":
        return [[run * length + offset for offset in range(length)] for run in range(runs)]
    raise ValueError(keys)


class Model:
    def __init__(self, args, ranks):
        self.lines_per_chunk = LINES_PER_CHUNK[args.entry]
        self.entries_per_line = ENTRIES_PER_LINE[args.entry]
        self.beats = self.lines_per_chunk
        self.pool = args.pool
        self.latency = args.latency
        self.order = args.order
        self.pick_ahead = args.pick_ahead
        self.pick_interval = args.pick_interval
        self.key_delay = args.key_delay
        self.dry_skip = args.dry_skip
        self.dry_order = args.dry_order
        self.ranks = ranks
        self.runs = len(ranks)
        self.levels = LEVELS
        self.lengths = [len(row) for row in ranks]
        self.total = sum(self.lengths)
        self.chunk_count = [(length + 3) // 4 for length in self.lengths]

        # Tree FIFOs, fifos[k][i] is input i of cell k, and the owed count of every channel
        levels = self.levels
        self.fifos = [None] + [[collections.deque() for _ in range(1 << k)] for k in range(1, levels)]
        self.finished_at = [None] + [[None] * (1 << k) for k in range(1, levels)]
        self.owed = [None, [0]] + [[8 if k - 1 <= DEEP_LEVELS else 2] * (1 << (k - 1))
                                   for k in range(2, levels + 1)]
        self.queued = [None] + [[False] * (1 << (k - 1)) for k in range(1, levels + 1)]
        self.retries = [None] + [collections.deque() for _ in range(levels)]
        self.requests = [None] + [[] for _ in range(levels)]
        self.outstanding = [0] * (levels + 2)
        self.credit_limit = [0] + [PREDICTOR_SLOTS if k == DEEP_LEVELS else REQUEST_SLOTS
                                   for k in range(1, levels + 1)]
        self.lost = [[] for _ in range(levels + 1)]
        self.boundary = DEEP_LEVELS + 1
        self.releases = [collections.deque() for _ in range(1 << DEEP_LEVELS)]
        self.wakes = collections.defaultdict(list)
        self.root_out = collections.deque()
        self.serial = 0

        # Leaves
        runs = self.runs
        self.popped = [0] * runs
        self.visible = [0] * runs
        self.landed = [0] * runs
        self.dry_heap = []
        self.pop_times = [[] for _ in range(runs)]

        # Staging account
        self.held = [1] * runs
        self.credits = [0] * runs
        self.admission = DEPTH_E + self.lines_per_chunk * runs
        self.raised = [0] * runs
        self.admitted = [0] * runs
        self.raised_at = [[] for _ in range(runs)]
        self.admitted_at = [[] for _ in range(runs)]
        self.fresh = collections.deque()
        self.aged = [collections.deque() for _ in range(3)]
        self.raised_recently = collections.deque()
        self.refill_port = collections.deque()

        # Forecast order
        self.waiting = [0] * runs
        self.forecast = []
        self.forecast_key = [[] for _ in range(runs)]
        self.next_forecast_pick = 0
        self.prepaid = [0] * runs
        self.prepaid_heap = []

        # Read scheduler
        self.urgent = collections.deque()
        self.normal = collections.deque()
        self.skip = [False] * runs
        self.fetched = [0] * runs
        self.first_issued = 0
        self.ar_urgent = collections.deque()
        self.ar_normal = collections.deque()
        self.picked = collections.deque()
        self.free_ids = list(range(ARIDS))
        self.id_back = collections.defaultdict(list)
        self.last_ar = [None] * ARIDS
        self.bus_next = 0
        self.ar_at = [[None] * count for count in self.chunk_count]
        self.rlast_at = [[None] * count for count in self.chunk_count]
        self.commits = collections.defaultdict(list)
        self.parked = [dict() for _ in range(runs)]
        self.loops = []
        self.loads = collections.deque()

        # Results
        self.cycle = 0
        self.out_times = []
        self.codes = bytearray()
        self.max_admission = self.admission

    # Tree: one item per cell and cycle, requests from above, retries of owed channels first

    def head(self, level, index):
        if level == self.levels:
            run = index
            if run >= self.runs or self.popped[run] == self.lengths[run]:
                return FINISHED
            if self.popped[run] < self.visible[run]:
                return self.ranks[run][self.popped[run]]
            return None
        fifo = self.fifos[level][index]
        if fifo:
            value, ready = fifo[0]
            return value if ready <= self.cycle else None
        finished = self.finished_at[level][index]
        return FINISHED if finished is not None and finished <= self.cycle else None

    def eligible(self, level, channel):
        return (self.owed[level][channel] > 0
                and self.head(level, 2 * channel) is not None
                and self.head(level, 2 * channel + 1) is not None)

    def wake(self, level, channel):
        if not self.queued[level][channel] and self.eligible(level, channel):
            self.queued[level][channel] = True
            self.retries[level].append(channel)

    def step_tree(self):
        for level in range(1, self.levels + 1):
            retries = self.retries[level]
            requests = self.requests[level]
            below = level + 1
            if below <= self.levels and self.outstanding[below] >= self.credit_limit[level]:
                continue

            # Record one request for a dry pair at admission, as a tile end is, when allowed
            if (level == self.levels and self.dry_skip and requests
                    and requests[0][0] <= self.cycle and self.dry_pair(requests[0][2])):
                channel = heapq.heappop(requests)[2]
                self.outstanding[level] -= 1
                self.owed[level][channel] += 1

            if retries:
                channel = retries.popleft()
                self.queued[level][channel] = False
                if self.owed[level][channel] == 0:
                    self.lost[level].append(self.cycle)
                    continue
                retry = True
            elif level == 1:
                if self.owed[1][0] >= ROOT_CREDITS:
                    continue
                channel = 0
                retry = False
            elif requests and requests[0][0] <= self.cycle:
                channel = heapq.heappop(requests)[2]
                self.outstanding[level] -= 1
                retry = False
            else:
                continue
            self.serve(level, channel, retry)

    def dry_pair(self, channel):
        return self.head(self.levels, 2 * channel) is None or self.head(self.levels, 2 * channel + 1) is None

    def serve(self, level, channel, retry):
        left = self.head(level, 2 * channel)
        right = self.head(level, 2 * channel + 1)
        if left is None or right is None:
            self.lost[level].append(self.cycle)
            if not retry:
                self.owed[level][channel] += 1
            return
        if retry:
            self.owed[level][channel] -= 1
        ready = self.cycle + (ROOT_LATENCY if level == 1 else
                              LEAF_PUSH if level == self.levels else CELL_PUSH)
        if left == FINISHED and right == FINISHED:
            self.owed[level][channel] = 0
            if level == 1:
                self.root_out.append((ready, FINISHED))
            else:
                self.finished_at[level - 1][channel] = ready
                self.wakes[ready].append((level - 1, channel // 2))
            return
        side = 2 * channel if left < right else 2 * channel + 1
        value = min(left, right)
        if level == self.levels:
            self.leaf_pop(side)
        else:
            self.fifos[level][side].popleft()
            self.send(level + 1, side)
        if level == 1:
            self.root_out.append((ready, value))
        else:
            self.fifos[level - 1][channel].append((value, ready))
            self.wakes[ready].append((level - 1, channel // 2))
        if self.owed[level][channel] > 0:
            self.wake(level, channel)

    def send(self, level, channel):
        """Pass a refill request to the cell below, through the predictor at the boundary."""
        arrive = self.cycle + REQUEST_HOP
        if level == self.boundary:
            releases = self.releases[channel]
            if len(releases) == 2:
                arrive = max(arrive, releases[0] + WINDOW)
            releases.append(arrive)
            if len(releases) > 2:
                releases.popleft()
        self.outstanding[level] += 1
        self.serial += 1
        heapq.heappush(self.requests[level], (arrive, self.serial, channel))

    def root_output(self):
        if not self.root_out or self.root_out[0][0] > self.cycle:
            return False
        _, rank = self.root_out.popleft()
        if rank == FINISHED:
            self.root_out.appendleft((self.cycle, rank))
            return False
        if rank != len(self.out_times):
            raise AssertionError(f"output rank {rank} at position {len(self.out_times)}")
        self.out_times.append(self.cycle)
        return True

    # Leaf pops, key halves and the account

    def leaf_pop(self, run):
        offset = self.popped[run]
        self.popped[run] += 1
        self.pop_times[run].append(self.cycle)
        chunk = offset // 4
        last_in_chunk = offset % 4 == 3 or offset == self.lengths[run] - 1
        if self.popped[run] == self.visible[run] and self.popped[run] < self.lengths[run]:
            heapq.heappush(self.dry_heap, (self.ranks[run][offset], run, self.popped[run]))

        # Take a line off A while the other half holds landed keys
        empties_line = (offset % self.entries_per_line == self.entries_per_line - 1
                        or offset == self.lengths[run] - 1)
        if empties_line and not last_in_chunk and self.visible[run] > 4 * (chunk + 1):
            self.credits[run] += 1
            self.admission -= 1
        if last_in_chunk:
            self.free_half(run, chunk)

    def free_half(self, run, chunk):
        self.admission += self.credits[run]
        self.credits[run] = 0
        length = self.lengths[run]
        if chunk == self.chunk_count[run] - 1:
            self.held[run] -= 1
            self.admission -= self.lines_per_chunk
            return
        other_visible = self.visible[run] > 4 * (chunk + 1)
        staged = self.visible[run] - self.popped[run]
        key = self.ranks[run][min(4 * chunk + 3, length - 1)]
        if other_visible:
            key = self.ranks[run][min(4 * chunk + 7, length - 1)]

        # A run left without a chunk is served urgently, and h stays 1
        if self.held[run] == 1:
            if self.order == "forecast" and self.dry_order == "forecast":
                self.prepaid[run] += 1
                self.raise_request(run, urgent=False, key=key, staged=staged)
                heapq.heappush(self.prepaid_heap, (min(self.forecast_key[run]), run))
            elif self.order == "forecast" and self.waiting[run]:
                self.waiting[run] -= 1
                self.forecast_key[run].pop(0)
                self.urgent_request(run)
                self.raise_request(run, urgent=False, key=key, staged=staged)
            else:
                self.raise_request(run, urgent=True, key=key)
            return
        self.held[run] -= 1
        self.admission -= self.lines_per_chunk
        self.raise_request(run, urgent=False, key=key, staged=staged)
        if self.order == "classes" and not other_visible:
            self.promote(run, chunk + 1)

    def raise_request(self, run, urgent, key, staged=0):
        self.raised[run] += 1
        self.raised_at[run].append(self.cycle)
        if self.order == "forecast":
            if urgent:
                self.urgent_request(run)
            else:
                self.waiting[run] += 1
                self.forecast_key[run].append(key)
                heapq.heappush(self.forecast, (key, run, self.raised[run]))
            return
        if urgent:
            self.admit(run, urgent=True)
            return
        self.raised_recently.append(self.cycle)
        cls = 0 if staged <= 1 else 1 if staged == 2 else 2
        self.fresh.append((run, self.cycle, cls))

    def urgent_request(self, run):
        self.admitted[run] += 1
        self.admitted_at[run].append(self.cycle)
        self.urgent.append(run)

    def admit(self, run, urgent):
        self.admitted[run] += 1
        self.admitted_at[run].append(self.cycle)
        if not urgent:
            self.held[run] += 1
            self.admission += self.lines_per_chunk
        self.refill_port.append((run, urgent, False))

    def promote(self, run, chunk):
        self.refill_port.appendleft((run, True, chunk))

    def admissible(self, reserve=0):
        return self.admission + self.lines_per_chunk * (1 + reserve) <= self.pool

    # Class order of the current staging: fresh requests first, then by staged keys

    def admit_classes(self):
        while self.raised_recently and self.cycle - self.raised_recently[0] >= RAISE_HOLD:
            self.raised_recently.popleft()
        while self.fresh and self.cycle - self.fresh[0][1] >= AGE_LIMIT:
            run, _, cls = self.fresh.popleft()
            self.aged[cls].append(run)
        if self.fresh:
            if self.admissible():
                run = self.fresh.popleft()[0]
                self.admit(run, urgent=False)
            return
        for queue in self.aged:
            if queue:
                if self.admissible(len(self.raised_recently)):
                    self.admit(queue.popleft(), urgent=False)
                return

    def take_refill(self):
        if not self.refill_port:
            return
        run, urgent, promote = self.refill_port[0]
        if urgent or promote is not False:
            if len(self.urgent) >= URGENT_SLOTS:
                return
            self.urgent.append(run if promote is False else (run, promote))
        else:
            self.normal.append(run)
        self.refill_port.popleft()

    def issue_classes(self):
        if self.loads and len(self.urgent) < URGENT_SLOTS:
            run = self.loads.popleft()
            self.admitted[run] += 1
            self.admitted_at[run].append(self.cycle)
            self.urgent.append(run)
        if self.urgent and len(self.ar_urgent) < AR_QUEUE:
            request = self.urgent.popleft()
            if isinstance(request, tuple):
                run, chunk = request
                if self.fetched[run] == chunk and not self.skip[run] and chunk < self.chunk_count[run]:
                    self.skip[run] = True
                    self.fetch(run, self.ar_urgent)
                return
            self.fetch(request, self.ar_urgent)
            return
        if self.normal and self.first_issued == self.runs and len(self.ar_normal) < AR_QUEUE:
            run = self.normal.popleft()
            if self.skip[run]:
                self.skip[run] = False
                return
            self.fetch(run, self.ar_normal)

    def fetch(self, run, queue):
        chunk = self.fetched[run]
        if chunk >= self.chunk_count[run]:
            self.held[run] -= 1
            self.admission -= self.lines_per_chunk
            return False
        if chunk == 0:
            self.first_issued += 1
        self.fetched[run] += 1
        queue.append((self.cycle + ISSUE_DELAY, run, chunk))
        return True

    # Forecast order: the read scheduler pulls into a pick-ahead

    def pick_forecast(self):
        if self.loads:
            run = self.loads.popleft()
            self.urgent_request(run)
        if len(self.picked) >= self.pick_ahead:
            return
        while self.urgent:
            run = self.urgent.popleft()
            if self.fetch(run, self.picked):
                return
        if self.first_issued < self.runs or self.cycle < self.next_forecast_pick:
            return
        while self.forecast:
            key, run, serial = self.forecast[0]
            if self.waiting[run] == 0 or key not in self.forecast_key[run]:
                heapq.heappop(self.forecast)
                continue
            if not self.prepaid[run] and not self.admissible():
                self.pick_prepaid()
                return
            heapq.heappop(self.forecast)
            self.take_forecast(run, key)
            return

    def pick_prepaid(self):
        """Pass a held-back head for the smallest run that holds no chunk, which is always admitted."""
        heap = self.prepaid_heap
        while heap:
            _, run = heapq.heappop(heap)
            if self.prepaid[run] and self.waiting[run]:
                self.take_forecast(run, min(self.forecast_key[run]))
                return

    def take_forecast(self, run, key):
        self.forecast_key[run].remove(key)
        self.waiting[run] -= 1
        self.admitted[run] += 1
        self.admitted_at[run].append(self.cycle)
        if self.prepaid[run]:
            self.prepaid[run] -= 1
        else:
            self.held[run] += 1
            self.admission += self.lines_per_chunk
        self.next_forecast_pick = self.cycle + self.pick_interval
        self.fetch(run, self.picked)

    # AR, memory and commit

    def issue_ar(self):
        for arid in self.id_back.pop(self.cycle, ()):
            self.free_ids.append(arid)
        if not self.free_ids:
            return
        if self.order == "forecast":
            queues = (self.picked,)
        else:
            queues = (self.ar_urgent, self.ar_normal)
        for queue in queues:
            if queue and queue[0][0] <= self.cycle:
                _, run, chunk = queue.popleft()
                break
        else:
            return
        arid = self.free_ids.pop()
        if self.last_ar[arid] is not None:
            self.loops.append((self.cycle, self.cycle - self.last_ar[arid]))
        self.last_ar[arid] = self.cycle
        self.ar_at[run][chunk] = self.cycle
        first = max(self.cycle + self.latency, self.bus_next)
        rlast = first + self.beats - 1
        self.bus_next = rlast + 1
        self.rlast_at[run][chunk] = rlast
        self.id_back[rlast + 1].append(arid)
        self.commits[rlast].append((run, chunk))

    def commit(self):
        for run, chunk in self.commits.pop(self.cycle, ()):
            self.parked[run][chunk] = self.cycle
            while self.landed[run] in self.parked[run]:
                landed = self.landed[run]
                del self.parked[run][landed]
                self.landed[run] += 1
                self.wakes[self.cycle + self.key_delay].append(("avail", run, landed))

    def avail(self, run, chunk):
        self.visible[run] += min(4, self.lengths[run] - 4 * chunk)
        if chunk == 0 and self.chunk_count[run] > 1:
            self.raise_request(run, urgent=False, key=self.ranks[run][3], staged=4)
        self.wake(self.levels, run // 2)

    # Main loop

    def idle_cause(self):
        heap = self.dry_heap
        while heap:
            _, run, count = heap[0]
            if self.popped[run] == count and self.visible[run] == count:
                break
            heapq.heappop(heap)
        if not heap:
            return 5
        run = heap[0][1]
        chunk = self.visible[run] // 4
        rlast = self.rlast_at[run][chunk]
        if rlast is not None and self.cycle > rlast:
            return 4
        if self.ar_at[run][chunk] is not None:
            return 3
        if self.admitted[run] > chunk:
            return 2
        return 1

    def run(self, limit, progress):
        for run in range(self.runs):
            self.loads.append(run)
        self.cycle = TABLE_START
        for level in range(self.levels, 0, -1):
            for channel in range(1 << (level - 1)):
                self.wake(level, channel)
        stall_limit = 200_000 + 20 * self.latency
        while len(self.out_times) < self.total:
            if self.out_times and self.cycle - self.out_times[-1] > stall_limit:
                raise RuntimeError(f"stalled at cycle {self.cycle}, {len(self.out_times)} "
                                   f"of {self.total} entries out, A {self.admission}")
            if self.cycle > limit:
                raise RuntimeError(f"no finish by cycle {limit}, {len(self.out_times)} entries out")

            self.commit()
            for item in self.wakes.pop(self.cycle, ()):
                if item[0] == "avail":
                    self.avail(item[1], item[2])
                else:
                    self.wake(item[0], item[1])
            self.step_tree()
            if self.root_output():
                self.codes.append(0)
            elif self.out_times:
                self.codes.append(self.idle_cause())

            if self.order == "forecast":
                self.pick_forecast()
            else:
                self.admit_classes()
                self.take_refill()
                self.issue_classes()
            self.issue_ar()

            self.max_admission = max(self.max_admission, self.admission)
            if self.admission > self.pool:
                raise AssertionError(f"A {self.admission} above the pool at cycle {self.cycle}")
            self.cycle += 1
            if progress and self.cycle % 100_000 == 0:
                print(f"  cycle {self.cycle}: {len(self.out_times)} out, A {self.admission}, "
                      f"ARIDs free {len(self.free_ids)}", flush=True)

    # Results

    def summary(self):
        times = self.out_times
        total = len(times)
        low = times[total // 10]
        high = times[total - 1 - total // 10]
        span = high - low
        inside = sum(1 for cycle in times if low <= cycle < high)
        codes = self.codes[low - times[0]:high - times[0]]
        causes = {name: codes.count(code + 1) for code, name in enumerate(STATES + ("tree",))}
        loops = [gap for cycle, gap in self.loops if low <= cycle < high]
        late = 0
        count = 0
        waits = [0, 0, 0]
        for run in range(self.runs):
            for chunk in range(1, min(len(self.admitted_at[run]), self.landed[run])):
                if not low <= self.rlast_at[run][chunk] < high:
                    continue
                count += 1
                dry_at = self.dry_time(run, chunk)
                if dry_at is not None and dry_at <= self.admitted_at[run][chunk]:
                    late += 1
                waits[0] += self.admitted_at[run][chunk] - self.raised_at[run][chunk - 1]
                waits[1] += self.ar_at[run][chunk] - self.admitted_at[run][chunk]
                waits[2] += self.rlast_at[run][chunk] - self.ar_at[run][chunk]
        return {
            "rate": inside / span,
            "whole": total / (times[-1] - times[0] + 1),
            "idle": {cause: causes[cause] / span for cause in STATES + ("tree",)},
            "loop": sum(loops) / max(1, len(loops)),
            "late": late / max(1, count),
            "waits": [wait / max(1, count) for wait in waits],
            "lost": [sum(1 for cycle in self.lost[level] if low <= cycle < high) / span
                     for level in range(1, self.levels + 1)],
            "max_admission": self.max_admission,
            "cycles": times[-1],
        }

    def dry_time(self, run, chunk):
        pops = self.pop_times[run]
        return pops[4 * chunk - 1] if 4 * chunk - 1 < len(pops) else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--entry", type=int, choices=(16, 32, 64), default=64)
    parser.add_argument("--order", choices=ORDERS, default="classes")
    parser.add_argument("--case", choices=("perf_4096x64b", "perf_4096x16b"))
    parser.add_argument("--keys", choices=("random", "equal", "presorted"), default="random")
    parser.add_argument("--runs", type=int, default=4096)
    parser.add_argument("--length", type=int, default=62)
    parser.add_argument("--pool", type=int, default=POOL_LINES)
    parser.add_argument("--latency", type=int, default=LATENCY)
    parser.add_argument("--pick-ahead", type=int, default=4)
    parser.add_argument("--pick-interval", type=int, default=2)
    parser.add_argument("--key-delay", type=int, default=KEY_DELAY)
    parser.add_argument("--dry-skip", action="store_true",
                        help="the leaf records a request for a dry pair without a compare slot")
    parser.add_argument("--dry-order", choices=("urgent", "forecast"), default="urgent",
                        help="serve a run that holds no chunk first, or in forecast order")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="")
    parser.add_argument("--progress", action="store_true")
    parser.add_argument("--limit", type=int, default=20_000_000)
    args = parser.parse_args()

    started = time.time()
    values = case_values(args.case) if args.case else make_values(args.keys, args.runs,
                                                                 args.length, args.seed)
    model = Model(args, ranks_from_values(values))
    label = args.name or f"{args.order}_{args.entry}b"
    print(f"rate model: {label}: {model.runs} runs, {model.total} entries, {args.entry}-byte "
          f"entries, order {args.order}", flush=True)
    try:
        model.run(args.limit, args.progress)
    except (RuntimeError, AssertionError) as error:
        print(f"FAIL rate model {label}: {error}")
        return 1
    result = model.summary()
    print(f"MEASURE rate_{label} {result['rate']:.4f} entries per cycle (window), "
          f"{result['whole']:.4f} whole job, {result['cycles']} cycles "
          f"({time.time() - started:.0f} s)")
    for cause, share in result["idle"].items():
        print(f"MEASURE idle_{cause}_{label} {100.0 * share:.3f}%")
    print(f"MEASURE late_refills_{label} {100.0 * result['late']:.1f}%")
    print(f"MEASURE arid_loop_{label} {result['loop']:.1f} cycles")
    print(f"rate model: {label}: compare slots lost per cycle, cells 1 to {LEVELS}: "
          + " ".join(f"{share:.4f}" for share in result["lost"]))
    print(f"rate model: {label}: raise to admission {result['waits'][0]:.1f}, admission to AR "
          f"{result['waits'][1]:.1f}, AR to RLAST {result['waits'][2]:.1f} cycles mean")
    print(f"MEASURE max_admission_{label} {result['max_admission']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
