#!/usr/bin/env python3
# Decode core vector writer

import argparse
import sys
import time

import numpy as np

from builder import WORD_HEADER, WORD_SEAM, build, pack_rows
from decoder import Window, decode_window, plan_windows
from lattice import EDGE_TD, GRAPH_X, GRAPH_Z, NUM_GRAPHS, Lattice, split_address
from noise import sample
from surgery import (GRID_COLS, MergeSpec, PatchSpec, Planted, SeamGeometry, SurgeryRun,
                     decode_tile_window)

TILE = 0
FIRST_ROUND = 0
PROGRESS_WINDOWS = 200
RING_SLOTS = 64
SUMMARY_LSB = 16
PLANT_PROBABILITY = 0.75
SIDE_NAMES = ("west", "east", "north", "south")

# Tile pairs of the 2 x 4 grid, owner first
ZZ_PAIRS = ((0, 1), (1, 2), (2, 3), (4, 5), (5, 6), (6, 7))
XX_PAIRS = ((0, 4), (1, 5), (2, 6), (3, 7))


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
    length.add_argument("--merge-runs", type=int,
                        help="number of runs of merged tiles, every window of both tiles")
    parser.add_argument("--merge-kind", choices=("ZZ", "XX"), default="ZZ")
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


# Tile windows of merged tiles

# Merge placements as (rounds from allocation to S, merge length), by multiples of d:
# a commit region ends at S - 1, holds S and not E, or holds the whole merge
MERGE_PLACEMENTS = (
    ("ends_before_s", lambda d: (d, 2 * d - 1)),
    ("whole_merge", lambda d: (d + 2, d)),
    ("holds_s", lambda d: (d + 1, 2 * d + 1)),
    ("ends_before_s", lambda d: (2 * d, 2 * d + 2)),
    ("whole_merge", lambda d: (d + 1, d + 1)),
    ("holds_s", lambda d: (2, 2 * d + 3)),
)


def merged_words(rows):
    """Detector rows of a merged patch in the 16-word layout, seam word included."""
    words = pack_rows(rows.lattice, rows.rows.det, rows.rows.erasure, rows.tags)
    seam = rows.seam_word.astype(np.uint32)
    words[:, WORD_SEAM] = seam
    words[:, WORD_HEADER] |= (seam != 0).astype(np.uint32) << np.uint32(SUMMARY_LSB + WORD_SEAM)
    return words


def region_kinds(record, merge):
    """Kinds of the commit region of a tile window against one merge."""
    first = record.first_round
    last = record.last_round
    kinds = []
    if last == merge.start - 1:
        kinds.append("ends_before_s")
    if first <= merge.start <= last < merge.end:
        kinds.append("holds_s")
    if first <= merge.start and last >= merge.end:
        kinds.append("whole_merge")
    if first > merge.start and last < merge.end:
        kinds.append("inside")
    if last == merge.end:
        kinds.append("ends_at_e")
    if first == merge.end + 1:
        kinds.append("after_e")
    return kinds


def owner_seam_words(run, tile, start, layers):
    """Seam owner's word 15 of each split round E in a partner tile's window, as (layer, owner,
    word)."""
    found = []
    for merge in run.merges:
        if merge.partner != tile or not start <= merge.end < start + layers:
            continue
        for (owner, alloc), rows in run.rows.items():
            offset = merge.end - rows.first_round
            if owner == merge.owner and 0 <= offset < len(rows):
                word = int(merged_words(rows)[offset, WORD_SEAM])
                found.append((merge.end - start, owner, word))
    return found


def write_merge_window(out, sequence, distance, record, slots, words, carry_in, carry_out,
                       owner_seam):
    """One tile window of a merged patch, with the extended commit record and crossings.

    Beyond the lines of a static window it has "owner_seam layer owner word" for each split round
    of a merge in which the tile is the partner, with the seam owner's word 15 of that round,
    "expect_merge segment_valid segment_layer
    late_z late_x facing offset_z offset_x high_z high_x high_late_z high_late_x" and one
    "expect_xor merge_slot round_slot defects" for each merged round whose crossings XOR to
    nonzero, lowest round first, with the 26-bit defects of a seam store word.
    """
    start = record.first_round
    out.write(f"window {sequence:x} {record.tile:x} {start:x} {record.layers:x} "
              f"{record.commit_layers:x} {distance:x} {int(record.final):x}\n")
    for layer in range(record.layers):
        text = " ".join(f"{int(word):08x}" for word in words[layer])
        out.write(f"row {layer:x} {text}\n")
    for layer, owner, word in owner_seam:
        out.write(f"owner_seam {layer:x} {owner:x} {word:08x}\n")
    for g in range(NUM_GRAPHS):
        out.write(f"carry_in {g:x} {carry_hex(carry_in[g])}\n")
    out.write(f"expect_commit {record.cut[0]:x} {record.cut[1]:x}\n")
    out.write(f"expect_merge {record.segment_valid:x} {record.segment_layer:x} "
              f"{record.cut_late[0]:x} {record.cut_late[1]:x} {record.facing:x} "
              f"{record.offset[0]:x} {record.offset[1]:x} {record.cut_high[0]:x} "
              f"{record.cut_high[1]:x} {record.cut_high_late[0]:x} {record.cut_high_late[1]:x}\n")

    # XOR the crossings of each merged round, lowest round first
    crossings = {}
    for (owner, merge_start), round_number, bit in record.crossings:
        key = (round_number, slots[(owner, merge_start)])
        crossings[key] = crossings.get(key, 0) ^ (1 << bit)
    for (round_number, slot), defects in sorted(crossings.items()):
        if defects:
            out.write(f"expect_xor {slot:x} {round_number % RING_SLOTS:02x} {defects:07x}\n")
    for g in range(NUM_GRAPHS):
        out.write(f"expect_carry {g:x} {carry_hex(carry_out[g])}\n")
    for g, address, index in record.corrections:
        out.write(f"expect_corr {g:x} {address:03x} {index:x}\n")
    out.write("end\n")
    return sum(1 for defects in crossings.values() if defects)


def merge_run_specs(arguments, index, rng):
    """Patches, merges and planted errors of merge run index of a vector file."""
    d = arguments.distance
    vertical = arguments.merge_kind == "XX"
    pairs = XX_PAIRS if vertical else ZZ_PAIRS
    placement, rule = MERGE_PLACEMENTS[index % len(MERGE_PLACEMENTS)]
    offset, length = rule(d)

    # Run 1 of a file merges disjoint pairs at once: four at d = 3, which take every merge
    # slot, and two at larger distances
    if index == 1:
        chosen = list(XX_PAIRS) if vertical else [pairs[0], pairs[2], pairs[3], pairs[5]]
        if d > 3:
            chosen = chosen[1:3]
    else:
        chosen = [pairs[int(rng.integers(len(pairs)))]]
    alloc = int(rng.integers(0, 80))
    patches = []
    merges = []
    planted = []
    dropped = []
    for number, (owner, partner) in enumerate(chosen):
        if (partner - owner == GRID_COLS) != vertical:
            raise ValueError(f"tiles {owner} and {partner} are not a "
                             f"{arguments.merge_kind} pair")
        start = alloc + offset + number
        merge = MergeSpec(owner, partner, start, length)
        merges.append(merge)
        measure = merge.end + 2 * d + 1 + int(rng.integers(0, d))
        for side, tile in enumerate((owner, partner)):
            alloc_basis = "ZX"[(index + side) % 2]
            measure_basis = "ZX"[int(rng.integers(2))]
            patches.append(PatchSpec(tile, alloc, d, alloc_basis, measure, measure_basis,
                                     arguments.p, int(rng.integers(1 << 30))))

        # Plant errors on the facing nodes and facing qubits around S and E
        geometry = SeamGeometry(merge, d)
        for tile in (owner, partner):
            row = geometry.facing_row(tile)
            for round_number in (merge.start - 1, merge.end):
                if rng.random() < PLANT_PROBABILITY:
                    where = (geometry.other, row, int(rng.integers(geometry.hcols)))
                    planted.append(Planted(tile, round_number, "M", where))
            for round_number in (merge.start - 1, merge.start, merge.end):
                if rng.random() < PLANT_PROBABILITY:
                    qubit = geometry.edge_qubit(tile, int(rng.integers(d)))
                    planted.append(Planted(tile, round_number, "XZ"[int(rng.integers(2))], qubit))

        # Lose round E of one tile in runs 0, 3, ... and round S in runs 2, 5, ...
        if index % 3 == 0:
            dropped.append(((owner, partner)[int(rng.integers(2))], merge.end))
        if index % 3 == 2:
            dropped.append(((owner, partner)[int(rng.integers(2))], merge.start))
    return placement, patches, merges, planted, dropped


def merge_main(arguments, began):
    """Write every tile window of the merged patches of several runs."""
    rng = np.random.default_rng(arguments.seed)
    counts = {}
    totals = {"windows": 0, "merge_windows": 0, "crossing_words": 0, "corrections": 0,
              "planted": 0, "dropped": 0}

    def count(name):
        counts[name] = counts.get(name, 0) + 1

    sequence = 0
    with open(arguments.out, "w") as out:
        for index in range(arguments.merge_runs):
            placement, patches, merges, planted, dropped = merge_run_specs(arguments, index, rng)
            run = SurgeryRun(patches, merges, int(rng.integers(1 << 30)), planted, dropped)
            slots = {merge.key: merge.slot for merge in run.merges}
            totals["planted"] += len(planted)
            totals["dropped"] += len(dropped)

            # Decode each patch's windows in order, as the model does, and write them
            for key in sorted(run.rows):
                rows = run.rows[key]
                tile = key[0]
                words = merged_words(rows)
                lattice = rows.lattice
                carry = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
                for number, (start, layers, commit, final) in enumerate(run.windows[key]):
                    record, carry_out = decode_tile_window(rows, tile, start, layers, commit,
                                                           final, carry)
                    model = run.commits[key][number]
                    if record.fields() != model.fields() or record.crossings != model.crossings:
                        raise RuntimeError(f"tile {tile} window at {start}: the commit record "
                                           f"differs from the model run's")
                    offset = start - rows.first_round
                    crossing_words = write_merge_window(
                        out, sequence, lattice.distance, record, slots,
                        words[offset:offset + layers], carry, carry_out,
                        owner_seam_words(run, tile, start, layers))
                    carry = carry_out
                    sequence += 1
                    totals["windows"] += 1
                    totals["crossing_words"] += crossing_words
                    totals["corrections"] += len(record.corrections)
                    merged = [geometry.merge for geometry in rows.merges
                              if start <= geometry.merge.end + 1
                              and geometry.merge.start - 1 <= start + layers - 1]
                    if merged:
                        totals["merge_windows"] += 1
                        side = SIDE_NAMES[SeamGeometry(merged[0], lattice.distance).side(tile)]
                        count(f"side_{side}")
                        count(f"alloc_{rows.history.patch.alloc_basis}")
                    for merge in merged:
                        for kind in region_kinds(record, merge):
                            count(kind)
                        for round_number, name in ((merge.start, "erased_s"),
                                                   (merge.end, "erased_e")):
                            if start <= round_number < start + layers and rows.erased(round_number):
                                count(name)
                    if record.segment_valid:
                        count("segment")
                    if record.facing:
                        count("facing")
                    if any(record.cut_late) or any(record.cut_high_late):
                        count("late_cut")
                    if record.crossings:
                        count("crossings")
                    for merge in merged:
                        rounds = {round_number for key, round_number, bit in record.crossings
                                  if key == merge.key}
                        if merge.start in rounds:
                            count("crossing_at_s")
                        if any(merge.start < r < merge.end for r in rounds):
                            count("crossing_inside")
                        if merge.end in rounds:
                            count("crossing_at_e")
                        late = [address for g, address, index in record.corrections
                                if index == EDGE_TD
                                and split_address(address)[0] == record.commit_layers]
                        if late and not record.final and record.last_round == merge.end:
                            count("late_seam")
                    if any(record.offset):
                        count("offset")
                    if any(carry_out[GRAPH_Z].flat) or any(carry_out[GRAPH_X].flat):
                        count("carry")
            sides = ",".join(f"{m.owner}-{m.partner} slot {m.slot} S {m.start} E {m.end}"
                             for m in run.merges)
            print(f"gen_decoder_vectors: run {index + 1}/{arguments.merge_runs} {placement} "
                  f"{sides}, {len(planted)} planted, {len(dropped)} lost rounds, "
                  f"{sequence} windows {time.time() - began:.1f} s", flush=True)

    kinds = " ".join(f"{name}={counts[name]}" for name in sorted(counts))
    print(f"gen_decoder_vectors: wrote {totals['windows']} windows "
          f"({totals['merge_windows']} meet a merge), {totals['crossing_words']} crossing words, "
          f"{totals['corrections']} corrections, {totals['planted']} planted errors, "
          f"{totals['dropped']} lost rounds to {arguments.out} in {time.time() - began:.2f} s")
    print(f"gen_decoder_vectors: windows by kind: {kinds}")
    return 0


def main(argv=None):
    arguments = parse_arguments(argv)
    began = time.time()
    if arguments.merge_runs is not None:
        return merge_main(arguments, began)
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
