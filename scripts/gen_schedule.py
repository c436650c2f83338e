#!/usr/bin/env python3
"""Choose the layer order of each base graph and report the engine cycle estimate.

The cycle model follows the decoder core. One circulant is read per cycle. A
column read by a layer stays pending until that layer writes it back, and the
write-backs of a layer can be used by a read from DISTANCE cycles after the
layer's last read, one per cycle on a single write port. The port first serves
columns that the reading layer still needs, then the oldest layer. The reader
takes any ready column of its layer and stalls only when none is ready.
"""

import argparse
import itertools
import sys

DISTANCE = 5
TARGET = 1.15
# the four core rows are always active
FIRST_LAYERS = 4
# the first iteration starts from an idle engine, so it is run once and not counted
ITERATIONS = 2


def simulate(layers, distance, limit=None):
    """Return the stalls of one steady-state iteration over layers (column lists).

    The simulation stops early once the stalls exceed limit.
    """
    masks = [sum(1 << col for col in layer) for layer in layers]
    pending = 0
    writes = []
    stalls = 0
    t = 0
    for iteration in range(ITERATIONS):
        counted = iteration == ITERATIONS - 1
        for mask in masks:
            unread = mask
            while unread:
                # write port, lowest column first within a layer
                if writes and writes[0][0] <= t:
                    chosen = writes[0]
                    for entry in writes:
                        if entry[0] > t:
                            break
                        if entry[1] & unread:
                            chosen = entry
                            break
                    needed = chosen[1] & unread
                    options = needed if needed else chosen[1]
                    bit = options & -options
                    chosen[1] ^= bit
                    pending ^= bit
                    if not chosen[1]:
                        writes.remove(chosen)

                # read port, lowest ready column first
                ready = unread & ~pending
                if ready:
                    bit = ready & -ready
                    unread ^= bit
                    pending |= bit
                elif counted:
                    stalls += 1
                    if limit is not None and stalls > limit:
                        return stalls
                t += 1
            writes.append([t - 1 + distance, mask])
    return stalls


def layer_stalls(rows, order, layers, distance, limit=None):
    return simulate([rows[row] for row in order if row < layers], distance, limit)


def stall_profile(rows, order, distance, first, limit=None):
    """Return the stalls for active-layer counts first to all rows, or None past limit."""
    profile = []
    for layers in range(first, len(rows) + 1):
        remaining = None if limit is None else limit - sum(profile)
        profile.append(layer_stalls(rows, order, layers, distance, remaining))
        if limit is not None and sum(profile) > limit:
            return None
    return profile


def insertion_cost(rows, order, distance):
    layers = max(order) + 1
    return tuple(layer_stalls(rows, order, layers, distance + extra) for extra in (0, 1, 2))


def choose_order(rows, distance=DISTANCE, passes=10):
    """Build the order by inserting rows in index order, then improve it by swaps.

    Rows are inserted in index order because the rows below L are exactly the
    active layers for L, so each insertion fixes the order used at one more
    active-layer count. Ties go to the position with more slack at a longer
    hazard distance. A swap is kept when it lowers the stalls summed over every
    active-layer count. The result depends only on the table and the distance.
    """
    # an iteration repeats cyclically, so row 0 can stay in front
    core = min(FIRST_LAYERS, len(rows))
    best = min(
        (insertion_cost(rows, list(perm), distance), list(perm))
        for perm in itertools.permutations(range(core))
        if perm[0] == 0
    )
    order = best[1]
    for row in range(core, len(rows)):
        candidates = []
        for position in range(1, len(order) + 1):
            trial = order[:position] + [row] + order[position:]
            candidates.append((insertion_cost(rows, trial, distance), position, trial))
        order = min(candidates)[2]

    # pairwise swaps; a swap changes only the counts above the lower of the two rows
    stalls = [0] * FIRST_LAYERS + stall_profile(rows, order, distance, FIRST_LAYERS)
    for _ in range(passes):
        improved = False
        for i, j in itertools.combinations(range(len(order)), 2):
            first = max(min(order[i], order[j]) + 1, FIRST_LAYERS)
            current = sum(stalls[first:])
            if current == 0:
                continue
            trial = list(order)
            trial[i], trial[j] = trial[j], trial[i]
            profile = stall_profile(rows, trial, distance, first, limit=current - 1)
            if profile is not None:
                order = trial
                stalls[first:] = profile
                improved = True
        if not improved:
            break
    return order


def report(name, rows, order, distance):
    print(f"{name}, hazard distance {distance}, order {' '.join(str(r) for r in order)}")
    print(f"{'layers':>6} {'circulants':>10} {'stalls':>6} {'cycles':>6} {'limit':>7} {'ratio':>6}")
    worst = 0.0
    for layers in range(FIRST_LAYERS, len(rows) + 1):
        circulants = sum(len(rows[row]) for row in range(layers))
        stalls = layer_stalls(rows, order, layers, distance)
        cycles = circulants + stalls
        limit = TARGET * circulants
        ratio = cycles / limit
        worst = max(worst, ratio)
        flag = "" if cycles <= limit else "  over"
        print(f"{layers:>6} {circulants:>10} {stalls:>6} {cycles:>6} {limit:>7.1f} {ratio:>6.3f}{flag}")
    print(f"{name}: worst ratio {worst:.3f} of {TARGET} x circulants")
    print()
    return worst <= 1.0


def main():
    import gen_bg_tables

    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--distance", type=int, default=DISTANCE, help="hazard distance in cycles")
    parser.add_argument("--identity", action="store_true", help="report rows in index order instead")
    args = parser.parse_args()

    met = True
    for graph in gen_bg_tables.GRAPHS:
        rows = [[col for col, _ in row] for row in gen_bg_tables.load_graph(graph["number"])]
        if args.identity:
            order = list(range(len(rows)))
        else:
            order = choose_order(rows, args.distance)
        met &= report(graph["name"], rows, order, args.distance)
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
