#!/usr/bin/env python3
# Merge rate model of the read loop and payload pool

import argparse
import collections
import sys
import time

import numpy as np

RUNS = 4096
LEVELS = 12
DEEP_LEVELS = 7
POOL_LINES = 32768
LATENCY = 500
ARIDS = 128
KEY_DELAY = 5
ROOT_DEPTH = 8
DEEP_REFILL = 4
SHALLOW_REFILL = 7
LEAF_REFILL = 10
WINDOW = 9
TABLE_START = 1010
FINISHED = 1 << 62
LINES_PER_CHUNK = {64: 4, 32: 2, 16: 1}
ENTRIES_PER_LINE = {64: 1, 32: 2, 16: 4}

ORDERS = ("recent", "fifo", "staged", "staged-refile", "recent-refile")
URGENT = 0
RECENT = 1
STAGED_BASE = 2


def make_ranks(rng, runs, length, keys):
    """Return each run's entries as ranks in the merged (key, run) order."""
    if keys == "random":
        values = np.sort(rng.integers(0, 2**63, size=(runs, length), dtype=np.int64), axis=1)
    elif keys == "equal":
        values = np.zeros((runs, length), dtype=np.int64)
    elif keys == "presorted":
        values = np.arange(runs * length, dtype=np.int64).reshape(runs, length)
    else:
        raise ValueError(keys)
    run_index = np.repeat(np.arange(runs), length)
    order = np.lexsort((run_index, values.ravel()))
    ranks = np.empty(runs * length, dtype=np.int64)
    ranks[order] = np.arange(runs * length)
    return [row.tolist() for row in ranks.reshape(runs, length)]


class Model:
    def __init__(self, args):
        self.lines_per_chunk = LINES_PER_CHUNK[args.entry]
        self.entries_per_line = ENTRIES_PER_LINE[args.entry]
        self.beats = self.lines_per_chunk
        self.depth_e = args.e
        self.pool = args.pool
        self.latency = args.latency
        self.order = args.order
        self.fixed = args.fixed
        self.progress = args.progress
        self.promote = not args.no_promote
        self.move_urgent = not args.keep_urgent
        self.runs = args.runs
        self.levels = args.runs.bit_length() - 1
        self.length = args.length
        rng = np.random.default_rng(args.seed)
        self.ranks = make_ranks(rng, self.runs, self.length, args.keys)
        self.total = self.runs * self.length
        self.chunks = (self.length + 3) // 4

        # Tree FIFOs, fifos[k][i] is input i of cell k
        self.fifos = [None] + [[collections.deque() for _ in range(1 << k)]
                               for k in range(1, self.levels)]
        self.depth = [0] + [8 if k <= DEEP_LEVELS else 2 for k in range(1, self.levels)]
        self.node_done = [None] + [[False] * (1 << (k - 1)) for k in range(1, self.levels + 1)]
        self.root = collections.deque()
        self.latency_of = [0] + [self.node_latency(level, args.tree_latency)
                                 for level in range(1, self.levels + 1)]
        self.boundary = DEEP_LEVELS + 1 if self.levels > DEEP_LEVELS + 1 else 0
        self.releases = [collections.deque() for _ in range(1 << DEEP_LEVELS)]
        self.wakes = collections.defaultdict(list)
        self.work = []
        self.queued = [None] + [[False] * (1 << (k - 1)) for k in range(1, self.levels + 1)]

        # Per-run state
        runs = self.runs
        self.popped = [0] * runs
        self.visible = [0] * runs
        self.fetched = [0] * runs
        self.requested = [0] * runs
        self.tokens = [0] * runs
        self.held_lines = [0] * runs
        self.held_keys = [0] * runs
        self.charge = [self.lines_per_chunk] * runs
        self.starved = [False] * runs
        self.admission = self.depth_e + sum(self.charge)
        self.region_lines = 0
        self.total_held = 0
        self.region_entries = 0

        # Requests and AXI
        self.queues = [collections.deque() for _ in range(STAGED_BASE + 5)]
        self.first_issued = 0
        self.free_ids = collections.deque(range(ARIDS))
        self.last_issue = [None] * ARIDS
        self.loops = []
        self.events = collections.defaultdict(list)
        self.bus_next = TABLE_START + self.latency + RUNS // 4

        # Results
        self.cycle = 0
        self.out_times = []
        self.max_admission = self.admission
        self.max_in_use = 0
        self.max_region = 0
        self.deliveries = []

    # Chunk and line shapes
    def chunk_entries(self, run, chunk):
        return min(4, self.length - 4 * chunk)

    def chunk_lines(self, run, chunk):
        return -(-self.chunk_entries(run, chunk) // self.entries_per_line)

    def last_in_line(self, offset):
        return offset % self.entries_per_line == self.entries_per_line - 1 or offset == self.length - 1

    def run_charge(self, run, held, fetched):
        if fetched == self.chunks:
            return held
        return max(self.lines_per_chunk, held)

    def set_charge(self, run):
        new = self.run_charge(run, self.held_lines[run], self.fetched[run])
        self.admission += new - self.charge[run]
        self.charge[run] = new

    # Tree
    def head(self, level, index):
        if level == self.levels:
            run = index
            if self.popped[run] < self.visible[run]:
                return self.ranks[run][self.popped[run]]
            if self.popped[run] == self.length:
                return FINISHED
            self.starved[run] = True
            return None
        fifo = self.fifos[level][index]
        if not fifo:
            return None
        value, ready = fifo[0]
        return value if ready <= self.cycle else None

    def node_latency(self, level, scale):
        """Cycles from a serve at this level to the entry being readable one level up."""
        if scale is not None:
            return scale
        if level <= DEEP_LEVELS + 1:
            return DEEP_REFILL
        return LEAF_REFILL if level == self.levels else SHALLOW_REFILL

    def wake(self, level, channel):
        if not self.queued[level][channel]:
            self.queued[level][channel] = True
            self.work.append((level, channel))

    def run_tree(self):
        work = self.work
        while work:
            level, channel = work.pop()
            self.queued[level][channel] = False
            self.serve(level, channel)

    def serve(self, level, channel):
        out = self.root if level == 1 else self.fifos[level - 1][channel]
        cap = ROOT_DEPTH if level == 1 else self.depth[level - 1]
        while len(out) < cap and not self.node_done[level][channel]:
            left = self.head(level, 2 * channel)
            right = self.head(level, 2 * channel + 1)
            if left is None or right is None:
                return

            # Hold a boundary channel to two releases per predictor window
            if level == self.boundary:
                releases = self.releases[channel]
                if len(releases) == 2 and self.cycle - releases[0] < WINDOW + 1:
                    self.wakes[releases[0] + WINDOW + 1].append((level, channel))
                    return
                releases.append(self.cycle)
                if len(releases) > 2:
                    releases.popleft()
            ready = self.cycle + self.latency_of[level]
            if left == FINISHED and right == FINISHED:
                out.append((FINISHED, ready))
                self.node_done[level][channel] = True
            else:
                side = 2 * channel if left < right else 2 * channel + 1
                value = min(left, right)
                if level == self.levels:
                    self.leaf_pop(side)
                else:
                    self.fifos[level][side].popleft()
                    self.wake(level + 1, side)
                out.append((value, ready))
            if level > 1:
                self.wakes[ready].append((level - 1, channel // 2))

    # Leaf pop and line release
    def leaf_pop(self, run):
        offset = self.popped[run]
        self.popped[run] += 1
        self.region_entries += 1
        self.held_keys[run] -= 1
        if self.last_in_line(offset):
            self.held_lines[run] -= 1
            self.total_held -= 1
            self.region_lines += 1
            if not self.fixed:
                self.set_charge(run)
        half_free = offset % 4 == 3 or offset == self.length - 1
        if half_free and not self.fixed:
            self.raise_request(run)

        # Promote a waiting request once its run holds no line, or a class head that is not
        # admissible can block it for good
        if self.promote and self.held_lines[run] == 0 and self.tokens[run]:
            self.queues[URGENT].append((run, self.cycle))
        if self.order.endswith("refile") and self.tokens[run]:
            self.queues[self.staged_class(run)].append((run, self.cycle))

    def root_output(self):
        if not self.root or self.root[0][0] == FINISHED or self.root[0][1] > self.cycle:
            return
        rank, _ = self.root.popleft()
        self.region_entries -= 1
        if rank != len(self.out_times):
            raise AssertionError(f"output rank {rank} at position {len(self.out_times)}")
        self.out_times.append(self.cycle)
        run, offset = self.rank_owner[rank]
        if self.last_in_line(offset):
            self.region_lines -= 1
        if self.fixed and (offset % 4 == 3 or offset == self.length - 1):
            self.raise_request(run)
        self.wake(1, 0)

    # Requests
    def staged_class(self, run):
        return STAGED_BASE + min(self.held_keys[run], 4)

    def raise_request(self, run, second=False):
        if self.requested[run] == self.chunks:
            return
        self.requested[run] += 1
        self.tokens[run] += 1
        if self.held_lines[run] == 0 and not second:
            queue = URGENT
        elif self.order in ("recent", "recent-refile", "fifo"):
            queue = RECENT
        else:
            queue = self.staged_class(run)
        self.queues[queue].append((run, self.cycle))

    def age_requests(self):
        if self.order not in ("recent", "recent-refile"):
            return
        recent = self.queues[RECENT]
        while recent and self.cycle - recent[0][1] > self.latency:
            run, _ = recent.popleft()
            if self.tokens[run]:
                self.queues[self.staged_class(run)].append((run, self.cycle))

    def admissible(self, run):
        if self.fixed or self.held_lines[run] == 0:
            return True
        chunk = self.fetched[run]
        held = self.held_lines[run] + self.chunk_lines(run, chunk)
        new = self.run_charge(run, held, chunk + 1)
        return self.admission - self.charge[run] + new <= self.pool

    def pick(self):
        for index, queue in enumerate(self.queues):
            if index != URGENT and self.first_issued < self.runs:
                return None
            while queue and self.tokens[queue[0][0]] == 0:
                queue.popleft()
            if not queue:
                continue
            run = queue[0][0]
            if self.admissible(run):
                queue.popleft()
                return run

            # Move an urgent request whose run has since taken lines out of the way
            if index == URGENT and self.move_urgent:
                queue.popleft()
                self.queues[self.staged_class(run) if self.order.startswith("staged")
                            else RECENT].append((run, self.cycle))
                continue
            if self.order == "fifo" and index == RECENT:
                return None
        return None

    def issue(self):
        if not self.free_ids:
            return
        run = self.pick()
        if run is None:
            return
        if self.fetched[run] == 0:
            self.first_issued += 1
        arid = self.free_ids.popleft()
        if self.last_issue[arid] is not None:
            self.loops.append((self.cycle, self.cycle - self.last_issue[arid]))
        self.last_issue[arid] = self.cycle

        chunk = self.fetched[run]
        self.fetched[run] += 1
        self.tokens[run] -= 1
        self.held_lines[run] += self.chunk_lines(run, chunk)
        self.total_held += self.chunk_lines(run, chunk)
        self.held_keys[run] += self.chunk_entries(run, chunk)
        if not self.fixed:
            self.set_charge(run)
        start = max(self.cycle + self.latency, self.bus_next)
        done = start + self.beats - 1
        self.bus_next = done + 1
        self.events[done + 1].append(("id", arid))
        self.events[done + KEY_DELAY].append(("chunk", run, chunk))

    def deliver(self, run, chunk):
        if chunk > 0:
            self.deliveries.append((self.cycle, self.starved[run]))
        self.starved[run] = False
        self.visible[run] += self.chunk_entries(run, chunk)
        self.wake(self.levels, run // 2)

    # Main loop
    def run(self, limit):
        self.rank_owner = [None] * self.total
        for run in range(self.runs):
            for offset, rank in enumerate(self.ranks[run]):
                self.rank_owner[rank] = (run, offset)
        starts = {TABLE_START + run // 4: [] for run in range(self.runs)}
        for run in range(self.runs):
            starts[TABLE_START + run // 4].append(run)
        for level in range(1, self.levels + 1):
            for channel in range(1 << (level - 1)):
                self.wake(level, channel)

        while len(self.out_times) < self.total:
            if self.out_times and self.cycle - self.out_times[-1] > 100_000:
                self.report_stall()
                raise RuntimeError(f"stalled at cycle {self.cycle}, {len(self.out_times)} entries out")
            if self.cycle > limit:
                raise RuntimeError(f"no finish by cycle {limit}, {len(self.out_times)} entries out")
            for run in starts.pop(self.cycle, ()):
                self.raise_request(run)
                if self.chunks > 1:
                    self.raise_request(run, second=True)
            for event in self.events.pop(self.cycle, ()):
                if event[0] == "id":
                    self.free_ids.append(event[1])
                else:
                    self.deliver(event[1], event[2])
            for level, channel in self.wakes.pop(self.cycle, ()):
                self.wake(level, channel)
            self.run_tree()
            self.root_output()
            self.run_tree()
            self.age_requests()
            self.issue()

            in_use = self.region_lines + self.total_held
            self.max_in_use = max(self.max_in_use, in_use)
            self.max_admission = max(self.max_admission, self.admission)
            self.max_region = max(self.max_region, self.region_entries)
            if self.region_entries > self.depth_e:
                raise AssertionError(f"{self.region_entries} entries between leaf and root at "
                                     f"cycle {self.cycle}, above E")
            if not self.fixed and (self.admission > self.pool or in_use > self.pool):
                raise AssertionError(f"pool overrun at cycle {self.cycle}: A {self.admission}, "
                                     f"in use {in_use}")
            self.cycle += 1
            if self.progress and self.cycle % 50_000 == 0:
                print(f"  cycle {self.cycle}: {len(self.out_times)} out, A {self.admission}, "
                      f"in use {in_use}, ARIDs free {len(self.free_ids)}", flush=True)

    def report_stall(self):
        dry = [run for run in range(self.runs)
               if self.popped[run] == self.visible[run] < self.length and self.starved[run]]
        print(f"  A {self.admission}, held {self.total_held}, region {self.region_lines}, "
              f"{len(dry)} dry runs, queues {[len(queue) for queue in self.queues]}")
        for run in dry[:8]:
            print(f"  run {run}: popped {self.popped[run]}, fetched {self.fetched[run]}, "
                  f"requested {self.requested[run]}, tokens {self.tokens[run]}, "
                  f"held lines {self.held_lines[run]}, keys {self.held_keys[run]}, "
                  f"charge {self.charge[run]}")

    # Results
    def summary(self):
        times = self.out_times
        low = int(0.1 * self.total)
        high = int(0.9 * self.total)
        window = (high - low) / (times[high] - times[low])
        whole = self.total / (times[-1] - times[0] + 1)
        gaps = [gap for cycle, gap in self.loops if times[low] <= cycle <= times[high]]
        loop = sum(gaps) / max(1, len(gaps))
        inside = [dry for cycle, dry in self.deliveries if times[low] <= cycle <= times[high]]
        return {
            "window_rate": window,
            "whole_rate": whole,
            "first_output": times[0],
            "cycles": times[-1] + 1,
            "max_admission": self.max_admission,
            "max_in_use": self.max_in_use,
            "max_region": self.max_region,
            "dry_share": sum(inside) / max(1, len(inside)),
            "refills": len(inside),
            "mean_loop": loop,
        }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--entry", type=int, choices=(16, 32, 64), action="append")
    parser.add_argument("--order", choices=ORDERS, action="append")
    parser.add_argument("--keys", choices=("random", "equal", "presorted"), default="random")
    parser.add_argument("--runs", type=int, default=RUNS)
    parser.add_argument("--length", type=int, default=64)
    parser.add_argument("--e", type=int, default=9800)
    parser.add_argument("--pool", type=int, default=POOL_LINES)
    parser.add_argument("--latency", type=int, default=LATENCY)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tree-latency", type=int,
                        help="one refill time for every cell instead of the tree's own")
    parser.add_argument("--fixed", action="store_true",
                        help="fixed halves, refill when a half's last entry leaves the root")
    parser.add_argument("--progress", action="store_true")
    parser.add_argument("--no-promote", action="store_true",
                        help="leave a waiting request in its class when its run runs dry")
    parser.add_argument("--keep-urgent", action="store_true",
                        help="leave an urgent request at the head when its run has taken lines")
    parser.add_argument("--limit", type=int, default=50_000_000)
    args = parser.parse_args()
    entries = args.entry or [64, 16]
    orders = args.order or ["recent"]
    print(f"{'entry':>5} {'order':>14} {'rate':>7} {'whole':>7} {'first':>7} {'max A':>7} "
          f"{'in use':>7} {'dry':>7} {'loop':>6}")
    for entry in entries:
        for order in orders:
            args.entry = entry
            args.order = order
            started = time.time()
            model = Model(args)
            model.run(args.limit)
            result = model.summary()
            print(f"{entry:>5} {order:>14} {result['window_rate']:7.4f} {result['whole_rate']:7.4f} "
                  f"{result['first_output']:7d} {result['max_admission']:7d} "
                  f"{result['max_in_use']:7d} {result['dry_share']:7.4f} "
                  f"{result['mean_loop']:6.1f}  ({time.time() - started:.0f} s)", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
