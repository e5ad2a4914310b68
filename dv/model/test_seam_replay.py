#!/usr/bin/env python3
# Logical replay of single faults around a merge

import os
import time
import unittest

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

from circuit import CircuitCheck  # noqa: E402
from lattice import GRAPH_Z, NUM_GRAPHS  # noqa: E402
from surgery import MergeSpec, PatchSpec, Planted, SurgeryRun  # noqa: E402
from tableau import Tableau, pauli_on  # noqa: E402
from test_surgery import merge_faults  # noqa: E402

START = 14
ALLOC = 10

# Logical operators of the two tiles (owner, partner) that are pure X or pure Z
PRODUCTS = [(kind, bits) for kind in "XZ" for bits in ((1, 0), (0, 1), (1, 1))]

# Edge kind, owner, partner, allocation and readout bases, distances. The sweeps at d = 5 take
# about four processor minutes, so they run only with PSC_MODEL_FULL=1 (make model-full).
FULL = os.environ.get("PSC_MODEL_FULL") == "1"
FULL_DISTANCES = (3, 5) if FULL else (3,)
CASES = (
    ("ZZ", 0, 1, "XX", FULL_DISTANCES),
    ("ZZ", 0, 1, "ZZ", (3,)),
    ("XX", 1, 5, "ZZ", FULL_DISTANCES),
    ("XX", 1, 5, "XX", (3,)),
)


class ReplayCircuit(CircuitCheck):
    """Circuit check that also notes, after each of the given rounds, the value of every
    logical product of the two tiles; a value is None where it is random."""

    def __init__(self, run, planted, tiles, rounds, check_determined=True):
        self.pair = tiles
        self.rounds = set(rounds)
        self.check_determined = check_determined
        self.values = {}
        self.support_cache = {}
        super().__init__(run, planted)

    def _tile_stabilizers(self, tile, r, merged, plants):
        if self.check_determined:
            super()._tile_stabilizers(tile, r, merged, plants)
            return

        # Same measurements from cached supports, for speed
        history = self.histories[tile]
        lattice = history.lattice
        t = r - history.patch.alloc_round
        through = {}
        for key, seam in merged.items():
            merge = seam.merge
            if tile in (merge.owner, merge.partner) and r < merge.end:
                geometry = self.geometry[key]
                for h, node, k in geometry.facing_nodes(tile):
                    through[(geometry.other, node)] = [self.seam_base[key] + k,
                                                       self.seam_base[key] + k + 1]
        flips = {p.where for p in plants if p.kind == "M" and p.tile == tile}
        for g, row, hcol, node, support in self._supports(tile, lattice):
            value = int(history.raw[g][t, row, hcol]) ^ ((g, row, hcol) in flips)
            self.measure(support + through.get((g, node), []), "Z" if g == GRAPH_Z else "X",
                         value)

    def _supports(self, tile, lattice):
        cache = self.support_cache
        if tile not in cache:
            cache[tile] = [(g, row, hcol, lattice.node_index(row, hcol),
                            [self.qubit(tile, i, j) for i, j in
                             lattice.corner_support(*lattice.node_corner(g, row, hcol))])
                           for g in range(NUM_GRAPHS) for row, hcol in lattice.nodes()]
        return cache[tile]

    def measure(self, qubits, kind, reported, flipped=0):
        # Skip the value check of determined stabilizers where asked: it leaves the state
        # as it is, and the circuit tests of test_surgery make it for the same model
        if self.check_determined:
            super().measure(qubits, kind, reported, flipped)
            return
        tableau = self.tableau
        rows = tableau.z if kind == "X" else tableau.x
        if (rows[self.total:, qubits].sum(axis=1) & 1).any():
            tableau.measure(*pauli_on(self.total, qubits, kind), forced=int(reported) ^ flipped)

    def after_round(self, r):
        if r not in self.rounds:
            return
        values = {}
        for kind, bits in PRODUCTS:
            tiles = [tile for tile, bit in zip(self.pair, bits) if bit]
            values[(kind, bits)] = self.tableau.peek(*self.logical(tiles, kind))
        self.values[r] = values


def fault_sign(plant, check, kind, bits):
    """Anticommutation of a planted data fault with a logical product of the tiles."""
    if plant is None or plant.kind not in ("X", "Z") or plant.kind == kind:
        return 0
    tiles = [tile for tile, bit in zip(check.pair, bits) if bit]
    if plant.tile not in tiles:
        return 0
    px, pz = check.logical([plant.tile], kind)
    q = check.qubit(plant.tile, *plant.where)
    return int(px[q] if plant.kind == "Z" else pz[q])


class Replay:
    """Replay of one run on the two logical qubits of a merge.

    The logical tableau is prepared in the allocation bases, measures the merge product at
    S and reads both tiles out at M. A random outcome takes the decoder's value and a
    determined one must equal it. Each frame state of both tiles through a round outside
    S to E - 1 must give every stabilizer of the logical state the value that the circuit
    holds after that round. A fault planted in the next round may or may not be in the
    frame, as it lies between the same two rounds of measurements.
    """

    def __init__(self, run, merge, planted=None, flip=None, outcome_flip=0,
                 check_determined=True):
        self.run = run
        self.merge = merge
        self.plant = planted
        self.tiles = (merge.owner, merge.partner)
        self.flip = flip or {}
        self.outcome_flip = outcome_flip
        measure = self.patch(self.tiles[0]).measure_round
        self.snapshots = {min(through, measure - 1) for tile in self.tiles
                          for through in self.frames(tile)}
        self.check = ReplayCircuit(run, [planted] if planted else [], self.tiles,
                                   self.snapshots, check_determined)
        self.problems = []
        self.determined = 0
        self.frames_checked = 0
        self.stabilizers_checked = 0
        self._replay()

    def patch(self, tile):
        return [h.patch for h in self.run.history.tiles if h.patch.tile == tile][0]

    def frames(self, tile):
        """Frame (z, x) of a tile through each round, with a planted flip from E on."""
        key = (tile, self.patch(tile).alloc_round)
        states = {}
        for state in self.run.frame_states[key]:
            if state.live and state.through >= key[1]:
                states[state.through] = (state.z, state.x)
        fz, fx = self.flip.get(tile, (0, 0))
        return {through: (z ^ (fz if through >= self.merge.end else 0),
                          x ^ (fx if through >= self.merge.end else 0))
                for through, (z, x) in states.items()}

    def _stabilizers(self, logical):
        """Logical products with a determined value, as {(kind, bits): value}."""
        found = {}
        for kind, bits in PRODUCTS:
            value = logical.peek(*pauli_on(2, [i for i, bit in enumerate(bits) if bit], kind))
            if value is not None:
                found[(kind, bits)] = value
        # Two distinct products are independent and generate the whole group
        if len(found) < 2:
            raise AssertionError(f"logical state is not a CSS state of two qubits: {found}")
        return found

    def _check_frame(self, through, frame, stabilizers):
        measure = self.patch(self.tiles[0]).measure_round
        values = self.check.values[min(through, measure - 1)]
        late_round = self.plant is not None and self.plant.round == through + 1
        compared = []
        for (kind, bits), sign in stabilizers.items():
            shift = 0
            for (z, x), bit in zip(frame, bits):
                shift ^= bit & (z if kind == "X" else x)
            seen = values[(kind, bits)]
            self.stabilizers_checked += 1
            if seen is None:
                self.problems.append(f"{kind}{bits} random in the circuit through {through}")
                continue
            late = fault_sign(self.plant, self.check, kind, bits) if late_round else 0
            compared.append((kind, bits, seen, sign ^ shift, late))

        # Take the fault of the next round into the frame for every stabilizer or for none
        without = all(seen == expected for _, _, seen, expected, _ in compared)
        within = all(seen ^ late == expected for _, _, seen, expected, late in compared)
        if not (without or within):
            for kind, bits, seen, expected, _ in compared:
                if seen != expected:
                    self.problems.append(f"frame through {through}: {kind}{bits} is {seen} in "
                                         f"the circuit, {expected} in the frame")

    def _replay(self):
        merge = self.merge
        run = self.run
        result = run.merge_results[merge.key]
        logical = Tableau(2, np.random.default_rng(0))
        for index, tile in enumerate(self.tiles):
            logical.reset(index, self.patch(tile).alloc_basis)
        frames = [self.frames(tile) for tile in self.tiles]
        rounds = sorted(set(frames[0]) & set(frames[1]))
        if set(frames[0]) != set(frames[1]):
            self.problems.append("the tiles' frames end at different rounds")

        # Frames before the merge
        before = self._stabilizers(logical)
        for through in rounds:
            if through < merge.start:
                self.frames_checked += 1
                self._check_frame(through, [f[through] for f in frames], before)

        # Merge outcome, against the circuit and the logical state
        value = result.value ^ self.outcome_flip
        if value != self.check.outcome[merge.key]:
            self.problems.append(f"outcome {value}, circuit {self.check.outcome[merge.key]}")
        kind = "X" if merge.vertical else "Z"
        determined = logical.peek(*pauli_on(2, [0, 1], kind))
        if determined is None:
            logical.measure(*pauli_on(2, [0, 1], kind), forced=value)
        else:
            self.determined += 1
            if determined != value:
                self.problems.append(f"outcome {value}, determined {determined}")

        # Frames from the split on
        after = self._stabilizers(logical)
        for through in rounds:
            if through >= merge.end:
                self.frames_checked += 1
                self._check_frame(through, [f[through] for f in frames], after)

        # Readouts
        for index, tile in enumerate(self.tiles):
            patch = self.patch(tile)
            readout = run.readouts[(tile, patch.alloc_round)]
            fz, fx = self.flip.get(tile, (0, 0))
            value = readout.value ^ (fx if patch.measure_basis == "Z" else fz)
            determined = logical.peek(*pauli_on(2, [index], patch.measure_basis))
            if determined is None:
                logical.measure(*pauli_on(2, [index], patch.measure_basis), forced=value)
            else:
                self.determined += 1
                if determined != value:
                    self.problems.append(f"readout of tile {tile}: {value}, determined "
                                         f"{determined}")


def replay_run(kind, owner, partner, bases, d, planted=None):
    """A merge of length d from S = 14 and a readout d + 3 rounds after E, which keeps a
    tile window ending at E and a final window after it."""
    end = START + d
    measure = end + d + 3
    patches = [PatchSpec(owner, ALLOC, d, bases[0], measure, bases[0], 0.0, 1),
               PatchSpec(partner, ALLOC, d, bases[1], measure, bases[1], 0.0, 2)]
    merge = MergeSpec(owner, partner, START, d)
    run = SurgeryRun(patches, [merge], 3, planted=[planted] if planted else [])
    if merge.vertical != (kind == "XX"):
        raise ValueError(f"tiles {owner} and {partner} do not form a {kind} seam")
    return run, merge


def sweep_faults(kind, owner, partner, bases, d):
    """Every single fault of both tiles and the seam in rounds S - 1 to E + 1."""
    end = START + d
    return list(merge_faults(d, owner, partner, START, end, range(START - 1, end + 2)))


class SeamReplayTest(unittest.TestCase):
    """Every single fault in rounds S - 1 to E + 1 of a merge of length d, replayed on the
    logical qubits. A code of distance 3 or more corrects each of them, so every
    determined outcome and every frame up to a stabilizer of the logical state must hold.
    The seam owner is the west tile of a ZZ merge and the north tile of an XX merge, so
    each edge kind has one geometry."""

    def test_single_faults(self):
        for kind, owner, partner, bases, distances in CASES:
            for d in distances:
                with self.subTest(kind=kind, bases=bases, d=d):
                    begin = time.time()
                    faults = sweep_faults(kind, owner, partner, bases, d)
                    determined = frames = stabilizers = 0
                    wrong = {}
                    for plant in faults:
                        run, merge = replay_run(kind, owner, partner, bases, d, plant)
                        replay = Replay(run, merge, plant, check_determined=False)
                        self.assertGreater(replay.determined, 0)
                        self.assertGreater(replay.frames_checked, 0)
                        determined += replay.determined
                        frames += replay.frames_checked
                        stabilizers += replay.stabilizers_checked
                        if replay.problems:
                            wrong[(plant.tile, plant.kind, plant.where, plant.round)] = \
                                replay.problems
                    print(f"\n{kind} seam, {bases} patches, d = {d}: {len(faults)} faults, "
                          f"{determined} determined outcomes, {frames} frames with "
                          f"{stabilizers} stabilizer values, {len(wrong)} wrong "
                          f"({time.time() - begin:.1f} s)", flush=True)
                    for fault, problems in sorted(wrong.items()):
                        print(f"  {fault}: {'; '.join(problems)}", flush=True)
                    self.assertGreater(len(faults), 0)
                    self.assertEqual(wrong, {})


class ReplaySelfTest(unittest.TestCase):
    """The replay must reject a frame or outcome that is planted wrong, and accept a frame
    that differs from the truth by a stabilizer of the logical state."""

    def replay(self, kind, owner, partner, bases, **options):
        run, merge = replay_run(kind, owner, partner, bases, 3)
        return Replay(run, merge, **options)

    def test_clean_run_passes(self):
        for kind, owner, partner, bases, _ in CASES:
            with self.subTest(kind=kind, bases=bases):
                replay = self.replay(kind, owner, partner, bases)
                self.assertEqual(replay.problems, [])
                self.assertGreater(replay.determined, 0)

    def test_wrong_byproduct_fails(self):
        # Z_L on the owner of a ZZ merge of X patches, X_L on the owner of an XX merge of Z
        # patches: both anticommute with the preserved joint logical
        for kind, owner, partner, bases, flip in (("ZZ", 0, 1, "XX", (1, 0)),
                                                  ("XX", 1, 5, "ZZ", (0, 1))):
            with self.subTest(kind=kind):
                replay = self.replay(kind, owner, partner, bases, flip={owner: flip})
                self.assertTrue(any(p.startswith("frame") for p in replay.problems))
                self.assertTrue(any(p.startswith("readout") for p in replay.problems))

    def test_wrong_x_frame_fails(self):
        # X_L on the partner of a ZZ merge of Z patches flips its determined readout
        replay = self.replay("ZZ", 0, 1, "ZZ", flip={1: (0, 1)})
        self.assertTrue(any(p.startswith("frame") for p in replay.problems))
        self.assertTrue(any(p.startswith("readout") for p in replay.problems))

    def test_stabilizer_frame_passes(self):
        # Z_L Z_L after a ZZ merge and X_L X_L after an XX merge stabilize the logical state
        for kind, owner, partner, bases, flip in (("ZZ", 0, 1, "XX", (1, 0)),
                                                  ("XX", 1, 5, "ZZ", (0, 1))):
            with self.subTest(kind=kind):
                replay = self.replay(kind, owner, partner, bases,
                                     flip={owner: flip, partner: flip})
                self.assertEqual(replay.problems, [])

    def test_wrong_outcome_fails(self):
        replay = self.replay("ZZ", 0, 1, "ZZ", outcome_flip=1)
        self.assertTrue(any(p.startswith("outcome") for p in replay.problems))


if __name__ == "__main__":
    unittest.main(verbosity=2)
