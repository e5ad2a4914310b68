#!/usr/bin/env python3
# Reference model tests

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

import check_lattice
from builder import (TAG_ERASED, TAG_READOUT, build, tag_absent, tag_bottom,
                     tag_top, unpack_row)
from decoder import Window, decode_tile, decode_whole, decode_window, plan_windows
from lattice import (BOUNDARY_KINDS, EDGE_DL, EDGE_DR, EDGE_TD, EDGE_TU, EDGE_UL, EDGE_UR,
                     FAR_BOUNDARY_HIGH, FAR_BOUNDARY_LOW, FAR_NODE, FAR_NONE, FAR_OPEN_TOP,
                     FAR_TIME_BOUNDARY, GRAPH_X, GRAPH_Z, MAX_DISTANCE, MIN_DISTANCE,
                     NUM_GRAPHS, Lattice, node_address)
from noise import NoiseSample, sample

HERE = os.path.dirname(os.path.abspath(__file__))


def empty_window(lattice, layers=6, commit=3, final=False, tags=None):
    det = [np.zeros((layers, lattice.rows, lattice.hcols), dtype=np.uint8)
           for _ in range(NUM_GRAPHS)]
    erasure = np.zeros((layers, lattice.distance, lattice.distance), dtype=bool)
    if tags is None:
        tags = [0] * layers
    return Window(lattice, det, erasure, tags, commit, final)


def set_defects(window, g, addresses):
    for address in addresses:
        layer, row, hcol = address >> 7, (address >> 3) & 15, address & 7
        window.det[g][layer, row, hcol] ^= 1


class LatticeTest(unittest.TestCase):

    def test_all_distances(self):
        for distance in range(MIN_DISTANCE, MAX_DISTANCE + 1, 2):
            with self.subTest(distance=distance):
                self.assertEqual(check_lattice.check_distance(distance), [])

    def test_check_script(self):
        run = subprocess.run([sys.executable, os.path.join(HERE, "check_lattice.py")],
                             capture_output=True, text=True)
        self.assertEqual(run.returncode, 0, run.stdout + run.stderr)

    def test_distance_three_edges(self):
        # Worked by hand from the node and edge tables at d = 3
        lattice = Lattice(3)
        z_row1 = [(e.index, e.kind, e.far_row, e.far_hcol, e.qubit, e.owner)
                  for e in lattice.spatial_edges(GRAPH_Z, 1, 0)]
        self.assertEqual(z_row1, [
            (EDGE_UL, FAR_NODE, 0, 0, (0, 1), 0),
            (EDGE_UR, FAR_BOUNDARY_HIGH, None, None, (0, 2), 1),
            (EDGE_DL, FAR_NODE, 2, 0, (1, 1), 1),
            (EDGE_DR, FAR_BOUNDARY_HIGH, None, None, (1, 2), 1)])
        x_row1 = [(e.index, e.kind, e.far_row, e.far_hcol, e.qubit, e.owner)
                  for e in lattice.spatial_edges(GRAPH_X, 1, 0)]
        self.assertEqual(x_row1, [
            (EDGE_UL, FAR_BOUNDARY_LOW, None, None, (0, 0), 1),
            (EDGE_UR, FAR_NODE, 0, 0, (1, 0), 0),
            (EDGE_DL, FAR_BOUNDARY_LOW, None, None, (0, 1), 1),
            (EDGE_DR, FAR_NODE, 2, 0, (1, 1), 1)])
        self.assertEqual(lattice.node_corner(GRAPH_Z, 3, 0), (3, 2))
        self.assertEqual(lattice.node_corner(GRAPH_X, 0, 0), (2, 0))
        self.assertEqual([e.kind for e in lattice.spatial_edges(GRAPH_Z, 0, 0)],
                         [FAR_NONE, FAR_NONE, FAR_BOUNDARY_LOW, FAR_NODE])


class DecoderHandTest(unittest.TestCase):
    """Windows of 6 layers committing 3 at d = 3 unless said otherwise.

    Node addresses are {layer, row, h}: layer 1 row 1 is 0x088, layer 1 row 2 is 0x090.
    """

    def setUp(self):
        self.lattice = Lattice(3)

    def decode(self, window, g=GRAPH_Z):
        result = decode_window(window)
        corrections = sorted((address, index) for graph, address, index in result.corrections
                             if graph == g)
        return result, corrections

    def test_bulk_data_error(self):
        # X on (1, 1) in layer 1: defects at rows 1 and 2, joined in step 1, root at 0x088
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x088, 0x090])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x088, EDGE_DL)])
        self.assertEqual(result.cut, [0, 0])
        self.assertFalse(result.carry.any())
        self.assertEqual(result.graphs[GRAPH_Z].growth_steps, 1)

    def test_west_boundary(self):
        # X on (1, 0): one defect at 0x090, UL and DL boundary edges grow in step 2, UL is first
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x090])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x090, EDGE_UL)])
        self.assertEqual(result.cut, [1, 0])
        self.assertEqual(result.graphs[GRAPH_Z].growth_steps, 2)

    def test_east_boundary(self):
        # X on (1, 2): defect at 0x088, root UR (qubit (0, 2)), equivalent by the east X corner
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x088])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x088, EDGE_UR)])
        self.assertEqual(result.cut, [0, 0])

    def test_north_boundary(self):
        # Z on (0, 1): X-graph defect at 0x088, root UL (qubit (0, 0)) on the low boundary
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_X, [0x088])
        result, corrections = self.decode(window, GRAPH_X)
        self.assertEqual(corrections, [(0x088, EDGE_UL)])
        self.assertEqual(result.cut, [0, 1])

    def test_south_boundary(self):
        # Z on (2, 1): X-graph defect at 0x090, root UR (qubit (2, 1)) on the high boundary
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_X, [0x090])
        result, corrections = self.decode(window, GRAPH_X)
        self.assertEqual(corrections, [(0x090, EDGE_UR)])
        self.assertEqual(result.cut, [0, 0])

    def test_measurement_error(self):
        # Z row 1 misread in layer 1: defects 0x088 and 0x108 joined by the TU of 0x088
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x088, 0x108])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x088, EDGE_TU)])
        self.assertFalse(result.carry.any())

    def test_chain_across_commit_boundary(self):
        # Misread in layer 2: TU of 0x108 is committed and leads to layer 3, so carry row 1 h 0
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x108, 0x188])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x108, EDGE_TU)])
        expected = np.zeros((2, 4, 1), dtype=np.uint8)
        expected[GRAPH_Z, 1, 0] = 1
        self.assertTrue(np.array_equal(result.carry, expected))

        # The next window starts at the old layer 3, whose defect the carry bit removes
        following = empty_window(self.lattice)
        following.carry_in = result.carry
        set_defects(following, GRAPH_Z, [0x008])
        result, corrections = self.decode(following)
        self.assertEqual(corrections, [])
        self.assertFalse(result.carry.any())

    def test_carry_hex(self):
        # Carry bit of row 1 h 0 is bit 8 of the 112-bit field
        import gen_decoder_vectors
        carry = np.zeros((4, 1), dtype=np.uint8)
        carry[1, 0] = 1
        self.assertEqual(gen_decoder_vectors.carry_hex(carry), "0" * 25 + "100")

    def test_erasure_zero_weight(self):
        # X on erased (2, 0): the DL boundary edge of 0x090 is grown at init, so no growth step
        window = empty_window(self.lattice)
        window.erasure[1, 2, 0] = True
        set_defects(window, GRAPH_Z, [0x090])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x090, EDGE_DL)])
        self.assertEqual(result.cut, [1, 0])
        self.assertEqual(result.graphs[GRAPH_Z].growth_steps, 0)

    def test_erasure_shared_edge(self):
        # Z on erased (1, 1): in the X graph it is DR of row 1, grown at init, so the pair
        # 0x088, 0x090 needs no growth step
        window = empty_window(self.lattice)
        window.erasure[1, 1, 1] = True
        set_defects(window, GRAPH_X, [0x088, 0x090])
        result, corrections = self.decode(window, GRAPH_X)
        self.assertEqual(corrections, [(0x088, EDGE_DR)])
        self.assertEqual(result.graphs[GRAPH_X].growth_steps, 0)

    def test_erased_round(self):
        # Layer 2 erased: its TD and TU weigh zero, so 0x088 and 0x188 are one cluster at init
        tags = [0, 0, TAG_ERASED, 0, 0, 0]
        window = empty_window(self.lattice, tags=tags)
        set_defects(window, GRAPH_Z, [0x088, 0x188])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x088, EDGE_TU), (0x108, EDGE_TU)])
        self.assertEqual(result.graphs[GRAPH_Z].growth_steps, 0)
        self.assertEqual(int(result.carry[GRAPH_Z, 1, 0]), 1)

    def test_peel_order_square(self):
        # Four defects on a square grown in step 1; BFS from 0x088 reaches 0x090 (DL) before
        # 0x108 (TU), so 0x110 hangs below 0x090 and both flips are timelike
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x088, 0x090, 0x108, 0x110])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [(0x088, EDGE_TU), (0x090, EDGE_TU)])

    def test_peel_root_at_boundary_node(self):
        # d = 5, one defect at interior node 0x091: four steps reach the high boundary edges
        # of 0x089 and 0x099; the first in canonical order is UR of 0x089, so the tree is
        # rooted there and flips DL of 0x089 (to 0x091) and its UR boundary edge
        lattice = Lattice(5)
        window = empty_window(lattice)
        set_defects(window, GRAPH_Z, [0x091])
        result = decode_window(window)
        corrections = sorted((a, i) for g, a, i in result.corrections if g == GRAPH_Z)
        self.assertEqual(corrections, [(0x089, EDGE_UR), (0x089, EDGE_DL)])
        self.assertEqual(result.graphs[GRAPH_Z].growth_steps, 4)
        self.assertEqual(result.cut, [0, 0])

    def test_commit_filter(self):
        # A pair in layer 4 lies in the buffer: nothing is committed
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x208, 0x210])
        result, corrections = self.decode(window)
        self.assertEqual(corrections, [])

    def test_open_top(self):
        # A lone defect in the last layer: TU ends on the open top, flipped but not committed
        window = empty_window(self.lattice)
        set_defects(window, GRAPH_Z, [0x280])
        result = decode_window(window)
        self.assertEqual(result.corrections, [])
        final = empty_window(self.lattice, layers=6, commit=6, final=True)
        set_defects(final, GRAPH_Z, [0x280])
        result, corrections = self.decode(final)
        # Row 0 has only DL to the low boundary: TD, DL and DR grow in step 2, root DL
        self.assertEqual(corrections, [(0x280, EDGE_DL)])
        self.assertEqual(result.cut, [1, 0])


class BuilderTest(unittest.TestCase):

    def hand_noise(self, erased_round=None):
        # ALLOC Z at 0, syndrome rounds 0..3, MEASURE Z at 4, d = 3
        lattice = Lattice(3)
        noise = NoiseSample(lattice, 0, "Z", 4, 4)
        z = [[0, 0, 0, 0], [0, 1, 1, 0], [0, 1, 1, 1], [0, 1, 1, 0]]
        x = [[1, 0, 1, 0], [1, 0, 1, 0], [1, 1, 1, 0], [1, 0, 1, 0]]
        noise.raw[GRAPH_Z] = np.array(z, dtype=np.uint8).reshape(4, 4, 1)
        noise.raw[GRAPH_X] = np.array(x, dtype=np.uint8).reshape(4, 4, 1)
        noise.erased = np.zeros(4, dtype=bool)
        if erased_round is not None:
            noise.erased[erased_round] = True
        noise.erasure = np.zeros((5, 3, 3), dtype=bool)
        noise.erasure[1, 1, 2] = True
        noise.erasure[2, 0, 0] = True
        noise.readout = np.zeros((3, 3), dtype=np.uint8)
        noise.readout[1, 1] = 1
        return noise

    def test_hand_rows(self):
        # X on (1, 1) before round 1, Z row 3 misread in round 2, X row 1 misread in round 2;
        # readout parities of Z rows 1 and 2 are 1, closing the Z graph to zero at round 4
        rows = build(self.hand_noise())
        z = [list(rows.det[GRAPH_Z][r].reshape(-1)) for r in range(5)]
        x = [list(rows.det[GRAPH_X][r].reshape(-1)) for r in range(5)]
        self.assertEqual(z, [[0, 0, 0, 0], [0, 1, 1, 0], [0, 0, 0, 1], [0, 0, 0, 1], [0, 0, 0, 0]])
        self.assertEqual(x, [[0, 0, 0, 0], [0, 0, 0, 0], [0, 1, 0, 0], [0, 1, 0, 0], [0, 0, 0, 0]])
        self.assertEqual(list(rows.tags), [0x04, 0x10, 0x00, 0x40, 0x84])
        words = rows.words

        # Round 2: Z row 3 in word 1 byte 3, X row 1 in word 5 byte 1, flag of (0, 0) in word 9
        self.assertEqual(int(words[2, 1]), 0x01000000)
        self.assertEqual(int(words[2, 5]), 0x00000100)
        self.assertEqual(int(words[2, 0]), 0x02220000)
        self.assertEqual(int(words[2, 9]), 1)
        self.assertEqual(int(words[3, 0]), 0x00220040)

        # Round 1: erasure of (1, 2) at bit 15, Z rows 1 and 2 in bytes 1 and 2 of word 1
        self.assertEqual(int(words[1, 9]), 0x8000)
        self.assertEqual(int(words[1, 1]), 0x00010100)
        self.assertEqual(int(words[1, 0]), 0x02020010)
        self.assertEqual(int(words[4, 0]), 0x00000084)

    def test_erased_round(self):
        # Round 2 lost: zero detectors and flags, tag erased, round 3 compares with round 1
        rows = build(self.hand_noise(erased_round=2))
        z = [list(rows.det[GRAPH_Z][r].reshape(-1)) for r in range(5)]
        x = [list(rows.det[GRAPH_X][r].reshape(-1)) for r in range(5)]
        self.assertEqual(z, [[0, 0, 0, 0], [0, 1, 1, 0], [0, 0, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0]])
        self.assertEqual(x, [[0, 0, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0]])
        self.assertEqual(list(rows.tags), [0x04, 0x10, 0x01, 0x40, 0x84])
        self.assertEqual(int(rows.words[2, 0]), 0x00000001)
        self.assertFalse(rows.words[2, 1:].any())

    def test_erased_allocation_rounds(self):
        # Rounds 0 and 1 lost: the X graph has no detector through round 2, whose raw row is
        # its reference, and its bottom boundary lies at round 3
        noise = self.hand_noise()
        noise.erased[0:2] = True
        rows = build(noise)
        x = [list(rows.det[GRAPH_X][r].reshape(-1)) for r in range(4)]
        self.assertEqual(x, [[0, 0, 0, 0]] * 3 + [[0, 1, 0, 0]])
        self.assertEqual(list(rows.det[GRAPH_Z][2].reshape(-1)), [0, 1, 1, 1])
        absent = [bool(tag & tag_absent(GRAPH_X)) for tag in rows.tags[:4]]
        bottom = [bool(tag & tag_bottom(GRAPH_X)) for tag in rows.tags[:4]]
        self.assertEqual(absent, [True, True, True, False])
        self.assertEqual(bottom, [False, False, False, True])
        self.assertEqual([bool(tag & TAG_ERASED) for tag in rows.tags[:4]],
                         [True, True, False, False])

    def test_erased_before_readout(self):
        # Round 3 lost: the readout closes against round 2, the last good row
        rows = build(self.hand_noise(erased_round=3))
        self.assertEqual(list(rows.det[GRAPH_Z][4].reshape(-1)), [0, 0, 0, 1])
        self.assertEqual(int(rows.tags[3]), TAG_ERASED | tag_top(GRAPH_X))

    def test_pack_round_trip(self):
        lattice = Lattice(13)
        rng = np.random.default_rng(3)
        noise = sample(lattice, rng, 0.05, 8, erasure=0.05, erased_rounds=0.2)
        rows = build(noise)
        for r in range(len(rows)):
            det, erasure, tag, summary = unpack_row(lattice, rows.words[r])
            for g in range(NUM_GRAPHS):
                self.assertTrue(np.array_equal(det[g], rows.det[g][r]))
            self.assertTrue(np.array_equal(erasure, rows.erasure[r]))
            self.assertEqual(tag, int(rows.tags[r]))
            expected = sum(1 << k for k in range(1, 16) if rows.words[r, k])
            self.assertEqual(summary, expected)
            self.assertFalse(int(rows.words[r, 4]) >> 16)
            for word in range(1, 9):
                self.assertFalse(int(rows.words[r, word]) & 0xC0C0C0C0)

    def test_tags_of_alloc_x(self):
        lattice = Lattice(5)
        noise = sample(lattice, np.random.default_rng(1), 0.0, 6, alloc_basis="X")
        rows = build(noise)
        self.assertEqual(int(rows.tags[0]), tag_absent(GRAPH_Z))
        self.assertEqual(int(rows.tags[1]), tag_bottom(GRAPH_Z))
        self.assertEqual(int(rows.tags[5]), tag_top(GRAPH_Z))
        self.assertEqual(int(rows.tags[6]), tag_absent(GRAPH_Z) | TAG_READOUT)
        for g in range(NUM_GRAPHS):
            self.assertFalse(rows.det[g].any())


def reference_decode(window, g):
    """Literal growth and peeling over an explicit edge list, for cross-checking."""
    lattice = window.lattice
    n = window.num_layers
    tags = window.tags
    present = [not tag & tag_absent(g) for tag in tags]
    erased = [bool(tag & TAG_ERASED) for tag in tags]

    def joined(lower):
        return (present[lower] and present[lower + 1] and not tags[lower] & tag_top(g)
                and not tags[lower + 1] & tag_bottom(g))

    def td_kind(layer):
        if layer == 0:
            return FAR_TIME_BOUNDARY if tags[layer] & tag_bottom(g) else FAR_NONE
        return FAR_NODE if joined(layer - 1) else FAR_TIME_BOUNDARY

    def tu_kind(layer):
        if layer == n - 1:
            if tags[layer] & tag_top(g):
                return FAR_TIME_BOUNDARY
            return FAR_NONE if window.final else FAR_OPEN_TOP
        return FAR_NODE if joined(layer) else FAR_TIME_BOUNDARY

    # List every edge once under its canonical key
    edges = {}
    incident = {}
    for layer in range(n):
        if not present[layer]:
            continue
        for row, hcol in lattice.nodes():
            address = node_address(layer, row, hcol)
            incident[address] = []
            for index, kind, far, qubit, owner in lattice.incident_edges(
                    g, row, hcol, td_kind(layer), tu_kind(layer)):
                if kind == FAR_NONE:
                    continue
                far_address = None
                if kind == FAR_NODE:
                    far_address = node_address(layer + far[0], far[1], far[2])
                if kind == FAR_NODE and far_address < address:
                    other = [e for e in lattice.incident_edges(g, far[1], far[2])
                             if e[1] == FAR_NODE and e[2][1:] == (row, hcol) and e[3] == qubit
                             and e[2][0] == -far[0]]
                    key = (far_address, other[0][0])
                else:
                    key = (address, index)
                if index in (EDGE_TD, EDGE_TU):
                    touched = [layer] + ([layer + far[0]] if kind == FAR_NODE else [])
                    zero = any(erased[t] for t in touched)
                else:
                    zero = bool(window.erasure[layer][qubit])
                edges[key] = (address, far_address, kind, zero)
                incident[address].append((index, key))

    # Defects with the carry row
    defect = {}
    for layer in range(n):
        if not present[layer]:
            continue
        for row, hcol in lattice.nodes():
            bit = int(window.det[g][layer, row, hcol])
            if layer == 0:
                bit ^= int(window.carry_in[g][row, hcol])
            defect[node_address(layer, row, hcol)] = bit

    growth = {key: (2 if edge[3] else 0) for key, edge in edges.items()}

    def clusters():
        label = {}
        for start in incident:
            if start in label:
                continue
            label[start] = start
            stack = [start]
            while stack:
                node = stack.pop()
                for index, key in incident[node]:
                    a, b, kind, _ = edges[key]
                    if kind == FAR_NODE and growth[key] == 2:
                        far = b if a == node else a
                        if far not in label:
                            label[far] = start
                            stack.append(far)
        parity = {}
        boundary = {}
        for node, root in label.items():
            parity[root] = parity.get(root, 0) ^ defect[node]
            for index, key in incident[node]:
                if edges[key][2] in BOUNDARY_KINDS and growth[key] == 2:
                    boundary[root] = True
        return label, parity, boundary

    # Grow synchronously until no cluster is odd
    while True:
        label, parity, boundary = clusters()
        odd = {root for root in parity if parity[root] and not boundary.get(root)}
        if not odd:
            break
        for key, (a, b, kind, _) in edges.items():
            gain = (label[a] in odd) + (kind == FAR_NODE and label[b] in odd)
            growth[key] = min(2, growth[key] + gain)

    # Peel clusters with defects
    flips = []
    members = {}
    for node in sorted(label):
        members.setdefault(label[node], []).append(node)
    for root in sorted({label[node] for node in defect if defect[node]},
                       key=lambda r: min(m for m in members[r] if defect[m])):
        nodes = members[root]
        boundary_keys = sorted(key for node in nodes for index, key in incident[node]
                               if edges[key][2] in BOUNDARY_KINDS and growth[key] == 2)
        if boundary_keys:
            start = boundary_keys[0][0]
        else:
            start = min(m for m in nodes if defect[m])
        order = [start]
        parent = {start: None}
        for node in order:
            for index, key in sorted(incident[node], key=lambda item: item[0]):
                a, b, kind, _ = edges[key]
                far = b if a == node else a
                if kind == FAR_NODE and growth[key] == 2 and far not in parent:
                    parent[far] = (key, node)
                    order.append(far)
        working = {node: defect[node] for node in order}
        for node in reversed(order):
            if working[node]:
                if parent[node] is not None:
                    flips.append(parent[node][0])
                    working[parent[node][1]] ^= 1
                else:
                    flips.append(boundary_keys[0])

    # Commit
    committed = sorted((a, i) for a, i in flips if (a >> 7) < window.commit_layers)
    carry = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
    cut = 0
    for address, index in committed:
        kind = edges[(address, index)][2]
        if index == EDGE_TU and kind == FAR_NODE and (address >> 7) == window.commit_layers - 1:
            carry[(address >> 3) & 15, address & 7] ^= 1
        if kind == FAR_BOUNDARY_LOW:
            cut ^= 1
    return committed, carry, cut


def random_window(rng, lattice):
    layers = int(rng.integers(1, 9))
    final = bool(rng.integers(0, 2))
    commit = layers if final else int(rng.integers(1, layers + 1))
    tags = []
    for layer in range(layers):
        tag = 0
        roll = rng.random()
        if roll < 0.1:
            tag |= TAG_ERASED
        for g in range(NUM_GRAPHS):
            if rng.random() < 0.08:
                tag |= tag_absent(g)
            if rng.random() < 0.08:
                tag |= tag_bottom(g)
            if rng.random() < 0.08:
                tag |= tag_top(g)
        tags.append(tag)
    window = empty_window(lattice, layers, commit, final, tags)
    density = rng.choice([0.02, 0.08, 0.2])
    for g in range(NUM_GRAPHS):
        window.det[g][:] = rng.random(window.det[g].shape) < density
        for layer in range(layers):
            if tags[layer] & tag_absent(g) or tags[layer] & TAG_ERASED:
                window.det[g][layer] = 0
        window.carry_in[g] = rng.random(window.carry_in[g].shape) < density
    window.erasure[:] = rng.random(window.erasure.shape) < rng.choice([0.0, 0.03, 0.1])
    return window


class CrossCheckTest(unittest.TestCase):

    def test_against_literal_reference(self):
        rng = np.random.default_rng(2024)
        cases = 0
        for trial in range(400):
            lattice = Lattice(int(rng.choice([3, 5, 7])))
            window = random_window(rng, lattice)
            result = decode_window(window)
            for g in range(NUM_GRAPHS):
                committed, carry, cut = reference_decode(window, g)
                model = sorted((a, i) for graph, a, i in result.corrections if graph == g)
                with self.subTest(trial=trial, g=g):
                    self.assertEqual(model, committed)
                    self.assertTrue(np.array_equal(result.carry[g], carry))
                    self.assertEqual(result.cut[g], cut)
                cases += 1
        print(f"\ncross-checked {cases} graph windows against the literal reference")


def cancel_defects(rows, results, g):
    """XOR the endpoints of every committed correction of a tile into its detectors."""
    lattice = rows.lattice
    residual = rows.det[g].astype(np.uint8).copy()
    for result in results:
        window = result.window
        base = window.first_round - rows.first_round
        for graph, address, index in result.corrections:
            if graph != g:
                continue
            layer, row, hcol = address >> 7, (address >> 3) & 15, address & 7
            residual[base + layer, row, hcol] ^= 1
            if index == EDGE_TU:
                if base + layer + 1 < len(rows) and not rows.tags[base + layer + 1] & tag_absent(g):
                    if not rows.tags[base + layer] & tag_top(g):
                        residual[base + layer + 1, row, hcol] ^= 1
            elif index in (EDGE_DL, EDGE_DR):
                edge = lattice.spatial_edges(g, row, hcol)[index - 1]
                if edge.kind == FAR_NODE:
                    residual[base + layer, edge.far_row, edge.far_hcol] ^= 1
    return residual


class TileTest(unittest.TestCase):

    def test_windows_cancel_history(self):
        # Committed corrections of all windows explain every detector of a read-out tile
        rng = np.random.default_rng(7)
        for trial in range(40):
            d = int(rng.choice([3, 5, 7]))
            lattice = Lattice(d)
            noise = sample(lattice, rng, 0.02, int(rng.integers(2, 6 * d)), erasure=0.01,
                           erased_rounds=0.05, alloc_basis=str(rng.choice(["Z", "X"])))
            rows = build(noise)
            results, frame = decode_tile(rows, noise.readout_round)
            whole, whole_frame = decode_whole(rows)
            with self.subTest(trial=trial):
                self.assertTrue(results[-1].window.final)
                for g in range(NUM_GRAPHS):
                    self.assertFalse(cancel_defects(rows, results, g).any())
                    self.assertFalse(cancel_defects(rows, [whole], g).any())

    def test_window_plan(self):
        # d = 5 from round 0 with readout at 23: windows at 0, 5, 10, 15; 15..23 is final
        plan = list(plan_windows(0, 5, 23, 23))
        self.assertEqual(plan, [(0, 10, 5, False), (5, 10, 5, False), (10, 10, 5, False),
                                (15, 9, 9, True)])
        self.assertEqual(list(plan_windows(0, 3, 11)), [(0, 6, 3, False), (3, 6, 3, False),
                                                        (6, 6, 3, False)])

    def test_no_errors_no_corrections(self):
        lattice = Lattice(7)
        noise = sample(lattice, np.random.default_rng(4), 0.0, 30)
        rows = build(noise)
        results, frame = decode_tile(rows, noise.readout_round)
        self.assertTrue(all(not result.corrections for result in results))
        self.assertEqual(noise.readout_parity(), 0)


class VectorTest(unittest.TestCase):

    def test_vector_file(self):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "vectors.txt")
            run = subprocess.run(
                [sys.executable, os.path.join(HERE, "gen_decoder_vectors.py"), "--distance", "5",
                 "--p", "0.01", "--erasure", "0.01", "--erased-rounds", "0.05", "--windows", "12",
                 "--readout", "--seed", "9", "--out", path], capture_output=True, text=True)
            self.assertEqual(run.returncode, 0, run.stderr)
            with open(path) as handle:
                lines = handle.read().splitlines()
        windows = [line.split() for line in lines if line.startswith("window ")]
        self.assertEqual(len(windows), 12)
        self.assertEqual(windows[-1][7], "1")
        self.assertTrue(all(w[7] == "0" for w in windows[:-1]))

        # Check the record shapes and the carry chain
        carry = {"0": "0" * 28, "1": "0" * 28}
        for line in lines:
            fields = line.split()
            if fields[0] == "row":
                self.assertEqual(len(fields), 18)
                self.assertTrue(all(len(word) == 8 for word in fields[2:]))
            elif fields[0] == "carry_in":
                self.assertEqual(fields[2], carry[fields[1]])
            elif fields[0] == "expect_carry":
                self.assertEqual(len(fields[2]), 28)
                carry[fields[1]] = fields[2]
            elif fields[0] == "expect_corr":
                self.assertEqual(len(fields[2]), 3)
                self.assertIn(fields[3], "012345")
            else:
                self.assertIn(fields[0], ("window", "expect_commit", "end"))


if __name__ == "__main__":
    unittest.main(verbosity=2)
