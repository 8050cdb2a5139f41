#!/usr/bin/env python3
"""Queue sizing of the road-chaining merge at the rate case."""
import argparse
import collections
import math
import sys
import time

import numpy as np

EVENT_GAP = 900
ROADS = 128
FIT_CYCLES = (256, 300)
LINK_DELAY = 2
LOCAL_DEPTH = 2048
UP_DEPTH = 512
CLOCK_MHZ = 360
POLICIES = ("upstream first", "local first", "alternate")
CASES = (
    ("two chips with bitmaps", 2, 2),
    ("four chips without bitmaps", 4, 1),
    ("three chips with bitmaps (stress)", 3, 2),
)


def draws(events, seed):
    rng = np.random.default_rng(seed)
    arrivals = np.cumsum(rng.geometric(1 / EVENT_GAP, events))
    fit_cycles = rng.integers(FIT_CYCLES[0], FIT_CYCLES[1] + 1, (4, events))
    return arrivals, fit_cycles


def road_path(arrivals, fit_cycles, words):
    starts, fit_ends = [], []
    road_free = fit_last = fit_before = 0
    for arrival, fit in zip(arrivals.tolist(), fit_cycles.tolist()):
        # Two bank contexts, so an event's roads wait for the fit of the event two back
        start = max(arrival, road_free, fit_before)
        road_free = start + words + 1
        fit_end = max(max(start, fit_last) + fit, start + words)
        fit_before, fit_last = fit_last, fit_end
        starts.append(start)
        fit_ends.append(fit_end)
    return np.array(starts), np.array(fit_ends)


# Fast model

def serve(start, length, floor=None):
    ready = start if floor is None else np.maximum(start, floor)
    before = np.cumsum(length) - length
    finish = np.maximum.accumulate(ready - before) + before + length
    return finish - length, finish


def run_curve(begin, length):
    order = np.argsort(begin, kind="stable")
    begin, length = begin[order], length[order]
    after = np.cumsum(length)
    times = np.column_stack((begin, begin + length)).ravel()
    counts = np.column_stack((after - length, after)).ravel()
    return times.astype(float), counts.astype(float)


def combine(*terms):
    times = np.unique(np.concatenate([[0.0]] + [curve[0] for _, curve in terms]))
    counts = sum(sign * np.interp(times, *curve) for sign, curve in terms)
    return times, counts


def probe(runs, now):
    arrived = rate = 0
    upcoming = math.inf
    for start, end in runs:
        if now >= end:
            arrived += end - start
        elif now >= start:
            arrived += now - start
            rate = 1
            upcoming = min(upcoming, end)
        else:
            upcoming = min(upcoming, start)
    return arrived, rate, upcoming


def step_merge(policy, floors, local_start, words, upstream):
    """Road-word departures of both sources, stepped from one rate change to the next.

    Alternating sources share the cycles half and half while both have words of the event, which is
    what packet-by-packet alternation averages to.
    """
    up_event, up_start, up_length = (array.tolist() for array in upstream[:3])
    times, local_counts, up_counts, roads_done = [0], [0], [0], []
    local_total = up_total = 0
    index = 0
    for event, (floor, start) in enumerate(zip(floors.tolist(), local_start.tolist())):
        up_runs = []
        while index < len(up_event) and up_event[index] == event:
            up_runs.append((up_start[index], up_start[index] + up_length[index]))
            index += 1
        local_end = start + words
        up_need = sum(end - begin for begin, end in up_runs)
        local_sent = up_sent = 0
        now = floor
        times.append(now)
        local_counts.append(local_total)
        up_counts.append(up_total)

        while local_sent < words or up_sent < up_need:
            if now < start:
                local_queue, local_rate, local_next = -local_sent, 0, start
            elif now < local_end:
                local_queue, local_rate, local_next = now - start - local_sent, 1, local_end
            else:
                local_queue, local_rate, local_next = words - local_sent, 0, math.inf
            up_in, up_rate, up_next = probe(up_runs, now)
            up_queue = up_in - up_sent
            local_busy = local_queue > 0 or local_rate > 0
            up_busy = up_queue > 0 or up_rate > 0

            # Share of the link
            if policy == "upstream first":
                up_share = 1 if up_busy else 0
                local_share = 1 - up_share
            elif policy == "local first":
                local_share = 1 if local_busy else 0
                up_share = 1 - local_share
            else:
                local_share = up_share = 0.5 if local_busy and up_busy else 1
            local_out = local_share if local_queue > 0 else min(local_share, local_rate)
            up_out = up_share if up_queue > 0 else min(up_share, up_rate)

            # Time to the next change
            step = min(local_next, up_next) - now
            if local_queue > 0 and local_out > local_rate:
                step = min(step, local_queue / (local_out - local_rate))
            if up_queue > 0 and up_out > up_rate:
                step = min(step, up_queue / (up_out - up_rate))

            now += step
            local_sent += local_out * step
            up_sent += up_out * step
            times.append(now)
            local_counts.append(local_total + local_sent)
            up_counts.append(up_total + up_sent)
        local_total += words
        up_total += up_need
        roads_done.append(now)
    times = np.array(times, float)
    return (times, np.array(local_counts, float)), (times, np.array(up_counts, float)), np.array(roads_done)


def merge(local_start, words, upstream):
    up_event, up_start, up_length, up_end = upstream
    events = len(local_start)
    every = np.arange(events)
    single = np.ones(events, np.int64)

    # Merged output, the same for every policy
    end_ready = np.maximum(local_start + words, up_end) + 1
    item_event = np.concatenate((every, up_event, every))
    item_start = np.concatenate((local_start, up_start, end_ready))
    item_length = np.concatenate((np.full(events, words), up_length, single))
    is_end = np.repeat([False, False, True], [events, len(up_event), events])
    order = np.lexsort((item_start, item_event))
    begin, finish = serve(item_start[order], item_length[order])
    road = ~is_end[order]
    end_word = begin[~road]
    out_event, out_begin = item_event[order][road], begin[road]
    out_length, out_finish = item_length[order][road], finish[road]

    # An event's words wait until the end word of the one before has left
    floors = np.concatenate(([0], end_word[:-1] + 1))

    # Queue curves per policy
    ends = run_curve(end_word, single)
    all_roads = run_curve(out_begin, out_length)
    local_in = run_curve(local_start, np.full(events, words + 1))
    up_in = run_curve(np.concatenate((up_start, up_end)), np.concatenate((up_length, single)))
    queues = {}
    for policy in POLICIES:
        if policy == "upstream first":
            up_roads = run_curve(serve(up_start, up_length, floors[up_event])[0], up_length)
            local_roads = combine((1, all_roads), (-1, up_roads))
        elif policy == "local first":
            local_roads = run_curve(serve(local_start, np.full(events, words), floors)[0], np.full(events, words))
            up_roads = combine((1, all_roads), (-1, local_roads))
        else:
            local_roads, up_roads, roads_done = step_merge(policy, floors, local_start, words, upstream)
            last_road = np.maximum.reduceat(out_finish, np.flatnonzero(np.diff(out_event, prepend=-1)))
            if not np.array_equal(roads_done, last_road):
                sys.exit("FAIL: the stepped merge and the merged output disagree on when roads finish")
        local_out = combine((1, local_roads), (1, ends))
        up_out = combine((1, up_roads), (1, ends))
        queues[policy] = (queue_stats(local_in, local_out, LOCAL_DEPTH), queue_stats(up_in, up_out, UP_DEPTH))

    # Back-to-back runs are joined for the next chip
    fresh = np.ones(len(out_begin), bool)
    fresh[1:] = (out_event[1:] != out_event[:-1]) | (out_begin[1:] != out_finish[:-1])
    heads = np.flatnonzero(fresh)
    output = (out_event[heads], out_begin[heads], np.add.reduceat(out_length, heads), end_word)
    return output, queues


def spread(first, last, weight):
    # Histogram on a half-word grid of a value that moves linearly from first to last over each piece
    low = np.floor(2 * np.minimum(first, last)).astype(np.int64)
    high = np.ceil(2 * np.maximum(first, last)).astype(np.int64)
    if low.min() < 0:
        sys.exit("FAIL: a word left a queue before it arrived")
    flat = high == low
    size = high.max() + 2
    hist = np.bincount(low[flat], weight[flat], size)
    density = weight[~flat] / (high - low)[~flat]
    hist += np.cumsum(np.bincount(low[~flat], density, size) - np.bincount(high[~flat], density, size))
    return hist


def inverse(curve, counts, side):
    times, values = curve
    rising = np.flatnonzero(np.diff(values) > 0)
    low, high = values[rising], values[rising + 1]
    slope = (times[rising + 1] - times[rising]) / (high - low)
    if side == "right":
        piece = np.searchsorted(low, counts, "right") - 1
    else:
        piece = np.searchsorted(high, counts, "left")
    return times[rising][piece] + (counts - low[piece]) * slope[piece]


def percentile(hist, fraction):
    return math.ceil(np.searchsorted(np.cumsum(hist) / hist.sum(), fraction) / 2)


def queue_stats(arrived, departed, depth):
    times, level = combine((1, arrived), (-1, departed))
    occupancy = spread(level[:-1], level[1:], np.diff(times))

    # Waits per word, first in first out
    marks = np.union1d(arrived[1], departed[1])
    start, end = marks[:-1], marks[1:]
    first = inverse(departed, start, "right") - inverse(arrived, start, "right")
    last = inverse(departed, end, "left") - inverse(arrived, end, "left")
    wait = spread(first, last, end - start)

    return {
        "p99": percentile(occupancy, 0.99),
        "p9999": percentile(occupancy, 0.9999),
        "max": math.ceil(level.max()),
        "full": occupancy[2 * depth:].sum() / occupancy.sum(),
        "wait_p99": percentile(wait, 0.99),
        "wait_max": math.ceil(max(first.max(), last.max())),
    }


def chain_model(chips, packet, events, seed):
    arrivals, fit_cycles = draws(events, seed)
    words = ROADS * packet
    starts, fit_ends = road_path(arrivals, fit_cycles[0], words)
    stream = (np.arange(events), starts, np.full(events, words), starts + words)
    results = {}
    for chip in range(1, chips):
        upstream = (stream[0], stream[1] + LINK_DELAY, stream[2], stream[3] + LINK_DELAY)
        starts, fit_ends = road_path(arrivals, fit_cycles[chip], words)
        stream, queues = merge(starts, words, upstream)
        results.update(((policy, chip + 1), queues[policy]) for policy in POLICIES)
    utilisation = (stream[2].sum() + events) / (stream[3][-1] + 1 - stream[1][0])
    return results, utilisation, np.percentile(fit_ends - arrivals, 99)


# Cycle model, packets whole

def cycle_merge(local, upstream, events, packet, policy):
    queues = (collections.deque(), collections.deque())
    levels = (collections.Counter(), collections.Counter())
    output = {}
    event = cycle = busy = turn = 0
    while event < events:
        # The merge sees the words queued before this cycle
        if busy:
            busy -= 1
            output[cycle] = (event, False)
        else:
            ready = [len(queue) >= packet and all(queue[i] == (event, False) for i in range(packet))
                     for queue in queues]
            source = None
            if all(ready):
                source = {"local first": 0, "upstream first": 1}.get(policy, turn)
            elif any(ready):
                source = ready.index(True)
            if source is not None:
                for _ in range(packet):
                    queues[source].popleft()
                busy = packet - 1
                turn = 1 - source
                output[cycle] = (event, False)
            elif all(queue and queue[0] == (event, True) for queue in queues):
                for queue in queues:
                    queue.popleft()
                output[cycle] = (event, True)
                event += 1

        for queue, words, level in zip(queues, (local, upstream), levels):
            if cycle in words:
                queue.append(words.pop(cycle))
            level[len(queue)] += 1
        cycle += 1
    return output, [level_stats(level) for level in levels]


def level_stats(level):
    total = sum(level.values())
    running = 0
    for occupancy in sorted(level):
        running += level[occupancy]
        if running >= 0.99 * total:
            return occupancy, max(level)


def cycle_chain(chips, packet, events, seed, policy):
    arrivals, fit_cycles = draws(events, seed)
    words = ROADS * packet

    def local_words(chip):
        starts, _ = road_path(arrivals, fit_cycles[chip], words)
        return {start + offset: (event, offset == words)
                for event, start in enumerate(starts.tolist()) for offset in range(words + 1)}

    stream = local_words(0)
    results = {}
    for chip in range(1, chips):
        upstream = {cycle + LINK_DELAY: word for cycle, word in stream.items()}
        stream, results[chip + 1] = cycle_merge(local_words(chip), upstream, events, packet, policy)
    return results


def check(events, seed):
    failures = compared = 0
    for name, chips, packet in CASES:
        fast, _, _ = chain_model(chips, packet, events, seed)
        for policy in POLICIES:
            for chip, queues in cycle_chain(chips, packet, events, seed, policy).items():
                for queue, (p99, peak) in zip(("local", "upstream"), queues):
                    model = fast[policy, chip][queue == "upstream"]
                    # The fast model moves words as a fluid and may differ from whole packets by two of them
                    good = abs(model["p99"] - p99) <= 2 * packet and abs(model["max"] - peak) <= 2 * packet
                    failures += not good
                    compared += 1
                    print(f"{'PASS' if good else 'FAIL'} {name}, {policy}, chip {chip}, {queue} queue: "
                          f"cycle model p99 {p99} max {peak}, fast model p99 {model['p99']} max {model['max']}")
    return failures, compared


def report(name, chips, packet, events, seed):
    results, utilisation, latency = chain_model(chips, packet, events, seed)
    print(f"{name}: {chips * ROADS * packet + 1} words per event on the last link, utilisation "
          f"{100 * utilisation:.1f}%, fit end p99 {latency:.0f} cycles ({latency / CLOCK_MHZ:.2f} us) "
          f"after the last input word")
    columns = f"{'p99':>5} {'p99.99':>6} {'max':>5} {'full':>6} {'wait p99':>8} {'max':>5}"
    print(f"{'':20} {'local queue':<40} upstream queue")
    print(f"{'policy':<15} {'chip':>4} {columns}   {columns}  fits")
    for (policy, chip), queues in results.items():
        cells = []
        for stats in queues:
            cells.append(f"{stats['p99']:>5} {stats['p9999']:>6} {stats['max']:>5} {100 * stats['full']:>5.2f}%"
                         f" {stats['wait_p99']:>8} {stats['wait_max']:>5}")
        fits = queues[0]["max"] < LOCAL_DEPTH and queues[1]["max"] < UP_DEPTH
        print(f"{policy:<15} {chip:>4} {cells[0]}   {cells[1]}  {'yes' if fits else 'no'}")
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--events", type=int, default=300000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", type=int, default=0, metavar="EVENTS",
                        help="compare with the cycle model on this many events instead")
    args = parser.parse_args()
    began = time.time()
    if args.check:
        failures, compared = check(args.check, args.seed)
        print(f"{failures} of {compared} comparisons failed, {time.time() - began:.0f} s")
        return 1 if failures else 0

    print(f"{args.events} events, seed {args.seed}, local depth {LOCAL_DEPTH}, upstream depth {UP_DEPTH}, "
          f"occupancy in words, waits in cycles, full is the share of cycles at the depth or above")
    print()
    for name, chips, packet in CASES:
        report(name, chips, packet, args.events, args.seed)
    print(f"run time {time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
