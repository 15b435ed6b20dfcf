#!/usr/bin/env python3
"""Deep-channel rate bound of the merge tree"""

import argparse
import collections
import random

DEEP_LEVELS = 7
WINDOW = 9
COVER = 2

# Latencies of the RTL: a release becomes readable in cell DEEP_LEVELS 8 cycles after it leaves
# the window, plus the cycle of the predictor's release register, and a refill between deep
# cells takes 6 cycles
BOUNDARY_LAT = 9
DEEP_LAT = 6


def run(level, depth, boundary_lat, deep_lat, cycles, seed):
    rnd = random.Random(seed)
    levels = list(range(level, DEEP_LEVELS + 1))
    fifo = {k: [collections.deque() for _ in range(2 ** (k - level + 1))] for k in levels}
    requests = {k: collections.deque() for k in levels}
    side = {}
    waiting = collections.deque()
    window = collections.deque([None] * WINDOW)
    out = 0
    mark = None

    # Start with every FIFO owed its full depth
    for k in levels:
        for index in range(2 ** (k - level + 1)):
            for _ in range(depth):
                if k == DEEP_LEVELS:
                    waiting.append(index)
                else:
                    requests[k + 1].append(index)

    for now in range(cycles):
        # Release the oldest boundary request whose channel has room in the window
        released = None
        for position, chan in enumerate(waiting):
            if sum(1 for seen in window if seen == chan) < COVER:
                released = chan
                del waiting[position]
                break
        window.appendleft(released)
        window.pop()
        if released is not None:
            fifo[DEEP_LEVELS][released].append(now + boundary_lat)

        # Serve one request per cell, the oldest whose winner has arrived
        for k in reversed(levels):
            queue = [0] if k == level else requests[k]
            served = None
            for position, chan in enumerate(queue):
                winner = side.setdefault((k, chan), rnd.randrange(2))
                entries = fifo[k][2 * chan + winner]
                if entries and entries[0] <= now:
                    served = (position, chan, winner)
                    break
            if served is None:
                continue
            position, chan, winner = served
            fifo[k][2 * chan + winner].popleft()
            del side[(k, chan)]
            if k == level:
                out += 1
            else:
                del requests[k][position]
                fifo[k - 1][chan].append(now + deep_lat)
            if k == DEEP_LEVELS:
                waiting.append(2 * chan + winner)
            else:
                requests[k + 1].append(2 * chan + winner)

        if now == cycles // 5:
            mark = (now, out)

    return (out - mark[1]) / (cycles - mark[0])


def bound(level):
    return min(1.0, 2.0 * 2 ** (DEEP_LEVELS + 1 - level) / (WINDOW + 1))


def write_figures(path, cycles, seeds):
    # Depth 8 with the latencies of the RTL, for every deep cell
    lines = []
    for level in range(1, DEEP_LEVELS + 1):
        rates = [run(level, 8, BOUNDARY_LAT, DEEP_LAT, cycles, seed) for seed in range(seeds)]
        mean = sum(rates) / len(rates)
        print(
            f"MODEL deep_rate_cell{level} depth 8, RTL latencies: mean {mean:.4f}, "
            f"{min(rates):.4f} to {max(rates):.4f} entries/cycle (r(k) {bound(level):.3f})",
            flush=True,
        )
        lines.append(f"{level} {mean:.4f}\n")
    with open(path, "w") as handle:
        handle.writelines(lines)
    print(f"MODEL figures written to {path}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cycles", type=int, default=60000)
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--figures", help="write the depth-8 figure of every deep cell to this file")
    args = parser.parse_args()

    if args.figures:
        write_figures(args.figures, args.cycles, args.seeds)
        return

    cases = [
        ("RTL latencies", 8, BOUNDARY_LAT, DEEP_LAT),
        ("one-cycle latencies", 8, 1, 1),
        ("RTL latencies", 16, BOUNDARY_LAT, DEEP_LAT),
        ("RTL latencies", 24, BOUNDARY_LAT, DEEP_LAT),
    ]
    for level in (6, 7):
        for name, depth, boundary_lat, deep_lat in cases:
            rates = [run(level, depth, boundary_lat, deep_lat, args.cycles, seed) for seed in range(args.seeds)]
            print(
                f"MODEL deep_rate_cell{level} depth {depth}, {name}: "
                f"{min(rates):.4f} to {max(rates):.4f} entries/cycle (r(k) less 0.01 {bound(level) - 0.01:.3f})",
                flush=True,
            )


if __name__ == "__main__":
    main()
