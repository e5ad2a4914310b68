#!/usr/bin/env python3
# Top-level model tests

import os
import subprocess
import sys
import tempfile
import unittest

# Keep BLAS to one thread: the small products of the model only lose time to thread
# start-up, which grows to minutes on a loaded machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

from builder import build, raw_payload_words, unpack_readout, unpack_syndrome
from circuit import CircuitCheck, framed_outcome
from decoder import decode_tile
from lattice import GRAPH_X, GRAPH_Z, NUM_GRAPHS, Lattice
from gen_top_vectors import later_split_lost_scenario, merge_no_split_scenario
from noise import NoiseSample, sample
from deadlines import deadline_rounds
from top_model import (ERR_BAD_BASIS, ERR_BAD_DISTANCE, ERR_BAD_FIELD, ERR_BAD_OPCODE,
                       ERR_NONE, ERR_NOT_ADJACENT, ERR_NOT_ALLOCATED, ERR_NOT_MERGED,
                       ERR_PAST_ROUND, ERR_QUEUE_FULL, ERR_TILE_BUSY, ERR_UNSUPPORTED,
                       FAULT_ALLOC_ERASED, FAULT_READOUT_ERASED, FAULT_SEAM_ABORT,
                       FAULT_WINDOW_ABORT, OP_ALLOC, OP_FENCE, OP_FRAME, OP_MEASURE, OP_MERGE,
                       OP_SPLIT,
                       PKT_READOUT, PKT_SYNDROME, ROUND_HORIZON, ROUND_MASK, Command,
                       CommandChecker, FrameState, Patch, PatchResult, TopModel,
                       decode_result, error_word, fence_word, make_packet, packet_beats,
                       packet_crc, parse_packet, readout_payload, round_after,
                       syndrome_payload)

HERE = os.path.dirname(os.path.abspath(__file__))
Z = 0
X = 1


class PacketTest(unittest.TestCase):

    def test_crc_example(self):
        # SYNDROME of tile 2, round 0x0123, Z-graph node (1, 0) only, from section CRC-32
        lattice = Lattice(13)
        raw_z = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
        raw_x = np.zeros_like(raw_z)
        raw_z[1, 0] = 1
        payload = syndrome_payload(raw_z, raw_x, np.zeros((13, 13), dtype=bool))
        packet = make_packet(2, 0x0123, PKT_SYNDROME, payload)
        self.assertEqual(packet_crc(packet), 0xD1422785)
        beats = [f"{beat:032x}" for beat in packet_beats(packet)]
        self.assertEqual(beats, ["00000000000000400000000001230012",
                                 "00000000000000000000000000000000",
                                 "00000000000000000000000000000000",
                                 "d1422785000000000000000000000000"])

    def test_crc_covers_header_and_payload(self):
        packet = make_packet(5, 0x12345, PKT_READOUT, 1 << 300)
        fields = parse_packet(packet)
        self.assertTrue(fields["crc_ok"])
        self.assertEqual((fields["tile"], fields["kind"], fields["round"], fields["replay"]),
                         (5, PKT_READOUT, 0x2345, 0))
        self.assertEqual(fields["payload"], 1 << 300)
        for bit in (0, 63, 64, 479):
            self.assertFalse(parse_packet(packet ^ (1 << bit))["crc_ok"], bit)

    def test_field_positions(self):
        lattice = Lattice(13)
        raw_z = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
        raw_x = np.zeros_like(raw_z)
        erasure = np.zeros((13, 13), dtype=bool)
        raw_x[13, 5] = 1
        erasure[12, 12] = True
        payload = syndrome_payload(raw_z, raw_x, erasure)
        self.assertEqual(payload, (1 << (84 + 6 * 13 + 5)) | (1 << (168 + 13 * 12 + 12)))
        readout = np.zeros((13, 13), dtype=np.uint8)
        readout[0, 1] = 1
        flags = np.zeros((13, 13), dtype=bool)
        flags[1, 0] = True
        self.assertEqual(readout_payload(readout, flags), (1 << 1) | (1 << (169 + 13)))

    def test_round_trip_through_builder(self):
        # Packets of a noisy tile, unpacked as the builder reads its raw rows, give equal rows
        for distance, alloc, measure in ((3, "Z", "Z"), (7, "X", "X"), (13, "Z", "X")):
            lattice = Lattice(distance)
            noise = sample(lattice, np.random.default_rng(distance), 0.05, 9, erasure=0.05,
                           alloc_basis=alloc, measure_basis=measure, first_round=70000)
            copy = NoiseSample(lattice, noise.first_round, alloc, noise.rounds,
                               noise.readout_round, measure)
            copy.raw = [np.zeros_like(noise.raw[g]) for g in range(NUM_GRAPHS)]
            copy.erasure = np.zeros_like(noise.erasure)
            copy.erased = noise.erased.copy()
            for index in range(noise.total_rounds):
                round_number = noise.first_round + index
                kind = PKT_READOUT if index == noise.rounds else PKT_SYNDROME
                if kind == PKT_SYNDROME:
                    payload = syndrome_payload(noise.raw[GRAPH_Z][index],
                                               noise.raw[GRAPH_X][index], noise.erasure[index])
                    self.assertEqual(payload >> 364, 0)
                else:
                    payload = readout_payload(noise.readout, noise.erasure[index])
                    self.assertEqual(payload >> 338, 0)
                fields = parse_packet(make_packet(3, round_number, kind, payload))
                self.assertTrue(fields["crc_ok"])
                self.assertEqual(fields["round"], round_number & 0xFFFF)
                words = raw_payload_words(fields["payload"])
                if kind == PKT_SYNDROME:
                    raw, copy.erasure[index] = unpack_syndrome(lattice, words)
                    for g in range(NUM_GRAPHS):
                        copy.raw[g][index] = raw[g]
                else:
                    copy.readout, copy.erasure[index] = unpack_readout(lattice, words)
            expected = build(noise)
            rows = build(copy)
            with self.subTest(distance=distance):
                self.assertTrue(np.array_equal(rows.words, expected.words))
                self.assertTrue(noise.erasure.any())


def checker_with(surgery_en=True, live=(), merges=(), last=None):
    """Checker whose projected state has live tiles {tile: distance} and open merges."""
    checker = CommandChecker(surgery_en)
    for tile, distance in dict(live).items():
        checker.tiles[tile].live = True
        checker.tiles[tile].distance = distance
        checker.tiles[tile].last_round = last
    for tile_a, tile_b, start, length in merges:
        checker.accept(Command(OP_MERGE, tile_a=tile_a, tile_b=tile_b,
                               basis=Z if abs(tile_a - tile_b) == 1 else X, length=length,
                               round=start))
    for state in checker.tiles:
        state.queue = []
    return checker


class CommandCheckTest(unittest.TestCase):
    """Grid 2 x 4: tiles 0-1 and 1-2 are horizontal neighbours, 1-5 vertical ones."""

    NOW = 100

    def verdict(self, checker, opcode, **fields):
        fields.setdefault("round", self.NOW + 20)
        return checker.check(Command(opcode, **fields), self.NOW)

    def test_accepts_valid_commands(self):
        checker = checker_with(live={1: 5, 5: 5, 2: 7})
        self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=0, distance=3), ERR_NONE)
        self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=2, basis=X), ERR_NONE)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=5, tile_b=1, basis=X, length=5),
                         ERR_NONE)
        self.assertEqual(self.verdict(checker, OP_FRAME, tile_a=7, round=0xFFFFFF), ERR_NONE)
        self.assertEqual(self.verdict(checker, OP_FENCE, tile_a=6, tile_b=6, round=3), ERR_NONE)

    def test_bad_opcode(self):
        checker = checker_with()
        for opcode in (0, 7, 8, 15):
            self.assertEqual(self.verdict(checker, opcode, tile_a=1), ERR_BAD_OPCODE)

    def test_unsupported(self):
        checker = checker_with(surgery_en=False, live={0: 3, 1: 3})
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=0, tile_b=1, length=3),
                         ERR_UNSUPPORTED)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=0, tile_b=1, basis=X),
                         ERR_UNSUPPORTED)
        self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=2, distance=3), ERR_NONE)

    def test_bad_field(self):
        checker = checker_with(live={0: 5, 1: 5})
        cases = [
            (OP_ALLOC, dict(tile_a=8, distance=3)),
            (OP_FENCE, dict(tile_a=1, tile_b=12)),
            (OP_MERGE, dict(tile_a=0, tile_b=9, length=5)),
            (OP_FRAME, dict(tile_a=1, reserved=0x80)),
            (OP_ALLOC, dict(tile_a=2, distance=3, length=1)),
            (OP_ALLOC, dict(tile_a=2, distance=3, tile_b=1)),
            (OP_MEASURE, dict(tile_a=1, distance=5)),
            (OP_SPLIT, dict(tile_a=0, tile_b=1, basis=X, length=5)),
            (OP_MERGE, dict(tile_a=0, tile_b=1, length=5, distance=5)),
            (OP_FRAME, dict(tile_a=1, basis=1)),
            (OP_FENCE, dict(tile_a=1, tile_b=2, length=1)),
            (OP_ALLOC, dict(tile_a=2, distance=3, basis=2)),
            (OP_MEASURE, dict(tile_a=1, basis=3)),
            (OP_MERGE, dict(tile_a=1, tile_b=1, length=5)),
            (OP_SPLIT, dict(tile_a=0, tile_b=0, basis=X)),
        ]
        for opcode, fields in cases:
            with self.subTest(opcode=opcode, fields=fields):
                self.assertEqual(self.verdict(checker, opcode, **fields), ERR_BAD_FIELD)

    def test_merge_length(self):
        checker = checker_with(live={1: 7, 2: 7, 5: 5})
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, length=6),
                         ERR_BAD_FIELD)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, length=7), ERR_NONE)

        # A free TILE_A needs 3, whatever TILE_B holds
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=6, tile_b=5, length=2),
                         ERR_BAD_FIELD)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=6, tile_b=5, length=3),
                         ERR_NOT_ALLOCATED)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=5, tile_b=6, length=4),
                         ERR_BAD_FIELD)

    def test_bad_distance(self):
        checker = checker_with(live={0: 3, 1: 5})
        for distance in (0, 1, 2, 4, 12, 14, 15):
            self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=2, distance=distance),
                             ERR_BAD_DISTANCE, distance)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=0, tile_b=1, length=9),
                         ERR_BAD_DISTANCE)

    def test_not_adjacent(self):
        checker = checker_with()
        for tile_a, tile_b in ((0, 2), (0, 5), (3, 4), (2, 7)):
            self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=tile_a, tile_b=tile_b,
                                          basis=X), ERR_NOT_ADJACENT)
            self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=tile_a, tile_b=tile_b,
                                          length=3), ERR_NOT_ADJACENT)

    def test_bad_basis(self):
        checker = checker_with()
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=5, basis=Z, length=3),
                         ERR_BAD_BASIS)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, basis=X, length=3),
                         ERR_BAD_BASIS)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=1, tile_b=2, basis=Z),
                         ERR_BAD_BASIS)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=5, tile_b=1, basis=X),
                         ERR_BAD_BASIS)

        # The correct bases pass on to the tile state check
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=5, basis=X, length=3),
                         ERR_NOT_ALLOCATED)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=5, tile_b=1, basis=Z),
                         ERR_NOT_ALLOCATED)

    def test_not_allocated(self):
        checker = checker_with(live={1: 3})
        self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0), ERR_NOT_ALLOCATED)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, length=3),
                         ERR_NOT_ALLOCATED)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=0, tile_b=1, basis=X),
                         ERR_NOT_ALLOCATED)

    def test_tile_busy(self):
        checker = checker_with(live={0: 3, 1: 3, 2: 3, 5: 3}, merges=[(0, 1, 110, 10)])
        self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=2, distance=3), ERR_TILE_BUSY)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=2, tile_b=1, length=3),
                         ERR_TILE_BUSY)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=5, basis=X, length=3),
                         ERR_TILE_BUSY)
        self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0), ERR_TILE_BUSY)

    def test_merge_ends_without_split(self):
        """A MERGE or MEASURE after E closes a merge whose SPLIT never came, on both tiles."""
        checker = checker_with(live={0: 3, 1: 3, 2: 3, 4: 3}, merges=[(0, 1, 110, 5)])
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, length=3,
                                      round=115), ERR_TILE_BUSY)
        self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0, round=115), ERR_TILE_BUSY)
        self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0, round=116), ERR_NONE)
        merge = Command(OP_MERGE, tile_a=2, tile_b=1, basis=Z, length=3, round=116)
        self.assertEqual(checker.check(merge, self.NOW), ERR_NONE)
        checker.accept(merge)
        self.assertIsNone(checker.tiles[0].merge)
        self.assertEqual(checker.tiles[0].closed, (1, 115))
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=0, tile_b=1, basis=X,
                                      round=115), ERR_NOT_MERGED)
        self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0, round=115),
                         ERR_PAST_ROUND)
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=4, tile_b=0, basis=X, length=3,
                                      round=116), ERR_NONE)

        # A rejected command closes nothing
        checker = checker_with(live={0: 3, 1: 3, 2: 3}, merges=[(0, 1, 110, 5)])
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, length=2,
                                      round=116), ERR_BAD_FIELD)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=1, tile_b=0, basis=X,
                                      round=115), ERR_NONE)

    def test_same_pair_at_e_plus_one(self):
        for split in (True, False):
            with self.subTest(split=split):
                checker = checker_with(live={0: 3, 1: 3}, merges=[(0, 1, 110, 5)])
                if split:
                    checker.accept(Command(OP_SPLIT, tile_a=1, tile_b=0, basis=X, round=115))
                for tile_a, tile_b in ((0, 1), (1, 0)):
                    self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=tile_a,
                                                  tile_b=tile_b, length=3, round=116),
                                     ERR_TILE_BUSY)
                    self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=tile_a,
                                                  tile_b=tile_b, length=3, round=117),
                                     ERR_NONE)

    def test_not_merged(self):
        checker = checker_with(live={0: 3, 1: 3, 2: 3, 3: 3, 6: 3},
                               merges=[(0, 1, 110, 3), (2, 6, 110, 4)])
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=1, tile_b=2, basis=X),
                         ERR_NOT_MERGED)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=2, tile_b=3, basis=X),
                         ERR_NOT_MERGED)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=0, tile_b=1, basis=X,
                                      round=114), ERR_NOT_MERGED)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=1, tile_b=0, basis=X,
                                      round=113), ERR_NONE)
        self.assertEqual(self.verdict(checker, OP_SPLIT, tile_a=6, tile_b=2, basis=Z,
                                      round=114), ERR_NONE)

    def test_past_round(self):
        checker = checker_with(live={0: 3})
        for round_number in (self.NOW - 1, self.NOW, self.NOW + 4,
                             self.NOW + ROUND_HORIZON, self.NOW + ROUND_HORIZON + 1):
            self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0, round=round_number),
                             ERR_PAST_ROUND, round_number)
        for round_number in (self.NOW + 5, self.NOW + ROUND_HORIZON - 1):
            self.assertEqual(self.verdict(checker, OP_MEASURE, tile_a=0, round=round_number),
                             ERR_NONE, round_number)

        # The lead compares modulo 2^24
        command = Command(OP_ALLOC, tile_a=1, distance=3, round=3)
        self.assertEqual(checker.check(command, ROUND_MASK - 1), ERR_NONE)
        self.assertEqual(checker.check(Command(OP_ALLOC, tile_a=1, distance=3, round=2),
                                       ROUND_MASK - 1), ERR_PAST_ROUND)

    def test_last_command_round(self):
        checker = checker_with()
        checker.accept(Command(OP_ALLOC, tile_a=2, distance=3, round=130))
        checker.accept(Command(OP_MEASURE, tile_a=2, round=160))
        for round_number in (120, 160):
            self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=2, distance=3,
                                          round=round_number), ERR_PAST_ROUND)
        self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=2, distance=3, round=161),
                         ERR_NONE)

        command = Command(OP_ALLOC, tile_a=2, distance=3, round=170)
        self.assertEqual(checker.check(command, 159), ERR_NONE)

        # A last round more than 2^23 behind looks like a future one; only the flag set by
        # advance tells that it has been reached
        current = (160 + (1 << 23) + 5) & ROUND_MASK
        command = Command(OP_ALLOC, tile_a=2, distance=3, round=current + 10)
        self.assertFalse(round_after(command.round, 160))
        self.assertEqual(checker.check(command, current), ERR_PAST_ROUND)
        checker.advance(160)
        self.assertEqual(checker.check(command, current), ERR_NONE)
        checker.accept(command)
        self.assertFalse(checker.tiles[2].last_reached)

    def test_last_round_of_both_merge_tiles(self):
        checker = checker_with(live={0: 3, 1: 3})
        checker.accept(Command(OP_MEASURE, tile_a=1, round=140))
        checker.tiles[1].live = True
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=0, tile_b=1, length=3,
                                      round=130), ERR_PAST_ROUND)

    def test_queue_full(self):
        checker = checker_with()
        rounds = (200, 210, 220, 230)
        for index, round_number in enumerate(rounds):
            opcode = OP_ALLOC if index % 2 == 0 else OP_MEASURE
            command = Command(opcode, tile_a=3, distance=3 if opcode == OP_ALLOC else 0,
                              round=round_number)
            self.assertEqual(checker.check(command, self.NOW), ERR_NONE)
            checker.accept(command)
        self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=3, distance=3, round=240),
                         ERR_QUEUE_FULL)
        self.assertEqual(self.verdict(checker, OP_FRAME, tile_a=3), ERR_NONE)
        self.assertEqual(self.verdict(checker, OP_FENCE, tile_a=3, tile_b=3), ERR_NONE)

        # The builder starting round 200 frees one place
        def started(tile, round_number):
            return round_number <= 200
        self.assertEqual(checker.check(Command(OP_ALLOC, tile_a=3, distance=3, round=240),
                                       self.NOW, started), ERR_NONE)
        self.assertEqual(checker.pending(3, started), 3)
        self.assertEqual(checker.pending(3), 4)

    def test_queue_full_on_second_merge_tile(self):
        checker = checker_with(live={1: 3})
        for round_number in (150, 160, 170, 180):
            opcode = OP_ALLOC if round_number % 20 == 10 else OP_MEASURE
            checker.accept(Command(opcode, tile_a=2, distance=3, round=round_number))
        checker.tiles[2].live = True
        self.assertEqual(self.verdict(checker, OP_MERGE, tile_a=1, tile_b=2, length=3,
                                      round=190), ERR_QUEUE_FULL)

    def test_precedence(self):
        live = checker_with(live={0: 3, 1: 5, 2: 5, 4: 5}, merges=[(1, 2, 300, 5)])
        b = checker_with(surgery_en=False, live={0: 3})
        cases = [
            ("opcode over field", live, 0, dict(tile_a=9, reserved=1), ERR_BAD_OPCODE),
            ("unsupported over field", b, OP_MERGE, dict(tile_a=9, tile_b=9, reserved=1),
             ERR_UNSUPPORTED),
            ("field over distance", live, OP_ALLOC, dict(tile_a=9, distance=4),
             ERR_BAD_FIELD),
            ("distance over length", live, OP_MERGE, dict(tile_a=0, tile_b=1, length=1),
             ERR_BAD_DISTANCE),
            ("length over adjacency", live, OP_MERGE, dict(tile_a=6, tile_b=0, length=2),
             ERR_BAD_FIELD),
            ("adjacency over basis", live, OP_MERGE, dict(tile_a=0, tile_b=5, basis=X,
                                                          length=3), ERR_NOT_ADJACENT),
            ("basis over allocation", live, OP_SPLIT, dict(tile_a=6, tile_b=7, basis=Z),
             ERR_BAD_BASIS),
            ("allocation over busy", live, OP_MERGE, dict(tile_a=2, tile_b=3, length=5),
             ERR_NOT_ALLOCATED),
            ("busy over past round", live, OP_ALLOC, dict(tile_a=0, distance=3, round=5),
             ERR_TILE_BUSY),
            ("busy over past round in a MEASURE", live, OP_MEASURE, dict(tile_a=2, round=5),
             ERR_TILE_BUSY),
            ("not merged over past round", live, OP_SPLIT, dict(tile_a=1, tile_b=2, basis=X,
                                                                round=5), ERR_NOT_MERGED),
            ("allocation over past round", live, OP_MEASURE, dict(tile_a=6, round=5),
             ERR_NOT_ALLOCATED),
        ]
        for name, checker, opcode, fields, code in cases:
            with self.subTest(name):
                self.assertEqual(self.verdict(checker, opcode, **fields), code)

        # A full queue loses to a past round
        checker = checker_with()
        for round_number in (200, 210, 220, 230):
            opcode = OP_ALLOC if round_number % 20 == 0 else OP_MEASURE
            checker.accept(Command(opcode, tile_a=4, distance=3, round=round_number))
        self.assertEqual(self.verdict(checker, OP_ALLOC, tile_a=4, distance=3, round=self.NOW),
                         ERR_PAST_ROUND)

    def test_error_and_fence_words(self):
        command = Command(OP_FENCE, id=0xA5, tile_a=9, tile_b=12, round=0x123456)
        word = error_word(command, ERR_BAD_FIELD)
        self.assertEqual(word, 0x4A59C20000123456)
        fields = decode_result(fence_word(Command(OP_FENCE, id=3, tile_a=2, tile_b=6,
                                                  round=77)))
        self.assertEqual(fields, {"kind": 3, "id": 3, "tile_a": 2, "tile_b": 6, "info": 0,
                                  "round": 77})
        self.assertEqual(Command.from_word(command.word), command)


class PatchTest(unittest.TestCase):

    def test_noiseless_patch(self):
        # No errors: no defects, no corrections, outcome = raw parity of the prepared state
        for distance, basis in ((3, "Z"), (5, "X"), (9, "Z")):
            result = PatchResult(Patch(1, 40, distance, basis, 40 + 4 * distance + 1, basis,
                                       0.0, distance))
            with self.subTest(distance=distance, basis=basis):
                self.assertTrue(all(c.corrections == 0 and c.cut_z == 0 and c.cut_x == 0
                                    for c in result.commits))
                self.assertEqual(result.raw_parity, 0)
                self.assertEqual(result.value, 0)
                for g in range(NUM_GRAPHS):
                    self.assertFalse(result.rows.det[g].any())

    def test_noiseless_readout_in_other_basis(self):
        # The logical of the other basis is random; without errors it is read out raw
        values = set()
        for seed in range(12):
            result = PatchResult(Patch(2, 5, 5, "Z", 17, "X", 0.0, seed))
            self.assertTrue(all(c.corrections == 0 for c in result.commits))
            self.assertEqual(result.value, result.raw_parity)
            for g in range(NUM_GRAPHS):
                self.assertFalse(result.rows.det[g].any())
            values.add(result.value)
        self.assertEqual(values, {0, 1})

    def test_other_basis_readout_matches_stabilizers(self):
        lattice = Lattice(7)
        for seed in range(5):
            noise = sample(lattice, np.random.default_rng(seed), 0.0, 4, alloc_basis="X",
                           measure_basis="Z")
            flat = noise.readout.reshape(-1).astype(np.int32)
            parity = (lattice.support[GRAPH_Z].astype(np.int32) @ flat) & 1
            self.assertTrue(np.array_equal(parity, noise.raw[GRAPH_Z][-1].reshape(-1)))
            rows = build(noise)
            self.assertEqual(int(rows.tags[-1]) & 0xFF, 0x80 | 0x04)

    def test_matches_tile_decoder(self):
        # The chained windows give the commits and frame of the one-tile decoder
        patch = Patch(3, 1000, 7, "Z", 1090, "Z", 0.01, 8)
        result = PatchResult(patch)
        windows, frame = decode_tile(result.rows, patch.measure_round)
        self.assertEqual([(c.cut_z, c.cut_x, c.corrections) for c in result.commits],
                         [(w.cut[GRAPH_Z], w.cut[GRAPH_X], len(w.corrections)) for w in windows])
        self.assertEqual((result.frames[-1].z, result.frames[-1].x), (frame.z, frame.x))
        self.assertEqual(result.value, result.raw_parity ^ frame.x)
        self.assertEqual(result.value, result.noise.truth())

    def test_frame_states_follow_commits(self):
        patch = Patch(4, 100, 5, "X", 160, "X", 0.02, 21)
        result = PatchResult(patch)
        self.assertEqual(result.frames[0], FrameState(99, 1, 0, 0, 0))
        z = x = 0
        for commit, state in zip(result.commits, result.frames[1:]):
            z ^= commit.cut_x
            x ^= commit.cut_z
            self.assertEqual(state, FrameState(commit.first_round + commit.commit_layers - 1,
                                               1, 0, z, x))
        self.assertEqual(result.frames[-1], FrameState(160, 0, 0, z, x))
        self.assertEqual(result.value, result.raw_parity ^ z)
        self.assertTrue(any(commit.corrections for commit in result.commits))
        self.assertEqual(len(result.packets), 61)
        self.assertEqual(parse_packet(result.packets[-1][1])["kind"], PKT_READOUT)

    def test_every_window_aborted(self):
        patch = Patch(4, 100, 5, "X", 160, "X", 0.02, 21)
        decoded = PatchResult(patch)
        aborted = PatchResult(patch, abort_all=True)
        self.assertEqual(aborted.commits, [])
        self.assertEqual(aborted.windows, decoded.windows)
        self.assertEqual(aborted.packets, decoded.packets)
        self.assertEqual(aborted.frames[0], FrameState(99, 1, 0, 0, 0))
        for (start, _, commit, _), state in zip(aborted.windows, aborted.frames[1:]):
            self.assertEqual(state, FrameState(start + commit - 1, 1, 1, 0, 0))
        self.assertEqual(aborted.frames[-1], FrameState(160, 0, 1, 0, 0))
        self.assertEqual(aborted.untrusted, 1)
        self.assertEqual(aborted.value, aborted.raw_parity)
        self.assertEqual(decoded.untrusted, 0)


class TopModelTest(unittest.TestCase):

    def run_model(self, commands, noise, variant="A", rounds=80):
        return TopModel(variant, rounds, [(s, Command(op, id=i + 1, **f))
                                          for i, (s, op, f) in enumerate(commands)], noise)

    def test_outcome_and_fence(self):
        commands = [
            (0, OP_ALLOC, dict(tile_a=3, distance=3, round=10)),
            (1, OP_FENCE, dict(tile_a=3, tile_b=3, round=1)),
            (20, OP_MEASURE, dict(tile_a=3, round=40)),
            (21, OP_FENCE, dict(tile_a=2, tile_b=3, round=2)),
            (22, OP_FRAME, dict(tile_a=3, round=9)),
            (23, OP_ALLOC, dict(tile_a=3, distance=3, round=30)),
        ]
        model = self.run_model(commands, {(3, 10): (0.01, 5)})
        words = model.result_words()
        self.assertEqual(len(words), 4)
        result = model.patch_results[0]
        outcome = decode_result(model.sent[2].results[0])
        self.assertEqual(outcome, {"kind": 1, "id": 3, "tile_a": 3, "tile_b": 0,
                                   "info": result.value << 19 | 1 << 17, "round": 40})
        self.assertEqual(model.sent[1].waits_for, [])
        self.assertEqual(model.sent[3].waits_for, model.sent[2].results)
        self.assertEqual(model.sent[5].verdict, ERR_PAST_ROUND)
        states = model.frame_states(3)
        self.assertEqual(states[0], FrameState(0, 0, 0, 0, 0))
        self.assertEqual(states[1], FrameState(9, 1, 0, 0, 0))
        self.assertEqual(states[-1].live, 0)
        self.assertEqual(len(model.packets()), 31)

    def test_aborted_outcome_is_untrusted(self):
        commands = [(1, Command(OP_ALLOC, id=1, tile_a=2, distance=3, round=10)),
                    (5, Command(OP_MEASURE, id=2, tile_a=2, round=30))]
        noise = {(2, 10): (0.02, 5)}
        model = TopModel("A", 40, commands, noise, hard_deadline=1)
        result = model.patch_results[0]
        word = decode_result(model.result_words()[0])
        self.assertEqual(word["info"], result.raw_parity << 19 | 1 << 18 | 1 << 17)
        self.assertEqual(model.commits(2), [])
        self.assertEqual(model.aborted_windows(), len(model.windows(2)))
        with self.assertRaises(NotImplementedError):
            TopModel("A", 40, commands, noise, hard_deadline=2)
        with self.assertRaises(NotImplementedError):
            TopModel("A", 40, commands, noise, hard_deadline=26)

        # A deadline longer than every default is modelled as the default
        long = TopModel("A", 40, commands, noise, hard_deadline=27)
        plain = TopModel("A", 40, commands, noise)
        self.assertEqual(long.result_words(), plain.result_words())
        self.assertEqual(long.aborted_windows(), 0)

    def test_timing_dependent_verdict_is_refused(self):
        commands = [(10, OP_ALLOC, dict(tile_a=0, distance=3, round=15))]
        with self.assertRaises(ValueError):
            self.run_model(commands, {(0, 15): (0.0, 1)})

    def test_variant_b_rejects_surgery(self):
        commands = [(0, OP_ALLOC, dict(tile_a=0, distance=3, round=10)),
                    (0, OP_ALLOC, dict(tile_a=1, distance=3, round=10)),
                    (2, OP_MERGE, dict(tile_a=0, tile_b=1, length=12, round=20)),
                    (3, OP_MEASURE, dict(tile_a=0, round=30)),
                    (3, OP_MEASURE, dict(tile_a=1, round=30))]
        noise = {(0, 10): (0.0, 1), (1, 10): (0.0, 2)}
        model = self.run_model(commands, noise, variant="B")
        self.assertEqual(model.sent[2].verdict, ERR_UNSUPPORTED)
        self.assertEqual(decode_result(model.sent[2].results[0])["info"], ERR_UNSUPPORTED << 16)
        # Variant A accepts the MERGE, so both MEASUREs meet an open merge before its E
        with self.assertRaisesRegex(ValueError, "not measured"):
            self.run_model(commands, noise, variant="A")

    def merge_model(self, seam_aborts=(), dropped=(), erased=(), read_erased=(),
                    window_aborts=()):
        """Tiles 0 and 1 at d = 5, noiseless, merged from S = 30 to E = 35."""
        commands = [(0, Command(OP_ALLOC, id=1, tile_a=0, distance=5, round=10)),
                    (0, Command(OP_ALLOC, id=2, tile_a=1, distance=5, round=10)),
                    (23, Command(OP_MERGE, id=3, tile_a=0, tile_b=1, length=5, round=30)),
                    (28, Command(OP_SPLIT, id=4, tile_a=1, tile_b=0, basis=X, round=35)),
                    (30, Command(OP_MEASURE, id=5, tile_a=0, round=60)),
                    (30, Command(OP_MEASURE, id=6, tile_a=1, round=60))]
        noise = {(0, 10): (0.0, 1), (1, 10): (0.0, 2)}
        return TopModel("A", 70, commands, noise, dropped=dropped, seam_aborts=seam_aborts,
                        erased=erased, read_erased=read_erased, window_aborts=window_aborts)

    def test_seam_abort_on_request(self):
        model = self.merge_model(seam_aborts=[(0, 30, 30)])
        result = model.surgery.merge_results[(0, 30)]
        self.assertTrue(result.seam_aborted)
        self.assertEqual(result.untrusted, 1)
        self.assertEqual(result.byproduct, 0)
        self.assertIn((5, 0, 30), model.faults())
        self.assertEqual(model.aborted_seam_windows(), 1)
        self.assertEqual(self.merge_model().aborted_seam_windows(), 0)

    def test_erased_split_round_in_outcome_window(self):
        # The only seam window holds E, so the outcome is formed after E is erased
        model = self.merge_model(dropped=[(0, 35)])
        result = model.surgery.merge_results[(0, 30)]
        self.assertTrue(result.split_erased)
        self.assertGreaterEqual(result.formed, 35 + 6)
        self.assertEqual(result.untrusted, 1)
        self.assertIn((7, 0, 35), model.faults())
        self.assertEqual(self.merge_model().surgery.merge_results[(0, 30)].untrusted, 0)

    def test_split_round_lost_when_read(self):
        # A raw row lost at its read erases E as it is built, so the frames are marked at E
        run = self.merge_model(erased=[(0, 35)], read_erased=[(0, 35)]).surgery
        self.assertTrue(run.merge_results[(0, 30)].split_erased)
        self.assertEqual(run.taints[(0, 10)], [35])
        self.assertEqual(run.taints[(1, 10)], [35])
        replayed = self.merge_model(erased=[(0, 35)]).surgery
        self.assertEqual(replayed.taints[(0, 10)], [35 + 6])


    def test_command_lead(self):
        # An ALLOC ten rounds ahead is past once AHEAD_ROUNDS = 15 raises the lead to 17
        commands = [(0, Command(OP_ALLOC, id=1, tile_a=1, distance=3, round=20)),
                    (5, Command(OP_MEASURE, id=2, tile_a=1, round=30)),
                    (6, Command(OP_ALLOC, id=3, tile_a=0, distance=3, round=16)),
                    (7, Command(OP_MEASURE, id=4, tile_a=0, round=30))]
        noise = {(1, 20): (0.0, 1), (0, 16): (0.0, 2)}
        model = TopModel("A", 40, commands, noise, cmd_lead=17)
        self.assertEqual([sent.verdict for sent in model.sent],
                         [ERR_NONE, ERR_NONE, ERR_PAST_ROUND, ERR_NOT_ALLOCATED])
        model = TopModel("A", 40, commands, noise)
        self.assertEqual([sent.verdict for sent in model.sent], [ERR_NONE] * 4)

    def test_seam_abort_before_a_readout_soon_after_e(self):
        # The readout at E + 2 waits for the pending split, whose aborted seam window marks
        # the frame after the final window has ended
        commands = [(0, Command(OP_ALLOC, id=1, tile_a=0, distance=3, round=10)),
                    (0, Command(OP_ALLOC, id=2, tile_a=1, distance=3, round=10)),
                    (13, Command(OP_MERGE, id=3, tile_a=0, tile_b=1, length=3, round=20)),
                    (17, Command(OP_MEASURE, id=4, tile_a=0, round=25)),
                    (17, Command(OP_MEASURE, id=5, tile_a=1, round=40))]
        noise = {(0, 10): (0.0, 1), (1, 10): (0.0, 2)}
        for aborts, untrusted in (([(0, 20, 20)], 1), ((), 0)):
            run = TopModel("A", 50, commands, noise, seam_aborts=aborts).surgery
            self.assertEqual(run.readouts[(0, 10)].untrusted, untrusted)
            self.assertEqual(run.readouts[(1, 10)].untrusted, untrusted)
            self.assertEqual(run.frame_states[(0, 10)][-2].untrusted, untrusted)

    def test_late_abort_after_the_outcome(self):
        # Tile 0's window from E + 1 aborted at round 50 marks tile 1 then, after the outcome
        model = self.merge_model(window_aborts=[(0, 36, 50)])
        run = model.surgery
        self.assertEqual(run.taints[(1, 10)], [50])
        self.assertEqual(run.taints[(0, 10)], [])
        self.assertEqual(run.merge_results[(0, 30)].untrusted, 0)
        self.assertEqual(run.readouts[(1, 10)].untrusted, 1)
        self.assertEqual(run.readouts[(0, 10)].untrusted, 1)
        self.assertIn((1, 0, 36), model.faults())
        self.assertEqual(model.aborted_windows(), 1)


class MergeNoSplitTest(unittest.TestCase):
    """The top-level scenario of merges whose SPLIT is never sent, against the tableaus."""

    def run_model(self, seed, p):
        scenario, run_rounds = merge_no_split_scenario("merge_no_split", seed, p=p)
        model = TopModel(scenario.variant, run_rounds, scenario.ordered(), scenario.noise,
                         seed=seed)
        verdicts = {sent.command.id: sent.verdict for sent in model.sent}
        self.assertEqual(verdicts, scenario.expected)
        self.assertEqual(len(model.merges), 4)
        return model

    def test_noiseless_against_the_circuit(self):
        for seed in range(130, 136):
            with self.subTest(seed=seed):
                model = self.run_model(seed, 0.0)
                run = model.surgery
                check = CircuitCheck(run)
                for merge in model.merges:
                    result = run.merge_results[merge.key]
                    self.assertEqual(result.value, framed_outcome(check, merge.key))
                    self.assertEqual(result.value, result.truth)
                    self.assertEqual(result.untrusted, 0)
                for readout in run.readouts.values():
                    self.assertEqual(readout.value, readout.truth)

    def test_vector_seed_against_the_logical_tableau(self):
        model = self.run_model(130, 0.002)
        for merge in model.merges:
            result = model.surgery.merge_results[merge.key]
            self.assertEqual(result.value, result.truth)
        for readout in model.surgery.readouts.values():
            self.assertEqual(readout.value, readout.truth)


class LaterPatchMergeTest(unittest.TestCase):
    """A tile whose two patches each merge, the later one with its split round lost."""

    def run_model(self):
        scenario, run_rounds = later_split_lost_scenario("later_split_lost", 221)
        return TopModel(scenario.variant, run_rounds, scenario.ordered(), scenario.noise,
                        seed=221, dropped=scenario.dropped, erased=scenario.upset_erased,
                        read_erased=scenario.upset_erased).surgery

    def test_rows_take_the_merges_of_their_own_patch(self):
        commands = [(0, Command(OP_ALLOC, id=1, tile_a=0, distance=3, round=10)),
                    (0, Command(OP_ALLOC, id=2, tile_a=1, distance=3, round=10)),
                    (3, Command(OP_MERGE, id=3, tile_a=0, tile_b=1, length=3, round=20)),
                    (10, Command(OP_MEASURE, id=4, tile_a=0, round=25)),
                    (10, Command(OP_ALLOC, id=5, tile_a=0, distance=3, round=26)),
                    (16, Command(OP_MERGE, id=6, tile_a=0, tile_b=1, length=3, round=30)),
                    (24, Command(OP_MEASURE, id=7, tile_a=0, round=40)),
                    (24, Command(OP_MEASURE, id=8, tile_a=1, round=41))]
        noise = {(0, 10): (0.0, 1), (1, 10): (0.0, 2), (0, 26): (0.0, 3)}
        run = TopModel("A", 50, commands, noise).surgery
        self.assertEqual([g.merge.key for g in run.rows[(0, 10)].merges], [(0, 20)])
        self.assertEqual([g.merge.key for g in run.rows[(0, 26)].merges], [(0, 30)])
        self.assertEqual([g.merge.key for g in run.rows[(1, 10)].merges], [(0, 20), (0, 30)])
        for result in run.merge_results.values():
            self.assertEqual(result.value, result.truth)

    def test_lost_split_round_marks_the_later_patch(self):
        run = self.run_model()
        self.assertEqual(run.taints[(0, 10)], [])
        self.assertEqual(run.taints[(0, 38)], [43])
        self.assertEqual(run.taints[(4, 12)], [43])
        self.assertEqual(run.readouts[(0, 10)].untrusted, 0)
        self.assertEqual(run.readouts[(0, 38)].untrusted, 1)
        self.assertEqual(run.merge_results[(0, 30)].untrusted, 0)
        self.assertEqual(run.merge_results[(0, 40)].untrusted, 1)


class DeadlinePlanTest(unittest.TestCase):

    def plan(self, name):
        import gen_top_vectors
        scenario, rounds = gen_top_vectors.SCENARIOS[name](gen_top_vectors.DEFAULT_SEEDS[name])
        model = TopModel(scenario.variant, rounds, scenario.ordered(), scenario.noise,
                         seed=scenario.seed, dropped=scenario.dropped,
                         deadlines=scenario.window_deadlines, builder_lag=scenario.builder_lag)
        return model, model.deadline_plan.windows

    def verdict(self, windows, kind, tile, first):
        item = windows[(kind, tile, first)]
        return item.late_round, item.end, item.aborted

    def test_defaults(self):
        self.assertEqual(deadline_rounds(0, 0, 3), (3, 8))
        self.assertEqual(deadline_rounds(0, 0, 7), (7, 14))
        self.assertEqual(deadline_rounds(1, 2, 13), (1, 2))
        self.assertEqual(deadline_rounds(0, 0, 3, replay_deadline=12), (3, 14))

    def test_windows_behind_a_lost_round(self):
        model, windows = self.plan("undecided_hold")
        self.assertEqual(self.verdict(windows, "tile", 0, 12), (20, 23, True))
        self.assertEqual(self.verdict(windows, "tile", 0, 15), (23, 26, True))
        self.assertEqual(self.verdict(windows, "tile", 0, 18), (26, 26, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 21), (29, 27, False))
        self.assertFalse(any(item.late for key, item in windows.items() if key[1] == 1))
        self.assertEqual(sorted(model.window_aborts), [(0, 12, 23), (0, 15, 26)])

    def test_windows_whose_packets_stop(self):
        model, windows = self.plan("undecided_abort")
        self.assertEqual(self.verdict(windows, "tile", 0, 6), (12, 13, True))
        self.assertEqual(self.verdict(windows, "tile", 0, 27), (31, 32, True))
        self.assertEqual(self.verdict(windows, "tile", 2, 6), (12, 12, False))

        # FRAME from round 14 on: through the end of window 6..11's commit region, untrusted
        states = [(state.through, state.live, state.untrusted) for state in model.frame_states(0)]
        self.assertEqual(states[:3], [(0, 0, 0), (5, 1, 0), (8, 1, 1)])

    def test_seam_window_behind_an_aborted_one(self):
        model, windows = self.plan("undecided_seam")
        self.assertEqual(self.verdict(windows, "seam", 0, 20), (30, 34, True))
        self.assertEqual(self.verdict(windows, "seam", 0, 23), (33, 37, True))
        self.assertEqual(self.verdict(windows, "seam", 0, 26), (33, 37, True))
        self.assertEqual(sorted(model.seam_aborts),
                         [(0, 20, 20, 34), (0, 20, 23, 37), (0, 20, 26, 37)])
        self.assertEqual(sorted(model.faults()).count((FAULT_SEAM_ABORT, 0, 20)), 3)

    def test_final_window_of_a_patch_behind_a_readout(self):
        # Window 13..15 is final, late at L + SOFT = 16 and aborted at L + HARD = 17
        model, windows = self.plan("queued_measure_b")
        self.assertEqual(self.verdict(windows, "tile", 0, 13), (16, 17, True))
        self.assertEqual(model.window_aborts, ((0, 13, 17),))
        self.assertEqual(sorted(model.faults()), [(FAULT_WINDOW_ABORT, 0, 13),
                                                  (FAULT_READOUT_ERASED, 0, 15),
                                                  (FAULT_ALLOC_ERASED, 0, 13)])
        self.assertEqual(model.by_measure[(0, 15)].untrusted, 1)
        self.assertEqual(model.by_measure[(0, 15)].value, 0)

        # Every window at SOFT 1 is still open at its late boundary
        self.assertEqual(model.deadline_plan.late_windows(), len(windows))

        # Round 29 erased at 35 leaves window 29..30 open at its late boundary, 30 + 5
        model, windows = self.plan("queued_measure_d5")
        self.assertEqual(self.verdict(windows, "tile", 0, 29), (35, 35, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 22), (33, 29, False))
        self.assertEqual(model.deadline_plan.late_windows(), 1)
        self.assertEqual(model.faults(), [(FAULT_ALLOC_ERASED, 0, 29)])

    def test_next_patch_waits_for_the_round_before(self):
        # The builder reaches round 21 of the next patch only after round 20 is erased at 32
        model, windows = self.plan("span_end_late")
        self.assertEqual(self.verdict(windows, "tile", 0, 11), (25, 30, True))
        self.assertEqual(self.verdict(windows, "tile", 0, 21), (29, 32, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 24), (32, 32, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 27), (35, 33, False))
        self.assertEqual(model.deadline_plan.late_windows(), 3)
        self.assertEqual(set(model.deadline_plan.hold_rounds()) & set(range(25, 33)),
                         set(range(25, 32)))

    def test_seam_window_behind_an_unqueued_tile_window(self):
        # L = 20 from tile 2's window 13..20; the ring limit is 14 + 63 - AHEAD_ROUNDS (4)
        model, windows = self.plan("seam_unqueued_late")
        self.assertEqual(self.verdict(windows, "seam", 2, 14), (23, 73, True))
        self.assertEqual(windows[("seam", 2, 14)].last_layer, 20)
        self.assertEqual(self.verdict(windows, "tile", 6, 10), (18, 74, False))
        self.assertEqual(self.verdict(windows, "tile", 6, 13), (22, 74, False))
        self.assertEqual(self.verdict(windows, "tile", 2, 13), (23, 21, False))
        self.assertEqual(model.deadline_plan.late_windows(), 3)
        self.assertEqual(model.faults(), [(FAULT_SEAM_ABORT, 2, 14)])

        # Tile 6's readout at 19 waits for the seam window, so its abort marks the outcome
        self.assertEqual(model.surgery.merge_results[(2, 14)].completed, 73)
        self.assertEqual(model.by_measure[(6, 19)].untrusted, 1)

    def test_seam_windows_before_the_owner_builds_s(self):
        # Owner's round 11 is erased at 26, so its builder reaches S = 12 only then
        model, windows = self.plan("seam_owner_wait")
        for first, end in ((6, 13), (9, 16), (12, 19), (15, 22), (18, 25)):
            self.assertEqual(self.verdict(windows, "tile", 0, first), (end - 1, end, True))
        self.assertFalse(any(item.aborted for key, item in windows.items() if key[1] == 1))

        # Expect L from tile 1's windows 16..21 and 19..24, and aborts at L + HARD
        self.assertEqual(windows[("seam", 0, 12)].last_layer, 21)
        self.assertEqual(windows[("seam", 0, 15)].last_layer, 24)
        self.assertEqual(self.verdict(windows, "seam", 0, 12), (22, 23, True))
        self.assertEqual(self.verdict(windows, "seam", 0, 15), (25, 26, True))
        self.assertEqual(sorted(model.seam_aborts), [(0, 12, 12, 23), (0, 12, 15, 26)])
        self.assertEqual(sorted(model.faults()).count((FAULT_SEAM_ABORT, 0, 12)), 2)

        # Expect hold in rounds 22 and 25 and none in 26 and 27
        hold = set(model.deadline_plan.hold_rounds())
        self.assertTrue({22, 25} <= hold)
        self.assertFalse({26, 27} & hold)
        self.assertEqual(model.surgery.merge_results[(0, 12)].untrusted, 1)

    def test_windows_before_the_first_arriving_round(self):
        # Expect each window to end once its last layer is built
        model, windows = self.plan("lost_start_d3")
        self.assertEqual(self.verdict(windows, "tile", 0, 6), (14, 17, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 9), (17, 20, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 12), (20, 22, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 15), (23, 22, False))
        self.assertEqual(model.window_aborts, ())
        for name in ("lost_start_d5", "lost_start_d5_long"):
            model, windows = self.plan(name)
            self.assertEqual(self.verdict(windows, "tile", 0, 6), (20, 21, False))
            self.assertEqual(self.verdict(windows, "tile", 0, 11), (25, 26, False))
            self.assertEqual(model.window_aborts, ())
            self.assertEqual(model.faults(), [])

    def test_windows_of_a_patch_before_its_alloc(self):
        # Expect the seam window of the second merge ready long before its hard deadline
        model, windows = self.plan("held_merge_start")
        self.assertEqual(self.verdict(windows, "seam", 0, 8), (47, 40, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 23), (31, 29, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 26), (35, 33, False))
        self.assertEqual(self.verdict(windows, "seam", 0, 24), (35, 33, False))
        self.assertEqual(windows[("seam", 0, 24)].hard_round, 40)
        self.assertEqual(model.faults(), [])
        self.assertTrue(all(not r.untrusted for r in model.surgery.merge_results.values()))

        # Expect the final window of the two-round patch to end before round 28
        model, windows = self.plan("held_final_window")
        self.assertEqual(self.verdict(windows, "seam", 0, 10), (31, 30, False))
        self.assertEqual(self.verdict(windows, "tile", 0, 19), (23, 21, False))
        self.assertEqual(windows[("tile", 0, 19)].hard_round, 28)
        self.assertEqual(model.faults(), [])


class GeneratorTest(unittest.TestCase):

    def test_every_scenario(self):
        with tempfile.TemporaryDirectory() as folder:
            run = subprocess.run([sys.executable, os.path.join(HERE, "gen_top_vectors.py"),
                                  "--scenario", "all", "--out", folder],
                                 capture_output=True, text=True)
            self.assertEqual(run.returncode, 0, run.stdout + run.stderr)
            names = sorted(os.listdir(folder))
            self.assertEqual(names, sorted(f"{name}.txt" for name in (
                "static_mixed", "static_b", "eight_d13", "short_d3", "reset_part1",
                "alloc_behind_wait",
                "long_merges_three", "long_merges_four", "long_merges_noise",
                "reset_part2", "mixed_short", "slots", "frame_exact", "realloc", "aborts",
                "merge_noiseless", "merge_edges_d3", "merge_edges_d5", "merge_edges_d13",
                "merge_replay", "merge_erased_first", "split_at_d", "merge_back_to_back",
                "chain_commit_seam", "review_r2", "review_r3", "review_r4", "review_r5",
                "review_r7", "review_r10", "review_r11", "merge_east_edge", "split_chain",
                "seam_abort_pending", "backlog_short", "tile_abort_in_merge",
                "erased_alloc_merge", "upset_merge", "seam_double", "split_erased",
                "merge_no_split", "seam_late_owner", "restart_split", "restart_peel",
                "alloc_erased_a", "alloc_erased_b", "alloc_erased_long",
                "alloc_erased_merge", "live_change_drop", "live_change_corrupt",
                "wait_others", "late_unstarted", "seam_soft", "rebuild_header",
                "rebuild_before", "seam_rebuild", "rebuild_readout", "rebuild_pair",
                "rebuild_pair_readout", "seam_pair", "seam_pair_owner", "rebuild_alloc_pair",
                "rebuild_alloc_erased", "seam_tie_d3", "park_end",
                "replay_full_a", "queue_double_a", "restart_all_a", "restart_all_b",
                "eight_static_b", "rebuild_lanes_a", "rebuild_lanes_b", "split_erased_pair", "later_split_lost",
                "kept_range_tail", "park_backlog", "park_ring_abort",
                "queued_measure_b", "queued_measure_d5", "span_end_late",
                "seam_unqueued_late", "seam_owner_wait",
                "undecided_hold", "undecided_abort", "undecided_seam",
                "lost_start_d3", "lost_start_d5", "lost_start_d5_long",
                "held_merge_start", "held_final_window") + tuple(
                    f"{name}_{variant}" for variant in "ab" for name in (
                        "replay_erased", "missing_erased", "herald", "readout_erased",
                        "soft_late", "hard_abort", "upset_base", "raw_double",
                        "detector_double", "node_double", "recovery_short"))))
            for name in names:
                with self.subTest(name=name), open(os.path.join(folder, name)) as handle:
                    self.check_file(handle.read().splitlines())

    def check_file(self, lines):
        counts = {}
        ids = []
        windows = {}
        commits = {}
        frames = {}
        fences = []
        exact = []
        outcomes = []
        csrs = []
        flags = {}
        last_send = 0
        aborted = set()
        for line in lines:
            if line.startswith("# tile ") and line.endswith(" is aborted"):
                fields = line.split(" ")
                aborted.add((fields[2], int(fields[5])))
            if line.startswith("#"):
                continue
            fields = line.split(" ")
            kind = fields[0]
            counts[kind] = counts.get(kind, 0) + 1
            if kind == "variant":
                self.assertIn(fields[1], ("A", "B"))
            elif kind == "rounds":
                self.assertGreater(int(fields[1]), 0)
            elif kind == "cmd":
                self.assertEqual(len(fields[2]), 16)
                send = int(fields[1])
                self.assertGreaterEqual(send, last_send)
                last_send = send
                ids.append(int(fields[2], 16) >> 52 & 0xFF)
            elif kind == "cmd_after":
                self.assertEqual(len(fields[3]), 16)
                send = int(fields[1])
                self.assertGreaterEqual(send, last_send)
                last_send = send
                fences.append(int(fields[2]))
                ids.append(int(fields[3], 16) >> 52 & 0xFF)
            elif kind == "frame_exact":
                self.assertEqual(len(fields[1]), 16)
                self.assertEqual(int(fields[1], 16) >> 60, 2)
                exact.append(int(fields[1], 16) >> 52 & 0xFF)
            elif kind == "result":
                self.assertEqual(len(fields[1]), 16)
                self.assertIn(int(fields[1], 16) >> 60, (1, 3, 4))
                if int(fields[1], 16) >> 60 == 1:
                    outcomes.append(decode_result(int(fields[1], 16)))
            elif kind == "csr":
                self.assertEqual(len(fields), 4)
                self.assertEqual(len(fields[2]), 3)
                self.assertEqual(len(fields[3]), 8)
                self.assertEqual(int(fields[2], 16) % 4, 0)
                csrs.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
            elif kind in ("expect_hold", "expect_aborts"):
                self.assertEqual(len(fields), 2)
                self.assertNotIn(kind, flags)
                flags[kind] = int(fields[1])
            elif kind == "pkt":
                self.assertEqual(len(fields), 7)
                self.assertTrue(all(len(beat) == 32 for beat in fields[3:]))
                packet = sum(int(beat, 16) << (128 * b) for b, beat in enumerate(fields[3:]))
                header = parse_packet(packet)
                self.assertTrue(header["crc_ok"])
                self.assertEqual((header["tile"], header["round"]),
                                 (int(fields[1]), int(fields[2]) & 0xFFFF))
            elif kind == "window":
                windows.setdefault(fields[1], []).append([int(v) for v in fields[2:]])
            elif kind == "commit":
                self.assertEqual(len(fields), 18)
                commits.setdefault(fields[1], []).append([int(v) for v in fields[2:]])
            elif kind == "seam":
                self.assertEqual(len(fields), 7)
            elif kind == "seam_deadline":
                self.assertEqual(len(fields), 4)
            elif kind == "deadline":
                self.assertEqual(len(fields), 8)
                self.assertIn(fields[1], ("tile", "seam"))
                self.assertIn(fields[7], ("0", "1"))
                late, hard, end = (int(v) for v in fields[4:7])
                self.assertLess(late, hard)
                self.assertLessEqual(end, hard)
                self.assertEqual(end == hard, fields[7] == "1")
            elif kind == "merge":
                self.assertEqual(len(fields), 7)
                self.assertEqual(int(fields[3]) - int(fields[2]), 4 if fields[4] == "1" else 1)
            elif kind == "byproduct":
                self.assertEqual(len(fields), 5)
            elif kind in ("corrupt", "drop", "corrupt_all", "erase"):
                self.assertEqual(len(fields), 3)
            elif kind == "upset":
                self.assertEqual(len(fields), 2)
                self.assertIn(len(fields[1].split(":")), (5, 6))
            elif kind == "check_faults":
                self.assertEqual(len(fields), 1)
            elif kind == "fault":
                self.assertEqual(len(fields), 4)
                self.assertIn(int(fields[1]), range(1, 9))
                self.assertTrue(fields[3] == "any" or fields[3].isdigit())
            elif kind in ("counter", "counter_min"):
                self.assertEqual(len(fields), 3)
                self.assertIn(int(fields[1]), range(16))
            elif kind == "frame":
                frames.setdefault(fields[1], []).append([int(v) for v in fields[2:]])
            elif kind == "seam_carry":
                self.assertEqual(len(fields), 7)
                self.assertTrue(all(0 <= int(v) < 1 << 14 for v in fields[3:]))
            elif kind == "seam_correction":
                self.assertEqual(len(fields), 6)
                self.assertIn(int(fields[3]), (0, 1))
                self.assertIn(int(fields[5]), range(6))
            elif kind == "seam_handover":
                self.assertEqual(len(fields), 1)
            else:
                self.fail(f"unknown record {line}")
        self.assertEqual(counts["variant"], 1)
        self.assertEqual(counts["rounds"], 1)
        self.assertEqual(len(ids), len(set(ids)))
        self.assertTrue(set(fences) <= set(ids))
        self.assertTrue(set(exact) <= set(ids))
        self.assertGreater(counts["result"], 0)
        self.assertGreater(counts["pkt"], 0)
        self.assertEqual([c[0] for c in csrs], sorted(c[0] for c in csrs))
        if "expect_aborts" in flags:
            self.check_aborts(flags, csrs, windows, commits, frames, outcomes)
            return
        for tile, plan in windows.items():
            plan = [w for w in plan if (tile, w[0]) not in aborted]
            self.assertEqual([w[0] for w in plan], [c[0] for c in commits.get(tile, [])])
            self.assertEqual(sum(w[3] for w in plan), sum(c[2] for c in commits.get(tile, [])))
        for tile, states in frames.items():
            self.assertEqual(states[0], [0, 0, 0, 0, 0])
            rounds = [state[0] for state in states]
            self.assertEqual(rounds[1:], sorted(rounds[1:]))

    def check_aborts(self, flags, csrs, windows, commits, frames, outcomes):
        """A run at a hard deadline of one round: every window aborted, nothing committed."""
        self.assertIn((0x020, 0x0101), [(c[1], c[2]) for c in csrs])
        self.assertEqual(flags.get("expect_hold"), 1)
        self.assertEqual(commits, {})
        self.assertEqual(flags["expect_aborts"], sum(len(plan) for plan in windows.values()))
        for tile, plan in windows.items():
            states = frames[tile]
            self.assertEqual(states[0], [0, 0, 0, 0, 0])
            self.assertEqual(states[1][1:], [1, 0, 0, 0])
            self.assertEqual(states[1][0] + 1, plan[0][0])
            self.assertEqual(len(states), len(plan) + 3)
            for window, state in zip(plan, states[2:]):
                self.assertEqual(state, [window[0] + window[2] - 1, 1, 1, 0, 0])
            self.assertEqual(states[-1], [states[-2][0], 0, 1, 0, 0])
        self.assertEqual(len(outcomes), len(windows))
        for outcome in outcomes:
            self.assertEqual((outcome["info"] >> 17) & 3, 3)


if __name__ == "__main__":
    unittest.main(verbosity=2)
