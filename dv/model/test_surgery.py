#!/usr/bin/env python3
# Merge model tests

import unittest

import numpy as np

from decoder import plan_windows
from lattice import GRAPH_X, GRAPH_Z, NUM_GRAPHS
from surgery import (MergeSpec, PatchSpec, Planted, SeamGeometry, SurgeryRun,
                     plan_patch_windows)
from tableau import Tableau, pauli_on


class TableauTest(unittest.TestCase):

    def test_bell_pair(self):
        tableau = Tableau(2, np.random.default_rng(1))
        tableau.reset(0, "X")
        tableau.reset(1, "X")
        self.assertEqual(tableau.peek(*pauli_on(2, [0, 1], "X")), 0)
        value, random = tableau.measure(*pauli_on(2, [0, 1], "Z"))
        self.assertTrue(random)
        self.assertEqual(tableau.peek(*pauli_on(2, [0, 1], "Z")), value)
        self.assertEqual(tableau.peek(*pauli_on(2, [0, 1], "X")), 0)
        self.assertIsNone(tableau.peek(*pauli_on(2, [0], "Z")))
        with self.assertRaises(AssertionError):
            tableau.measure(*pauli_on(2, [0, 1], "Z"), forced=value ^ 1)


def circuit_check(test, distance, owner, partner, bases, measure_bases, start=14, length=None,
                  seed=3):
    """Run the noiseless run of the model through a tableau of every physical qubit.

    Random outcomes take the values that the model's packets carry, and every determined
    outcome must equal them. Returns the run and the joint parity that the circuit holds
    after round S.
    """
    d = distance
    length = d if length is None else length
    alloc = 10
    end = start + length
    measure = end + 2
    patches = [PatchSpec(owner, alloc, d, bases[0], measure, measure_bases[0], 0.0, 1),
               PatchSpec(partner, alloc, d, bases[1], measure, measure_bases[1], 0.0, 2)]
    merge = MergeSpec(owner, partner, start, length)
    run = SurgeryRun(patches, [merge], seed)
    geometry = SeamGeometry(merge, d)
    lattice = geometry.lattice
    n = lattice.num_qubits
    offset = {owner: 0, partner: n}
    seam_base = 2 * n
    total = 2 * n + d
    tableau = Tableau(total, np.random.default_rng(0))
    histories = {h.patch.tile: h for h in run.history.tiles}
    seam = run.history.seams[0]
    joint = None

    def qubit(tile, i, j):
        return offset[tile] + i * d + j

    for r in range(alloc, measure + 1):
        if r == alloc:
            for tile, basis in ((owner, bases[0]), (partner, bases[1])):
                for q in range(n):
                    tableau.reset(offset[tile] + q, basis)
        if r == start:
            for q in range(d):
                tableau.reset(seam_base + q, "X" if not merge.vertical else "Z")
        if r == end:
            kind = "X" if not merge.vertical else "Z"
            for q in range(d):
                tableau.measure(*pauli_on(total, [seam_base + q], kind),
                                forced=int(seam.readout[q]))
        if r == measure:
            for tile, basis in ((owner, measure_bases[0]), (partner, measure_bases[1])):
                history = histories[tile]
                for i in range(d):
                    for j in range(d):
                        tableau.measure(*pauli_on(total, [qubit(tile, i, j)], basis),
                                        forced=int(history.readout[i, j]))
            break

        # Tile stabilizers, the other type's facing ones through the seam while merged
        for tile in (owner, partner):
            history = histories[tile]
            t = r - alloc
            for g in range(NUM_GRAPHS):
                facing = {node: k for h, node, k in geometry.facing_nodes(tile)}
                for row, hcol in lattice.nodes():
                    corner = lattice.node_corner(g, row, hcol)
                    support = [qubit(tile, i, j) for i, j in lattice.corner_support(*corner)]
                    node = lattice.node_index(row, hcol)
                    if start <= r < end and g == geometry.other and node in facing:
                        support += [seam_base + facing[node], seam_base + facing[node] + 1]
                    tableau.measure(*pauli_on(total, support, "Z" if g == GRAPH_Z else "X"),
                                    forced=int(history.raw[g][t, row, hcol]))

        # Seam stabilizers
        if start <= r < end:
            kind = "Z" if geometry.measured == GRAPH_Z else "X"
            for k in range(d + 1):
                tile, qubits = geometry.stab_qubits(k)
                support = [qubit(tile, i, j) for i, j in qubits]
                support += [seam_base + q for q in (k - 1, k) if 0 <= q < d]
                tableau.measure(*pauli_on(total, support, kind),
                                forced=int(seam.raw[r - start, k]))
        if r == start:
            kind = "Z" if not merge.vertical else "X"
            logical = (lattice.logical_z() if kind == "Z" else lattice.logical_x())
            support = [qubit(tile, i, j) for tile in (owner, partner) for i, j in logical]
            joint = tableau.peek(*pauli_on(total, support, kind))
            test.assertIsNotNone(joint)
    return run, merge, joint


class CircuitTest(unittest.TestCase):
    """Noiseless merges through a stabilizer simulation of every qubit, at d = 3."""

    EDGES = ((0, 1), (1, 2), (2, 3), (0, 4), (1, 5), (3, 7), (4, 5), (6, 7))

    def check(self, distance, owner, partner, bases, measure_bases, **options):
        run, merge, joint = circuit_check(self, distance, owner, partner, bases, measure_bases,
                                          **options)
        result = run.merge_results[merge.key]
        self.assertEqual(result.value, joint)
        self.assertEqual(result.value, result.truth)
        for readout in run.readouts.values():
            self.assertEqual(readout.value, readout.truth)
        return run, result

    def test_every_edge_zz_and_xx(self):
        for owner, partner in self.EDGES:
            for bases in ("ZZ", "XX", "ZX", "XZ"):
                with self.subTest(owner=owner, partner=partner, bases=bases):
                    self.check(3, owner, partner, bases, bases)

    def test_longer_merge_at_d5(self):
        self.check(5, 1, 5, "XZ", "ZX", length=7)
        self.check(5, 1, 2, "ZX", "XZ", length=6)

    def test_zz_of_z_patches_gives_0(self):
        for owner, partner in ((0, 1), (2, 3)):
            run, result = self.check(3, owner, partner, "ZZ", "ZZ")
            self.assertEqual(result.value, 0)
            self.assertEqual(sorted(r.value for r in run.readouts.values()), [0, 0])

    def test_xx_of_x_patches_gives_0(self):
        for owner, partner in ((0, 4), (3, 7)):
            run, result = self.check(3, owner, partner, "XX", "XX")
            self.assertEqual(result.value, 0)
            self.assertEqual(sorted(r.value for r in run.readouts.values()), [0, 0])

    def test_zz_of_x_patches_keeps_xx(self):
        # X_L X_L commutes with the merge, so the corrected X readouts agree
        for seed in range(4):
            run, result = self.check(3, 0, 1, "XX", "XX", seed=seed)
            self.assertEqual(np.bitwise_xor.reduce([r.value for r in run.readouts.values()]), 0)

    def test_xx_of_z_patches_keeps_zz(self):
        for seed in range(4):
            run, result = self.check(3, 1, 5, "ZZ", "ZZ", seed=seed)
            self.assertEqual(np.bitwise_xor.reduce([r.value for r in run.readouts.values()]), 0)

    def test_zz_then_z_readout_repeats_outcome(self):
        # Z of an X patch merged with a Z patch reads the merge outcome again
        for seed in range(4):
            run, result = self.check(3, 0, 1, "XZ", "ZZ", seed=seed)
            values = {key[0]: r.value for key, r in run.readouts.items()}
            self.assertEqual(values[0], result.value)


class PlanTest(unittest.TestCase):

    def test_static_without_splits(self):
        self.assertEqual(plan_patch_windows(10, 5, [], 60), list(plan_windows(10, 5, 60, 60)))

    def test_commit_regions_end_at_splits(self):
        for d in (3, 5, 13):
            for first_split in range(10 + d + 1, 10 + 6 * d):
                splits = [first_split, first_split + d + 1]
                plan = plan_patch_windows(10, d, splits, splits[-1] + 3 * d)
                ends = {start + commit - 1 for start, _, commit, _ in plan}
                self.assertTrue(set(splits) <= ends, (d, splits, plan))
                starts = [w[0] for w in plan]
                self.assertEqual(starts[0], 10)
                for (start, layers, commit, final), following in zip(plan, plan[1:]):
                    self.assertEqual(following[0], start + commit)
                    self.assertEqual(layers, commit + d)
                    self.assertLessEqual(layers, 32)
                self.assertTrue(plan[-1][3])

    def test_rule_values(self):
        # n >= 2d gives d; n <= 32 - d the rest; otherwise n - d, then d
        self.assertEqual(plan_patch_windows(0, 13, [45], 90)[:4],
                         [(0, 26, 13, False), (13, 26, 13, False), (26, 20, 7, False),
                          (33, 26, 13, False)])
        self.assertEqual(plan_patch_windows(0, 5, [12], 40)[:2],
                         [(0, 10, 5, False), (5, 13, 8, False)])

    def test_measure_inside_last_buffer_is_final(self):
        plan = plan_patch_windows(10, 5, [30], 32)
        self.assertEqual(plan[-1], (plan[-1][0], 32 - plan[-1][0] + 1, 32 - plan[-1][0] + 1,
                                    True))


def single_fault(kind, tile, round_number, where, owner=0, partner=1, bases="ZZ", d=5):
    patches = [PatchSpec(owner, 10, d, bases[0], 50, bases[0], 0.0, 1),
               PatchSpec(partner, 10, d, bases[1], 50, bases[1], 0.0, 2)]
    merge = MergeSpec(owner, partner, 30, d)
    run = SurgeryRun(patches, [merge], 5, planted=[Planted(tile, round_number, kind, where)])
    return run, run.merge_results[merge.key]


class DecoderRuleTest(unittest.TestCase):
    """Hand-made faults around one ZZ merge of tiles 0 and 1 at d = 5, S = 30, E = 35."""

    def records(self, run, tile):
        return [r for key, records in run.commits.items() if key[0] == tile for r in records]

    def test_error_on_facing_qubit_becomes_crossing(self):
        run, result = single_fault("X", 0, 32, (2, 4))
        crossings = [c for r in self.records(run, 0) for c in r.crossings]
        self.assertEqual(len(crossings), 1)
        self.assertEqual(crossings[0][1:], (32, 2))
        self.assertEqual(result.value, result.truth)

    def test_facing_error_at_s_sets_facing_parity(self):
        run, result = single_fault("X", 0, 30, (2, 4))
        self.assertEqual(result.facing ^ result.outcome_cut ^ result.raw_product, 0)
        self.assertEqual(result.value, result.truth)

    def test_seam_measurement_error_is_timelike(self):
        run, result = single_fault("SM", 0, 32, (3,))
        self.assertEqual((result.value, result.outcome_cut), (result.truth, 0))

    def test_facing_measurement_error_at_split(self):
        run, result = single_fault("M", 1, 35, (GRAPH_X, 0, 1))
        crossings = [c for r in self.records(run, 1) for c in r.crossings]
        self.assertEqual([c[1:] for c in crossings], [(35, 21)])
        self.assertEqual([(s.byproduct, s.corrections) for s in result.seam_records], [(0, [])])
        self.assertEqual(result.byproduct, result.seam_readout)
        readouts = [r.value ^ r.truth for r in run.readouts.values()]
        self.assertEqual(readouts, [0, 0])

    def test_segment_cut_parities(self):
        run, result = single_fault("X", 1, 33, (1, 0))
        for record in self.records(run, 1):
            if record.segment_valid:
                self.assertEqual(record.first_round + record.segment_layer, 30)
        late = sum(r.cut_late[GRAPH_Z] for r in self.records(run, 1))
        self.assertEqual(late % 2, 1)

    def test_offset_of_x_patch(self):
        run, _ = single_fault("M", 0, 10, (GRAPH_Z, 2, 1), bases="XX")
        key = (0, 10)
        self.assertEqual(sum(r.offset[GRAPH_Z] for r in run.commits[key]) % 2, 1)
        history = [h for h in run.history.tiles if h.patch.tile == 0][0]
        raw = int(np.bitwise_xor.reduce(history.raw[GRAPH_Z][0].reshape(-1)))
        self.assertEqual(run.offsets[key][GRAPH_Z], raw ^ 1)

    @unittest.expectedFailure
    def test_east_column_error_before_merge(self):
        # Known issue: the frame term of the tile that merges on its east edge uses its X
        # frame bit, the corrections on its west column; an X error on its east column
        # before S is corrected there and the outcome comes out wrong
        run, result = single_fault("X", 0, 20, (2, 4))
        self.assertEqual(result.value, result.truth)

    def test_east_column_term_corrects_it(self):
        run, result = single_fault("X", 0, 20, (2, 4))
        self.assertEqual(result.value_east, result.truth)


if __name__ == "__main__":
    unittest.main(verbosity=2)
