#!/usr/bin/env python3
# Decode core vector writer

import argparse
import sys
import time

import numpy as np

from builder import build
from decoder import Window, decode_window, plan_windows
from lattice import NUM_GRAPHS, Lattice
from noise import sample

TILE = 0
FIRST_ROUND = 0
PROGRESS_WINDOWS = 200


def carry_hex(carry):
    """Carry row of one graph as 28 hex digits, bit 8 row + h."""
    value = 0
    rows, hcols = carry.shape
    for row in range(rows):
        for hcol in range(hcols):
            if carry[row, hcol]:
                value |= 1 << (8 * row + hcol)
    return f"{value:028x}"


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description="Write decode core test vectors of one tile.")
    parser.add_argument("--distance", type=int, required=True)
    parser.add_argument("--p", type=float, required=True, help="data error probability")
    parser.add_argument("--q", type=float, default=None, help="measurement error probability")
    parser.add_argument("--erasure", type=float, default=0.0, help="erasure probability")
    parser.add_argument("--erased-rounds", type=float, default=0.0,
                        help="probability that a tile-round is lost")
    length = parser.add_mutually_exclusive_group(required=True)
    length.add_argument("--rounds", type=int, help="syndrome rounds after allocation")
    length.add_argument("--windows", type=int, help="number of windows")
    parser.add_argument("--alloc-basis", choices=("Z", "X"), default="Z")
    parser.add_argument("--readout", action="store_true",
                        help="end with a readout in the allocation basis")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    return parser.parse_args(argv)


def syndrome_rounds(arguments):
    d = arguments.distance
    if arguments.rounds is not None:
        return arguments.rounds
    if arguments.windows < 1:
        raise ValueError("--windows must be at least 1")

    # Make the last window final with 2d layers, or leave room for N full windows
    if arguments.readout:
        return (arguments.windows + 1) * d - 1
    return (arguments.windows + 1) * d


def write_window(out, sequence, window, rows, start, result, carry_in):
    out.write(f"window {sequence:x} {TILE:x} {window.first_round:x} {window.num_layers:x} "
              f"{window.commit_layers:x} {rows.lattice.distance:x} {int(window.final):x}\n")
    words = rows.words
    for layer in range(window.num_layers):
        text = " ".join(f"{int(word):08x}" for word in words[start + layer])
        out.write(f"row {layer:x} {text}\n")
    for g in range(NUM_GRAPHS):
        out.write(f"carry_in {g:x} {carry_hex(carry_in[g])}\n")
    out.write(f"expect_commit {result.cut[0]:x} {result.cut[1]:x}\n")
    for g in range(NUM_GRAPHS):
        out.write(f"expect_carry {g:x} {carry_hex(result.carry[g])}\n")
    for g, address, index in result.corrections:
        out.write(f"expect_corr {g:x} {address:03x} {index:x}\n")
    out.write("end\n")


def main(argv=None):
    arguments = parse_arguments(argv)
    began = time.time()
    lattice = Lattice(arguments.distance)
    rounds = syndrome_rounds(arguments)
    rng = np.random.default_rng(arguments.seed)

    # Simulate the tile and build its rows
    noise = sample(lattice, rng, arguments.p, rounds, q=arguments.q, erasure=arguments.erasure,
                   erased_rounds=arguments.erased_rounds, alloc_basis=arguments.alloc_basis,
                   readout=arguments.readout, first_round=FIRST_ROUND)
    rows = build(noise)
    print(f"gen_decoder_vectors: d={lattice.distance} p={arguments.p} rounds={rounds} "
          f"readout={'yes' if arguments.readout else 'no'} built {len(rows)} rows "
          f"in {time.time() - began:.2f} s", flush=True)

    # Decode the windows in order and write each one
    plan = list(plan_windows(FIRST_ROUND, lattice.distance, noise.last_round,
                             noise.readout_round))
    if arguments.windows is not None:
        plan = plan[:arguments.windows]
    if not plan:
        print("gen_decoder_vectors: no window fits in the simulated rounds", file=sys.stderr)
        return 1
    carry = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
    corrections = 0
    frame = [0, 0]
    with open(arguments.out, "w") as out:
        for sequence, (start, layers, commit, final) in enumerate(plan):
            offset = start - FIRST_ROUND
            window = Window.from_rows(rows, offset, layers, commit, final, carry)
            result = decode_window(window)
            write_window(out, sequence, window, rows, offset, result, carry)
            carry = result.carry
            corrections += len(result.corrections)
            frame[0] ^= result.cut[0]
            frame[1] ^= result.cut[1]
            if (sequence + 1) % PROGRESS_WINDOWS == 0:
                print(f"gen_decoder_vectors: {sequence + 1}/{len(plan)} windows "
                      f"{time.time() - began:.1f} s", flush=True)

    summary = (f"gen_decoder_vectors: wrote {len(plan)} windows, {corrections} corrections, "
               f"frame X={frame[0]} Z={frame[1]}")
    if arguments.readout:
        outcome = noise.readout_parity() ^ frame[0 if arguments.alloc_basis == "Z" else 1]
        summary += f", outcome {outcome} (truth {noise.truth()})"
    print(f"{summary} to {arguments.out} in {time.time() - began:.2f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
