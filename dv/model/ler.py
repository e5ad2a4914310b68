#!/usr/bin/env python3
# Logical failure rate, windowed against whole history

import argparse
import math
import sys
import time

import numpy as np

from builder import build
from decoder import decode_tile, decode_whole
from lattice import GRAPH_Z, Lattice
from noise import sample

RATIO_LIMIT = 1.5
Z_95 = 1.959964
PROGRESS_SHOTS = 10000


def wilson(failures, shots):
    """95 % Wilson score interval of a binomial rate."""
    if shots == 0:
        return 0.0, 1.0
    rate = failures / shots
    scale = Z_95 * Z_95 / shots
    centre = (rate + scale / 2) / (1 + scale)
    half = Z_95 * math.sqrt(rate * (1 - rate) / shots + scale / (4 * shots)) / (1 + scale)
    return max(0.0, centre - half), min(1.0, centre + half)


def ratio_interval(failures_a, failures_b, shots):
    """Approximate 95 % interval of rate_a / rate_b by the log method."""
    if failures_a == 0 or failures_b == 0:
        return 0.0, math.inf
    spread = math.sqrt(1 / failures_a - 1 / shots + 1 / failures_b - 1 / shots)
    ratio = failures_a / failures_b
    return ratio * math.exp(-Z_95 * spread), ratio * math.exp(Z_95 * spread)


def run_distance(distance, shots, p, rounds_per_d, seed):
    lattice = Lattice(distance)
    rng = np.random.default_rng(seed)
    rounds = rounds_per_d * distance
    windowed = whole = only_windowed = only_whole = 0
    began = time.time()
    for shot in range(shots):
        # Simulate ALLOC Z, the syndrome rounds and MEASURE Z
        noise = sample(lattice, rng, p, rounds, alloc_basis="Z", readout=True)
        rows = build(noise)
        parity = noise.readout_parity()

        # Decode the Z graph, which sets the X frame that flips Z_L
        _, frame = decode_tile(rows, noise.readout_round, graphs=(GRAPH_Z,))
        _, whole_frame = decode_whole(rows, graphs=(GRAPH_Z,))
        fail_windowed = (parity ^ frame.x) != noise.truth()
        fail_whole = (parity ^ whole_frame.x) != noise.truth()
        windowed += fail_windowed
        whole += fail_whole
        only_windowed += fail_windowed and not fail_whole
        only_whole += fail_whole and not fail_windowed
        if (shot + 1) % PROGRESS_SHOTS == 0:
            print(f"  d={distance}: {shot + 1}/{shots} shots, failures windowed {windowed} "
                  f"whole {whole}, {time.time() - began:.0f} s", flush=True)
    return windowed, whole, only_windowed, only_whole, time.time() - began


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare the logical failure rates of the "
                                     "windowed and the whole-history decoder.")
    parser.add_argument("--p", type=float, default=0.005)
    parser.add_argument("--rounds-per-d", type=int, default=4)
    parser.add_argument("--shots-d5", type=int, default=60000)
    parser.add_argument("--shots-d7", type=int, default=120000)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args(argv)

    print(f"ler: memory experiments ALLOC Z, {arguments.rounds_per_d} d rounds, MEASURE Z, "
          f"p = q = {arguments.p}, Z graph decoded", flush=True)
    failed = []
    for distance, shots in ((5, arguments.shots_d5), (7, arguments.shots_d7)):
        windowed, whole, only_windowed, only_whole, seconds = run_distance(
            distance, shots, arguments.p, arguments.rounds_per_d, arguments.seed + distance)
        low_w, high_w = wilson(windowed, shots)
        low_h, high_h = wilson(whole, shots)
        print(f"d={distance}: {shots} shots in {seconds:.0f} s")
        print(f"  windowed      {windowed:6d} failures, rate {windowed / shots:.3e} "
              f"[{low_w:.3e}, {high_w:.3e}]")
        print(f"  whole history {whole:6d} failures, rate {whole / shots:.3e} "
              f"[{low_h:.3e}, {high_h:.3e}]")
        print(f"  failed by one decoder only: windowed {only_windowed}, whole {only_whole}")
        if windowed == 0 or whole == 0:
            print(f"  FAIL: no failures to compare at d={distance}; raise the shot count")
            failed.append(distance)
            continue
        ratio = whole / windowed
        low_r, high_r = ratio_interval(whole, windowed, shots)
        inside = 1 / RATIO_LIMIT <= ratio <= RATIO_LIMIT
        print(f"  ratio whole / windowed {ratio:.3f} [{low_r:.3f}, {high_r:.3f}], limit "
              f"{1 / RATIO_LIMIT:.3f} .. {RATIO_LIMIT:.3f}: {'pass' if inside else 'FAIL'}")
        if not inside:
            failed.append(distance)
    if failed:
        print(f"ler: FAIL at d = {', '.join(str(d) for d in failed)}")
        return 1
    print("ler: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
