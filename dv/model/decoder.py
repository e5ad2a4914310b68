# Union-find decoder with windows

import numpy as np

from builder import TAG_ERASED, tag_absent, tag_bottom, tag_top
from lattice import (BOUNDARY_KINDS, EDGE_DL, EDGE_DR, EDGE_TD, EDGE_TU, EDGE_UL, EDGE_UR,
                     FAR_BOUNDARY_HIGH, FAR_BOUNDARY_LOW, FAR_NODE, FAR_NONE, FAR_OPEN_TOP,
                     FAR_TIME_BOUNDARY, NUM_GRAPHS, node_address)

FULL = 2

# Index of an edge at its far node
FAR_INDEX = {EDGE_UL: EDGE_DR, EDGE_UR: EDGE_DL}

_templates = {}


def spatial_template(lattice, g):
    """Per node of a layer: (index, kind, far node in layer, key at far node, key index, qubit)."""
    key = (lattice.distance, g)
    if key not in _templates:
        d = lattice.distance
        template = []
        for row, hcol in lattice.nodes():
            entries = []
            for edge in lattice.spatial_edges(g, row, hcol):
                if edge.kind == FAR_NONE:
                    continue
                qubit = edge.qubit[0] * d + edge.qubit[1]
                if edge.kind == FAR_NODE:
                    far = lattice.node_index(edge.far_row, edge.far_hcol)
                    at_far = edge.index in FAR_INDEX
                    key_index = FAR_INDEX.get(edge.index, edge.index)
                    entries.append((edge.index, edge.kind, far, at_far, key_index, qubit))
                else:
                    entries.append((edge.index, edge.kind, -1, False, edge.index, qubit))
            template.append(tuple(entries))
        _templates[key] = tuple(template)
    return _templates[key]


class Window:
    """Detector rows, layer tags and carry row of one decode window of one tile."""

    def __init__(self, lattice, det, erasure, tags, commit_layers, final, carry_in=None,
                 first_round=0):
        self.lattice = lattice
        self.det = det
        self.erasure = erasure
        self.tags = [int(tag) for tag in tags]
        self.num_layers = len(self.tags)
        self.commit_layers = commit_layers
        self.final = final
        self.first_round = first_round
        if carry_in is None:
            carry_in = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
        self.carry_in = carry_in
        if not 1 <= commit_layers <= self.num_layers:
            raise ValueError(f"commit layers {commit_layers} outside 1..{self.num_layers}")
        if final and commit_layers != self.num_layers:
            raise ValueError("a final window commits all its layers")

    @classmethod
    def from_rows(cls, rows, start, num_layers, commit_layers, final, carry_in=None):
        stop = start + num_layers
        if start < 0 or stop > len(rows):
            raise ValueError("window outside the built rows")
        det = [rows.det[g][start:stop] for g in range(NUM_GRAPHS)]
        return cls(rows.lattice, det, rows.erasure[start:stop], rows.tags[start:stop],
                   commit_layers, final, carry_in, rows.first_round + start)


class GraphResult:
    def __init__(self):
        self.flips = []
        self.corrections = []
        self.carry = None
        self.cut = 0
        self.cut_high = 0
        self.growth_steps = 0
        self.defects = 0


class GraphDecoder:
    """Growth and peeling of one graph of one window."""

    def __init__(self, window, g):
        self.window = window
        self.g = g
        lattice = window.lattice
        self.lattice = lattice
        self.layer_nodes = lattice.nodes_per_layer
        self.template = spatial_template(lattice, g)
        self._layer_edges()
        self.erasure = window.erasure.reshape(window.num_layers, -1)
        self.growth = {}
        self.parent = {}
        self.parity = {}
        self.boundary = set()
        self.members = {}
        self.cache = {}

    def _layer_edges(self):
        window = self.window
        g = self.g
        n = window.num_layers
        tags = window.tags
        present = [not tag & tag_absent(g) for tag in tags]
        erased = [bool(tag & TAG_ERASED) for tag in tags]
        self.present = present
        self.td_kind = [FAR_NONE] * n
        self.tu_kind = [FAR_NONE] * n
        self.td_zero = [False] * n
        self.tu_zero = [False] * n
        for layer in range(n):
            if not present[layer]:
                continue

            # Find the far end of TD. A top flag below or a bottom flag above cuts the
            # timelike edge on both sides, so TD and TU of one pair always agree.
            if tags[layer] & tag_bottom(g):
                self.td_kind[layer] = FAR_TIME_BOUNDARY
            elif layer == 0:
                self.td_kind[layer] = FAR_NONE
            elif not present[layer - 1] or tags[layer - 1] & tag_top(g):
                self.td_kind[layer] = FAR_TIME_BOUNDARY
            else:
                self.td_kind[layer] = FAR_NODE

            # Find the far end of TU
            if tags[layer] & tag_top(g):
                self.tu_kind[layer] = FAR_TIME_BOUNDARY
            elif layer == n - 1:
                self.tu_kind[layer] = FAR_NONE if window.final else FAR_OPEN_TOP
            elif not present[layer + 1] or tags[layer + 1] & tag_bottom(g):
                self.tu_kind[layer] = FAR_TIME_BOUNDARY
            else:
                self.tu_kind[layer] = FAR_NODE

            # Zero the weight of timelike edges that touch an erased round
            self.td_zero[layer] = erased[layer] or (
                self.td_kind[layer] == FAR_NODE and erased[layer - 1])
            self.tu_zero[layer] = erased[layer] or (
                self.tu_kind[layer] == FAR_NODE and erased[layer + 1])

    def incident(self, node):
        """Existing edges of a node in canonical order as (index, kind, far, key, zero)."""
        edges = self.cache.get(node)
        if edges is not None:
            return edges
        layer, local = divmod(node, self.layer_nodes)
        edges = []
        kind = self.td_kind[layer]
        if kind == FAR_NODE:
            far = node - self.layer_nodes
            edges.append((EDGE_TD, kind, far, far * 8 + EDGE_TU, self.td_zero[layer]))
        elif kind != FAR_NONE:
            edges.append((EDGE_TD, kind, -1, node * 8 + EDGE_TD, self.td_zero[layer]))
        base = layer * self.layer_nodes
        flags = self.erasure[layer]
        for index, kind, far_local, at_far, key_index, qubit in self.template[local]:
            if kind == FAR_NODE:
                far = base + far_local
                key = (far if at_far else node) * 8 + key_index
            else:
                far = -1
                key = node * 8 + index
            edges.append((index, kind, far, key, bool(flags[qubit])))
        kind = self.tu_kind[layer]
        if kind == FAR_NODE:
            edges.append((EDGE_TU, kind, node + self.layer_nodes, node * 8 + EDGE_TU,
                          self.tu_zero[layer]))
        elif kind != FAR_NONE:
            edges.append((EDGE_TU, kind, -1, node * 8 + EDGE_TU, self.tu_zero[layer]))
        edges = tuple(edges)
        self.cache[node] = edges
        return edges

    # Clusters

    def find(self, node):
        parent = self.parent
        root = node
        while root in parent:
            root = parent[root]
        while node != root:
            up = parent[node]
            parent[node] = root
            node = up
        return root

    def cluster_members(self, root):
        return self.members.get(root) or [root]

    def cluster_parity(self, root):
        return self.parity.get(root, self.defect.get(root, 0))

    def is_odd(self, root):
        return self.cluster_parity(root) == 1 and root not in self.boundary

    def union(self, a, b):
        root_a = self.find(a)
        root_b = self.find(b)
        if root_a == root_b:
            return root_a
        members_a = self.cluster_members(root_a)
        members_b = self.cluster_members(root_b)
        if len(members_a) < len(members_b):
            root_a, root_b = root_b, root_a
            members_a, members_b = members_b, members_a
        parity = self.cluster_parity(root_a) ^ self.cluster_parity(root_b)
        self.parent[root_b] = root_a
        self.members[root_a] = members_a + members_b
        self.members.pop(root_b, None)
        self.parity[root_a] = parity
        self.parity.pop(root_b, None)
        if root_b in self.boundary:
            self.boundary.discard(root_b)
            self.boundary.add(root_a)
        return root_a

    def attach(self, node):
        self.boundary.add(self.find(node))

    def join(self, node, kind, far):
        if kind == FAR_NODE:
            self.union(node, far)
        else:
            self.attach(node)

    # Decode

    def defects_of_window(self):
        window = self.window
        det = window.det[self.g].astype(np.uint8).copy()
        if self.present[0]:
            det[0] ^= window.carry_in[self.g].astype(np.uint8)
        for layer in range(window.num_layers):
            if not self.present[layer]:
                det[layer] = 0
        return [int(node) for node in np.flatnonzero(det.reshape(-1))]

    def grow_zero_weight(self):
        window = self.window
        candidates = set()
        for layer in range(window.num_layers):
            if self.present[layer] and window.tags[layer] & TAG_ERASED:
                base = layer * self.layer_nodes
                candidates.update(range(base, base + self.layer_nodes))
        if window.erasure.any():
            owners = self.lattice.qubit_owners(self.g)
            d = self.lattice.distance
            for layer, i, j in zip(*np.nonzero(window.erasure)):
                if self.present[layer]:
                    candidates.add(int(layer) * self.layer_nodes + owners[i * d + j])
        for node in sorted(candidates):
            for index, kind, far, key, zero in self.incident(node):
                if zero and self.growth.get(key, 0) != FULL:
                    self.growth[key] = FULL
                    self.join(node, kind, far)

    def grow(self):
        steps = 0
        odd = {root for root in {self.find(node) for node in self.defect_list} if self.is_odd(root)}
        growth = self.growth
        while odd:
            steps += 1
            grown = []

            # Grow every edge of the odd clusters by one half-edge per odd endpoint
            for root in odd:
                for node in self.cluster_members(root):
                    for index, kind, far, key, zero in self.incident(node):
                        value = growth.get(key, 0)
                        if value < FULL:
                            value += 1
                            growth[key] = value
                            if value == FULL:
                                grown.append((node, kind, far))

            # Join the clusters of edges that became fully grown
            for node, kind, far in grown:
                self.join(node, kind, far)
            odd = {self.find(root) for root in odd}
            odd = {root for root in odd if self.is_odd(root)}
        return steps

    def root_rank(self, key):
        """Order of a fully grown boundary edge when a cluster picks its root."""
        return (0, key)

    def peel(self, result):
        growth = self.growth
        clusters = []
        seen = set()
        for node in self.defect_list:
            root = self.find(node)
            if root not in seen:
                seen.add(root)
                clusters.append((node, root))

        for lowest, cluster in clusters:
            members = self.cluster_members(cluster)

            # Root at the first grown boundary edge in canonical order
            root_edge = None
            for node in members:
                for index, kind, far, key, zero in self.incident(node):
                    if kind in BOUNDARY_KINDS and growth.get(key, 0) == FULL:
                        if root_edge is None or self.root_rank(key) < self.root_rank(root_edge[0]):
                            root_edge = (key, kind, node)
            start = root_edge[2] if root_edge is not None else lowest

            # Build the tree breadth first in canonical edge order
            order = [start]
            parent_edge = {start: None}
            position = 0
            while position < len(order):
                node = order[position]
                position += 1
                for index, kind, far, key, zero in self.incident(node):
                    if kind == FAR_NODE and far not in parent_edge and growth.get(key, 0) == FULL:
                        parent_edge[far] = (key, kind, node)
                        order.append(far)

            # Flip parent edges in reverse breadth-first order
            working = {node: self.defect.get(node, 0) for node in order}
            for node in reversed(order):
                if not working[node]:
                    continue
                edge = parent_edge[node]
                if edge is not None:
                    result.flips.append((edge[0], edge[1]))
                    working[edge[2]] ^= 1
                elif root_edge is not None:
                    result.flips.append((root_edge[0], root_edge[1]))
                else:
                    raise RuntimeError(f"odd cluster without boundary at node {node}")

    def decode(self):
        window = self.window
        lattice = self.lattice
        result = GraphResult()
        self.defect_list = self.defects_of_window()
        self.defect = {node: 1 for node in self.defect_list}
        result.defects = len(self.defect_list)
        self.grow_zero_weight()
        result.growth_steps = self.grow()
        self.peel(result)

        # Filter flips by the commit region
        carry = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
        commit = window.commit_layers
        for key, kind in result.flips:
            node, index = divmod(key, 8)
            layer, local = divmod(node, self.layer_nodes)
            if layer >= commit:
                continue
            row, hcol = divmod(local, lattice.hcols)
            result.corrections.append((node_address(layer, row, hcol), index))
            if index == EDGE_TU and kind == FAR_NODE and layer == commit - 1:
                carry[row, hcol] ^= 1
            if kind == FAR_BOUNDARY_LOW:
                result.cut ^= 1
            if kind == FAR_BOUNDARY_HIGH:
                result.cut_high ^= 1
        result.corrections.sort()
        result.carry = carry
        return result


class WindowResult:
    def __init__(self, window, graphs):
        self.window = window
        self.graphs = graphs
        lattice = window.lattice
        self.carry = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
        self.cut = [0] * NUM_GRAPHS
        self.cut_high = [0] * NUM_GRAPHS
        self.corrections = []
        for g, result in graphs.items():
            self.carry[g] = result.carry
            self.cut[g] = result.cut
            self.cut_high[g] = result.cut_high
            self.corrections += [(g, address, index) for address, index in result.corrections]


def decode_window(window, graphs=(0, 1)):
    return WindowResult(window, {g: GraphDecoder(window, g).decode() for g in graphs})


def plan_windows(first_round, distance, last_round, readout_round=None):
    """Windows of a static tile as (start round, layers, commit layers, final)."""
    start = first_round
    while True:
        end = start + 2 * distance - 1
        if readout_round is not None and start <= readout_round <= end:
            layers = readout_round - start + 1
            yield start, layers, layers, True
            return
        if end > last_round:
            return
        yield start, 2 * distance, distance, False
        start += distance


class Frame:
    def __init__(self):
        self.x = 0
        self.z = 0


def decode_tile(rows, readout_round=None, graphs=(0, 1), max_windows=None):
    """Decode the consecutive windows of one tile, chaining carry rows and the frame."""
    lattice = rows.lattice
    carry = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
    frame = Frame()
    results = []
    last_round = rows.first_round + len(rows) - 1
    for count, (start, layers, commit, final) in enumerate(
            plan_windows(rows.first_round, lattice.distance, last_round, readout_round)):
        if max_windows is not None and count >= max_windows:
            break
        window = Window.from_rows(rows, start - rows.first_round, layers, commit, final, carry)
        result = decode_window(window, graphs)
        carry = result.carry
        frame.x ^= result.cut[0]
        frame.z ^= result.cut[1]
        results.append(result)
    return results, frame


def decode_whole(rows, graphs=(0, 1)):
    """Decode every round of a tile as one final window."""
    window = Window(rows.lattice, rows.det, rows.erasure, rows.tags, len(rows), True,
                    first_round=rows.first_round)
    result = decode_window(window, graphs)
    frame = Frame()
    frame.x = result.cut[0]
    frame.z = result.cut[1]
    return result, frame
