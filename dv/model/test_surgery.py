#!/usr/bin/env python3
# Merge model tests

import os
import unittest

# Keep BLAS to one thread: the small products of the model only lose time to thread
# start-up, which grows to minutes on a loaded machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

from builder import TAG_ERASED, TAG_READOUT, lost_pair_tag, tag_absent, tag_bottom, tag_top
from circuit import CircuitCheck, framed_outcome, tile_frame_through
from decoder import plan_windows
from lattice import (EDGE_TU, FAR_OPEN_TOP, FAR_SEAM, GRAPH_X, GRAPH_Z, NUM_GRAPHS, Lattice)
from surgery import (REBUILD_BEFORE, REBUILD_HEADER, REBUILD_PAIR, REBUILD_PAYLOAD,
                     MergeGraphDecoder, MergeSpec, PatchSpec,
                     Planted, Rebuild, SeamGeometry,
                     SurgeryRun, plan_patch_windows)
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

    def test_east_column_error_before_merge(self):
        # The tile that merges on its east edge takes its east X frame bit and its Z offset
        run, result = single_fault("X", 0, 20, (2, 4))
        self.assertEqual(result.value, result.truth)
        commits = [r for r in self.records(run, 0) if r.first_round <= 20 <= r.last_round]
        self.assertEqual([r.cut_high[GRAPH_Z] for r in commits], [1])

    def test_high_cut_parities_split_at_s(self):
        run, result = single_fault("X", 0, 33, (1, 4))
        for record in self.records(run, 0):
            if record.segment_valid:
                self.assertEqual(record.cut_high[GRAPH_Z], 0)
        late = sum(r.cut_high_late[GRAPH_Z] for r in self.records(run, 0))
        self.assertEqual(late % 2, 1)
        self.assertEqual(len(self.records(run, 0)[0].fields()), 16)

    def test_open_top_into_seam_row_is_seam_edge(self):
        # Window 10..15 of tile 0 ends at S - 1 = 15: its facing-row TU edges reach the seam
        d = 3
        patches = [PatchSpec(0, 10, d, "X", 40, "X", 0.0, 1),
                   PatchSpec(1, 10, d, "X", 40, "X", 0.0, 2)]
        merge = MergeSpec(0, 1, 16, d)
        run = SurgeryRun(patches, [merge], 1)
        rows = run.rows[(0, 10)]
        self.assertEqual(run.windows[(0, 10)][0], (10, 6, 3, False))
        window = rows.window(10, 6, 3, False, None)
        decoder = MergeGraphDecoder(window, GRAPH_X, 0, rows.merges)
        lattice = rows.lattice
        for hcol in range(lattice.hcols):
            node = 5 * decoder.layer_nodes + lattice.node_index(d, hcol)
            up = [edge for edge in decoder.incident(node) if edge[0] == EDGE_TU]
            self.assertEqual([edge[1] for edge in up], [FAR_SEAM])
            self.assertEqual(decoder.info[up[0][3]][1][1], 16)
        inner = 5 * decoder.layer_nodes + lattice.node_index(d - 1, 0)
        up = [edge for edge in decoder.incident(inner) if edge[0] == EDGE_TU]
        self.assertEqual([edge[1] for edge in up], [FAR_OPEN_TOP])


class SplitOfOtherTypeTest(unittest.TestCase):
    """A tile merged on its south edge after a ZZ split, or on its east edge after an XX
    split: the first split closes the tile's facing stabilizers of the other graph with the
    seam readouts, and the offset and the south Z or east X frame bit must follow."""

    ORDERS = {
        # ZZ of tiles 1 and 2 (tile 1's east edge), then XX of 1 and 5 (its south edge)
        "ZZ then XX": ((1, "X", "X"), (2, "X", "Z"), (5, "Z", "X"), (1, 2), (1, 5)),
        # XX of tiles 1 and 5 (tile 1's south edge), then ZZ of 1 and 2 (its east edge)
        "XX then ZZ": ((1, "Z", "Z"), (5, "Z", "X"), (2, "X", "Z"), (1, 5), (1, 2)),
    }

    def run_order(self, order, d, seed=3, planted=(), p=0.0):
        tiles = self.ORDERS[order]
        first, second = tiles[3], tiles[4]
        patches = [PatchSpec(tile, 10, d, alloc, 60, measure, p, 1 + index)
                   for index, (tile, alloc, measure) in enumerate(tiles[:3])]
        merges = [MergeSpec(*first, 20, d), MergeSpec(*second, 35, d)]
        run = SurgeryRun(patches, merges, seed, planted=planted)
        return run, merges

    def known(self, d, order):
        """KNOWN_FAULTS of the first merge, moved to its tiles and to S = 20."""
        kind = order[:2]
        tiles = {0: 1, 1: 2} if kind == "ZZ" else {1: 1, 5: 5}
        return {(tiles[tile], fault, where, r + 6)
                for tile, fault, where, r in KNOWN_FAULTS.get((d, kind), set())}

    def problems(self, run, merges, check):
        """What differs from the circuit: the outcomes in the frame with the byproducts, the
        byproduct of the first split, and the readouts."""
        problems = []
        for index, merge in enumerate(merges):
            if run.merge_results[merge.key].value != framed_outcome(check, merge.key):
                problems.append(f"outcome {index + 1}")
        key = merges[0].key
        needed = check.preserved_after[key] ^ check.preserved_before[key]
        if run.merge_results[key].byproduct != needed ^ first_split_frames(run, merges[0]):
            problems.append("byproduct 1")
        if any(r.value != r.truth for r in run.readouts.values()):
            problems.append("readout")
        return problems

    def test_noiseless(self):
        for order in self.ORDERS:
            for d in (3, 5):
                for seed in range(6):
                    with self.subTest(order=order, d=d, seed=seed):
                        run, merges = self.run_order(order, d, seed)
                        check = CircuitCheck(run)
                        self.assertEqual(self.problems(run, merges, check), [])
                        for merge in merges:
                            result = run.merge_results[merge.key]
                            self.assertEqual(result.value, result.truth)

    def test_single_faults_at_the_first_split(self):
        # Every single fault in rounds E - 1 to E + 1 of the first merge; only the decoder
        # ties of KNOWN_FAULTS may differ, as their tile frames are wrong already
        for order in self.ORDERS:
            for d in ((3, 5) if FULL else (3,)):
                with self.subTest(order=order, d=d):
                    owner, partner = self.ORDERS[order][3]
                    end = 20 + d
                    count = 0
                    wrong = {}
                    for plant in merge_faults(d, owner, partner, 20, end,
                                              (end - 1, end, end + 1)):
                        count += 1
                        run, merges = self.run_order(order, d, planted=[plant])
                        problems = self.problems(run, merges, CircuitCheck(run, [plant]))
                        if problems:
                            wrong[(plant.tile, plant.kind, plant.where, plant.round)] = problems
                    print(f"\n{order} d = {d}: {count} single faults at the first split, "
                          f"{len(wrong)} differ from the circuit", flush=True)
                    self.assertGreater(count, 0)
                    self.assertEqual(set(wrong), self.known(d, order) & set(wrong))
                    self.assertFalse(any("outcome 1" in p for p in wrong.values()))

    def test_noisy(self):
        # Circuit-level noise at p = 0.1 %, against the ideal values of the run's history
        for order in self.ORDERS:
            for d in (3, 5):
                for seed in range(4):
                    with self.subTest(order=order, d=d, seed=seed):
                        run, merges = self.run_order(order, d, seed, p=0.001)
                        for merge in merges:
                            result = run.merge_results[merge.key]
                            self.assertEqual(result.value, result.truth)
                        for readout in run.readouts.values():
                            self.assertEqual(readout.value, readout.truth)


def first_split_frames(run, merge):
    """Frame bits of both tiles through E that the byproduct is measured against."""
    tiles = 0
    for tile in (merge.owner, merge.partner):
        z, x = tile_frame_through(run, tile, merge.end)
        tiles ^= x if merge.vertical else z
    return tiles


class ErasedAllocationTest(unittest.TestCase):
    """Round A of an X tile erased, then a ZZ merge on its east edge."""

    def run_merge(self, seed):
        d = 3
        patches = [PatchSpec(0, 10, d, "X", 40, "X", 0.0, 1),
                   PatchSpec(1, 10, d, "Z", 40, "Z", 0.0, 2)]
        merge = MergeSpec(0, 1, 20, d)
        run = SurgeryRun(patches, [merge], seed, dropped=[(0, 10)])
        return run, merge

    def test_bottom_boundary_moves_to_a_plus_2(self):
        run, _ = self.run_merge(1)
        rows = run.rows[(0, 10)]
        tags = [int(tag) for tag in rows.tags[:3]]
        self.assertTrue(tags[0] & TAG_ERASED)
        self.assertEqual([bool(tag & tag_absent(GRAPH_Z)) for tag in tags], [True, True, False])
        self.assertEqual([bool(tag & tag_bottom(GRAPH_Z)) for tag in tags],
                         [False, False, True])
        self.assertFalse(rows.det(GRAPH_Z, 11).any())

    def test_offset_and_outcome(self):
        for seed in range(6):
            run, merge = self.run_merge(seed)
            history = [h for h in run.history.tiles if h.patch.tile == 0][0]
            raw = int(np.bitwise_xor.reduce(history.raw[GRAPH_Z][1].reshape(-1)))
            self.assertEqual(run.offsets[(0, 10)][GRAPH_Z], raw)
            result = run.merge_results[merge.key]
            check = CircuitCheck(run)
            self.assertEqual(result.value, check.outcome[merge.key])
            self.assertEqual(result.value, result.truth)
            self.assertEqual(result.untrusted, 0)


class ErasedAllocationRoundsTest(unittest.TestCase):
    """Rounds A to F - 1 of an X tile erased before a ZZ merge on its east edge at S = 20."""

    def run_merge(self, seed, stop):
        d = 3
        patches = [PatchSpec(0, 10, d, "X", 40, "X", 0.0, 1),
                   PatchSpec(1, 10, d, "Z", 40, "Z", 0.0, 2)]
        merge = MergeSpec(0, 1, 20, d)
        run = SurgeryRun(patches, [merge], seed, dropped=[(0, r) for r in range(10, stop)])
        return run, merge

    def test_event_at_the_first_round_that_arrived(self):
        for seed in range(4):
            run, merge = self.run_merge(seed, 14)
            event = run.alloc_event[(0, 10)]
            self.assertEqual((event.sent_round, event.product_round, event.erased),
                             (14, 14, False))
            history = [h for h in run.history.tiles if h.patch.tile == 0][0]
            raw = int(np.bitwise_xor.reduce(history.raw[GRAPH_Z][4].reshape(-1)))
            self.assertEqual(run.offsets[(0, 10)][GRAPH_Z], raw)
            rows = run.rows[(0, 10)]
            bottom = [bool(tag & tag_bottom(GRAPH_Z)) for tag in rows.tags[:6]]
            self.assertEqual(bottom, [False] * 5 + [True])
            result = run.merge_results[merge.key]
            self.assertEqual(result.value, CircuitCheck(run).outcome[merge.key])
            self.assertEqual(result.value, result.truth)
            self.assertEqual(result.untrusted, 0)
            self.assertEqual(run.readouts[(0, 10)].untrusted, 0)

    def test_every_round_before_the_merge_erased(self):
        run, merge = self.run_merge(0, 20)
        event = run.alloc_event[(0, 10)]
        self.assertEqual((event.sent_round, event.erased), (20, True))
        self.assertEqual(run.merge_results[merge.key].untrusted, 1)
        self.assertEqual(run.readouts[(0, 10)].untrusted, 1)
        self.assertEqual(run.readouts[(1, 10)].untrusted, 0)
        flags = [state.untrusted for state in run.frame_states[(0, 10)]]
        self.assertEqual(flags, sorted(flags))
        self.assertEqual(flags[-1], 1)
        self.assertFalse(any(state.untrusted for state in run.frame_states[(1, 10)]))


class RebuildLimitTest(unittest.TestCase):
    """A d = 5 tile whose window 15..24 is rebuilt, meeting a lost raw word."""

    def run_tile(self, rebuilds=()):
        patch = PatchSpec(0, 10, 5, "Z", 50, "Z", 0.01, 3)
        return SurgeryRun([patch], [], 1, rebuilds=rebuilds)

    def window_rows(self, run):
        return run._rebuilt_rows(run.history.tiles[0], run.rows[(0, 10)], run.windows[(0, 10)])

    def test_lost_header_erases_the_round_from_the_window_on(self):
        plain = self.run_tile()
        rebuilt = self.run_tile([Rebuild(0, 15, REBUILD_HEADER, 20)])
        start, rows = self.window_rows(rebuilt)
        self.assertEqual(start, 15)
        self.assertTrue(rows.erased(20))
        self.assertFalse(plain.rows[(0, 10)].erased(20))
        history = rebuilt.history.tiles[0]
        for g in range(NUM_GRAPHS):
            self.assertFalse(rows.det(g, 20).any())
            expected = history.raw[g][11] ^ history.raw[g][9]
            self.assertTrue((rows.det(g, 21) == expected).all())
        # Windows before the rebuilt one keep the rows they were decoded with
        before = [r.fields() for r in plain.commits[(0, 10)] if r.first_round < 15]
        self.assertEqual(before, [r.fields() for r in rebuilt.commits[(0, 10)]
                                  if r.first_round < 15])

    def test_lost_row_before_the_window(self):
        plain = self.run_tile()
        rebuilt = self.run_tile([Rebuild(0, 15, REBUILD_BEFORE, 14)])
        start, rows = self.window_rows(rebuilt)
        self.assertTrue(rows.erased(15))
        for g in range(NUM_GRAPHS):
            self.assertFalse(rows.det(g, 15).any())
            self.assertTrue((rows.det(g, 16) == plain.rows[(0, 10)].det(g, 16)).all())
        self.assertFalse(plain.rows[(0, 10)].erased(15))

    def test_lost_readout_header_erases_the_readout(self):
        plain = self.run_tile()
        final = plain.windows[(0, 10)][-1]
        self.assertEqual(final[0] + final[1] - 1, 50)
        rebuilt = self.run_tile([Rebuild(0, final[0], REBUILD_HEADER, 50)])
        start, rows = self.window_rows(rebuilt)
        self.assertEqual(start, final[0])
        self.assertTrue(rows.erased(50))
        self.assertFalse(plain.rows[(0, 10)].erased(50))
        for g in range(NUM_GRAPHS):
            self.assertFalse(rows.det(g, 50).any())
        readout = rebuilt.readouts[(0, 10)]
        self.assertFalse(plain.readouts[(0, 10)].erased)
        self.assertTrue(readout.erased)
        self.assertEqual((readout.value, readout.untrusted), (0, 1))
        # Windows before the rebuilt one keep the rows they were decoded with
        before = [r.fields() for r in plain.commits[(0, 10)] if r.first_round < start]
        self.assertEqual(before, [r.fields() for r in rebuilt.commits[(0, 10)]
                                  if r.first_round < start])

    def test_lost_pair_tag_follows_the_round_before(self):
        self.assertEqual(lost_pair_tag(0), TAG_ERASED)
        self.assertEqual(lost_pair_tag(TAG_ERASED), TAG_ERASED)
        self.assertEqual(lost_pair_tag(tag_absent(GRAPH_X) | tag_bottom(GRAPH_Z)),
                         TAG_ERASED | tag_absent(GRAPH_X))
        self.assertEqual(lost_pair_tag(tag_top(GRAPH_X)),
                         TAG_ERASED | TAG_READOUT | tag_absent(GRAPH_X))
        self.assertEqual(lost_pair_tag(TAG_READOUT | tag_absent(GRAPH_Z)),
                         TAG_ERASED | tag_absent(GRAPH_Z))

    def test_lost_pair_inside_the_window_matches_a_lost_raw_header(self):
        header = self.run_tile([Rebuild(0, 15, REBUILD_HEADER, 20)])
        pair = self.run_tile([Rebuild(0, 15, REBUILD_PAIR, 20)])
        start, rows = self.window_rows(pair)
        self.assertEqual(start, 15)
        self.assertTrue(rows.erased(20))
        self.assertEqual(int(rows.tags[20 - rows.first_round]), TAG_ERASED)
        self.assertEqual([r.fields() for r in header.commits[(0, 10)]],
                         [r.fields() for r in pair.commits[(0, 10)]])

    def test_lost_pair_at_the_readout_round(self):
        plain = self.run_tile()
        final = plain.windows[(0, 10)][-1]
        pair = self.run_tile([Rebuild(0, final[0], REBUILD_PAIR, 50)])
        start, rows = self.window_rows(pair)
        t = 50 - rows.first_round
        self.assertEqual(int(rows.tags[t]), TAG_ERASED | TAG_READOUT | tag_absent(GRAPH_X))
        readout = pair.readouts[(0, 10)]
        self.assertTrue(readout.erased)
        self.assertEqual((readout.value, readout.untrusted), (0, 1))

    def test_lost_pair_in_a_merge_is_refused(self):
        patches = [PatchSpec(tile, 10, 5, "Z", 60, "Z", 0.01, 3 + tile) for tile in (0, 1)]
        merge = MergeSpec(0, 1, 30, 5)
        plain = SurgeryRun(patches, [merge], 1)
        start = [w[0] for w in plain.windows[(0, 10)] if w[0] <= 30 < w[0] + w[1]][0]
        with self.assertRaises(NotImplementedError):
            SurgeryRun(patches, [merge], 1, rebuilds=[Rebuild(0, start, REBUILD_PAIR, 30)])

    def test_seam_rebuild_erases_s_in_the_partner_rows(self):
        patches = [PatchSpec(tile, 10 + tile, 5, "Z", 55 + tile, "Z", 0.004, 7 + tile)
                   for tile in (0, 1)]
        merge = MergeSpec(0, 1, 30, 5)
        plain = SurgeryRun(patches, [merge], 1)
        pair = SurgeryRun(patches, [merge], 1,
                          rebuilds=[Rebuild(1, 30, REBUILD_PAIR, 30, seam=True)])
        self.assertEqual({key: [r.fields() for r in records]
                          for key, records in plain.commits.items()},
                         {key: [r.fields() for r in records]
                          for key, records in pair.commits.items()})
        self.assertFalse(pair.rows[(1, 11)].erased(30))

        # Rebuild the rows as the seam window reads them
        rows = pair._seam_rebuilt_rows(merge, 1, pair.rows[(1, 11)])
        t = 30 - rows.first_round
        self.assertTrue(rows.erased(30))
        self.assertEqual(int(rows.tags[t]) & ~TAG_ERASED, int(plain.rows[(1, 11)].tags[t]))
        for g in range(NUM_GRAPHS):
            self.assertFalse(rows.det(g, 30).any())

        # Check the seam product of 0 after the owner's seam-start event is sent again
        flip = [Planted(0, 30, "SM", (2,))]
        self.assertEqual(SurgeryRun(patches, [merge], 1, planted=flip)
                         .merge_results[merge.key].raw_product, 1)
        owner = SurgeryRun(patches, [merge], 1, planted=flip,
                           rebuilds=[Rebuild(0, 30, REBUILD_PAIR, 30, seam=True)])
        self.assertTrue(owner.seam_owner_rows[merge.key].erased(30))
        self.assertFalse(owner.rows[(0, 10)].erased(30))
        self.assertEqual(owner.merge_results[merge.key].raw_product, 0)
        with self.assertRaises(NotImplementedError):
            SurgeryRun(patches, [merge], 1,
                       rebuilds=[Rebuild(1, 30, REBUILD_PAIR, 31, seam=True)])

    def test_lost_pair_at_a_moves_the_first_round(self):
        plain = self.run_tile()
        pair = self.run_tile([Rebuild(0, 10, REBUILD_PAIR, 10)])
        start, rows = self.window_rows(pair)
        self.assertEqual(start, 10)
        self.assertEqual([int(tag) for tag in rows.tags[:4]],
                         [TAG_ERASED | tag_absent(GRAPH_X), tag_absent(GRAPH_X),
                          tag_bottom(GRAPH_X), 0])
        self.assertEqual([int(tag) for tag in plain.rows[(0, 10)].tags[:3]],
                         [tag_absent(GRAPH_X), tag_bottom(GRAPH_X), 0])
        self.assertFalse(rows.det(GRAPH_X, 11).any())
        event = pair.alloc_event[(0, 10)]
        self.assertEqual((event.product_round, event.erased), (11, False))
        self.assertEqual(plain.alloc_event[(0, 10)].product_round, 10)

        # Form the X-graph offset from the products of A + 1 and the bottom flips
        history = pair.history.tiles[0]
        offset = int(np.bitwise_xor.reduce(history.raw[GRAPH_X][1].reshape(-1)))
        for record in pair.commits[(0, 10)]:
            offset ^= record.offset[GRAPH_X]
        self.assertEqual(pair.offsets[(0, 10)][GRAPH_X], offset)

    def test_lost_last_round_of_an_erased_first_window(self):
        patch = PatchSpec(0, 10, 5, "Z", 50, "Z", 0.01, 3)
        plain = SurgeryRun([patch], [], 1)
        first = plain.windows[(0, 10)][0]
        last = first[0] + first[1] - 1
        dropped = [(0, r) for r in range(10, last)]
        before = SurgeryRun([patch], [], 1, dropped=dropped)
        self.assertEqual(before.alloc_event[(0, 10)].product_round, last)
        after = SurgeryRun([patch], [], 1, dropped=dropped,
                           rebuilds=[Rebuild(0, 10, REBUILD_PAYLOAD, last)])
        event = after.alloc_event[(0, 10)]
        self.assertTrue(event.erased)
        self.assertEqual(after.offsets[(0, 10)][GRAPH_X],
                         np.bitwise_xor.reduce([r.offset[GRAPH_X]
                                                for r in after.commits[(0, 10)]]))
        start, rows = self.window_rows(after)
        self.assertTrue(all(rows.erased(r) for r in range(10, last + 1)))
        self.assertFalse(rows.erased(last + 1))
        self.assertEqual(int(rows.tags[last + 1 - 10]),
                         int(before.rows[(0, 10)].tags[last + 1 - 10]))
        states = after.frame_states[(0, 10)]
        self.assertEqual(states[1].through, 9)
        self.assertEqual(states[1].untrusted, 1)
        self.assertEqual(after.readouts[(0, 10)].untrusted, 1)

    def test_unmodelled_rebuilds_are_refused(self):
        with self.assertRaises(NotImplementedError):
            self.run_tile([Rebuild(0, 10, REBUILD_HEADER, 12)])
        with self.assertRaises(NotImplementedError):
            self.run_tile([Rebuild(0, 15, REBUILD_BEFORE, 13)])
        with self.assertRaises(NotImplementedError):
            self.run_tile([Rebuild(0, 10, REBUILD_PAIR, 12)])


class AbortTest(unittest.TestCase):
    """Windows aborted by a hard deadline of one round around a merge of d = 5."""

    def run_pair(self, allocs, start, pulses, planted=()):
        d = 5
        patches = [PatchSpec(tile, alloc, d, "X", start + d + 24 + tile, "X", 0.0, 1 + tile)
                   for tile, alloc in zip((0, 1), allocs)]
        merge = MergeSpec(0, 1, start, d)
        run = SurgeryRun(patches, [merge], 4, planted=planted, deadline_pulses=pulses)
        return run, run.merge_results[merge.key]

    def test_tile_window_in_merge_taints_both_tiles(self):
        run, result = self.run_pair((10, 12), 40, [(45, 47)],
                                    [Planted(0, 39, "M", (GRAPH_X, 5, 1))])
        aborted = [(key[0], r.first_round) for key, records in run.commits.items()
                   for r in records if r.aborted]
        self.assertEqual(aborted, [(0, 35)])
        self.assertFalse(any(r.aborted for r in result.seam_records))
        self.assertEqual(result.untrusted, 1)
        states = run.frame_states[(1, 12)]
        flags = [(s.through, s.untrusted) for s in states]
        self.assertIn((36, 0), flags)
        self.assertEqual(flags[flags.index((36, 0)) + 1], (36, 1))
        self.assertTrue(all(s.untrusted for s in states if s.through > 36))
        self.assertTrue(run.readouts[(0, 10)].untrusted and run.readouts[(1, 12)].untrusted)

    def test_lost_crossing_stays_out_of_the_seam_store(self):
        planted = [Planted(0, 39, "M", (GRAPH_X, 5, 1))]
        kept, _ = self.run_pair((10, 12), 40, [], planted)
        lost, _ = self.run_pair((10, 12), 40, [(45, 47)], planted)
        self.assertNotEqual(kept.store, lost.store)
        self.assertEqual(sum(len(r.crossings) for r in lost.commits[(0, 10)]), 0)

    def test_seam_window_aborted_with_the_windows_that_commit_e(self):
        run, result = self.run_pair((10, 11), 30, [(41, 43)])
        aborted = sorted((key[0], r.first_round) for key, records in run.commits.items()
                         for r in records if r.aborted)
        self.assertEqual([r.first_round + r.layers - 1 for key, records in run.commits.items()
                          for r in records if r.aborted], [40, 40])
        self.assertEqual(len(aborted), 2)
        self.assertTrue(result.seam_aborted)
        self.assertEqual((result.byproduct, result.outcome_cut, result.untrusted), (0, 0, 1))

    def test_abort_after_the_outcome_leaves_it_trusted(self):
        run, result = self.run_pair((10, 12), 40, [(56, 58)])
        aborted = [r.first_round + r.layers - 1 for records in run.commits.values()
                   for r in records if r.aborted]
        self.assertEqual(aborted, [55, 55])
        self.assertEqual(result.formed, 50)
        self.assertEqual(result.untrusted, 0)
        self.assertEqual(result.value, result.truth)
        self.assertTrue(all(r.untrusted for r in run.readouts.values()))


# Single faults around one merge, checked against the circuit

FULL = os.environ.get("PSC_MODEL_FULL") == "1"

# Faults whose frames differ from the simulated truth in the strict check below, found by
# the sweep. None is a decoding error, as test_seam_replay shows: an X error next to the
# seam of an XX merge leaves X_L X_L in both frames, a stabilizer of the logical state that
# flips both readouts, and a Z error at E + 1 next to the seam enters the frame through E,
# where it is applied between the same two rounds of measurements.
KNOWN_FAULTS = {
    (3, "ZZ"): {(0, "Z", (0, 2), 18)},
    (5, "ZZ"): {(0, "Z", (0, 4), 20)},
    (3, "XX"): {(5, "M", (0, 0, 0), 13)} | {(5, "X", (0, 0), r) for r in range(14, 19)},
    (5, "XX"): {(5, "M", (0, 0, 0), 13)} | {(5, "X", (0, 0), r) for r in (14, 15, 18, 19, 20)},
}


def merge_faults(d, owner, partner, start, end, rounds):
    """Every single data and measurement fault of both tiles and the seam in the rounds."""
    lattice = Lattice(d)
    for r in rounds:
        for tile in (owner, partner):
            for i in range(d):
                for j in range(d):
                    for kind in "XZ":
                        yield Planted(tile, r, kind, (i, j))
            for g in (GRAPH_Z, GRAPH_X):
                for row, hcol in lattice.nodes():
                    yield Planted(tile, r, "M", (g, row, hcol))
        if start <= r <= end:
            for q in range(d):
                for kind in ("SX", "SZ"):
                    yield Planted(owner, r, kind, (q,))
        if start <= r < end:
            for k in range(d + 1):
                yield Planted(owner, r, "SM", (k,))


def fault_run(d, owner, partner, bases, planted, start=14):
    """A merge of length d from S = start; the patches are read out 2d + 3 rounds after E, so
    that a tile window ends at E."""
    end = start + d
    measure = end + 2 * d + 3
    patches = [PatchSpec(owner, 10, d, bases[0], measure, bases[0], 0.0, 1),
               PatchSpec(partner, 10, d, bases[1], measure, bases[1], 0.0, 2)]
    merge = MergeSpec(owner, partner, start, d)
    run = SurgeryRun(patches, [merge], 3, planted=planted)
    return run, merge, CircuitCheck(run, planted)


def fault_problems(run, merge, check):
    """What differs from the circuit: the outcome, the byproduct that corrects the preserved
    joint logical at E together with both tiles' windows through E, and the readouts."""
    result = run.merge_results[merge.key]
    problems = []
    if result.value != check.outcome[merge.key]:
        problems.append("outcome")
    tiles = 0
    for tile in (merge.owner, merge.partner):
        z, x = tile_frame_through(run, tile, merge.end)
        tiles ^= x if merge.vertical else z
    needed = (check.preserved_after[merge.key] ^ check.preserved_before[merge.key]) ^ tiles
    if result.byproduct != needed:
        problems.append("byproduct")
    if any(readout.value != readout.truth for readout in run.readouts.values()):
        problems.append("readout")
    return problems


class SingleFaultTest(unittest.TestCase):
    """Every single fault in rounds S - 1, S, S + 1, E - 1, E and E + 1 of a ZZ merge of two X
    patches (tiles 0 and 1) and an XX merge of two Z patches (tiles 1 and 5), decoded with
    the windows of the model and replayed through the circuit. Outside PSC_MODEL_FULL=1
    only rounds S and E at d = 3 run."""

    CASES = (("ZZ", 0, 1, "XX"), ("XX", 1, 5, "ZZ"))

    def sweep(self, d, kind, owner, partner, bases):
        start = 14
        end = start + d
        rounds = (start - 1, start, start + 1, end - 1, end, end + 1) if FULL else (start, end)
        found = {}
        count = 0
        for plant in merge_faults(d, owner, partner, start, end, rounds):
            count += 1
            run, merge, check = fault_run(d, owner, partner, bases, [plant], start)
            problems = fault_problems(run, merge, check)
            if problems:
                found[(plant.tile, plant.kind, plant.where, plant.round)] = problems
        known = {fault for fault in KNOWN_FAULTS.get((d, kind), set())
                 if fault[3] in rounds}
        print(f"\nsingle faults d = {d} {kind}: {count} faults, {len(found)} differ from the "
              f"circuit, {len(known)} known", flush=True)
        return found, known, count

    def test_faults(self):
        for d in ((3, 5) if FULL else (3,)):
            for kind, owner, partner, bases in self.CASES:
                with self.subTest(d=d, kind=kind):
                    found, known, count = self.sweep(d, kind, owner, partner, bases)
                    self.assertGreater(count, 0)
                    unknown = {fault: problems for fault, problems in found.items()
                               if fault not in known}
                    self.assertEqual(unknown, {})
                    self.assertFalse(any("outcome" in p for p in found.values()))


class SeamCarryTest(unittest.TestCase):
    """Sliding seam windows of a ZZ merge of 20 rounds at d = 3 from S = 9."""

    def test_measurement_error_at_commit_boundary_carries(self):
        d = 3
        patches = [PatchSpec(0, 6, d, "X", 31, "Z", 0.0, 1),
                   PatchSpec(1, 6, d, "X", 31, "Z", 0.0, 2)]
        merge = MergeSpec(0, 1, 9, 20)
        run = SurgeryRun(patches, [merge], 5, planted=[Planted(0, 11, "SM", (1,))])
        result = run.merge_results[merge.key]
        records = result.seam_records
        self.assertEqual([r.first_round for r in records], [9, 12, 15, 18, 21, 24])

        # Check that the timelike flip of round 11 carries into window 12 only
        carried = [[int(r.carry_out[g].any()) for g in (GRAPH_Z, GRAPH_X)] for r in records]
        self.assertEqual(carried, [[1, 0]] + [[0, 0]] * 5)
        self.assertEqual(list(records[0].carry_out[GRAPH_Z]), [0, 1, 0, 0])
        for before, after in zip(records, records[1:]):
            for g in (GRAPH_Z, GRAPH_X):
                self.assertEqual(list(after.carry_in[g]), list(before.carry_out[g]))
        self.assertEqual(records[1].corrections, [])
        self.assertEqual(result.value, result.truth)


if __name__ == "__main__":
    unittest.main(verbosity=2)
