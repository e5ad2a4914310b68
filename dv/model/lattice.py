# Patch lattice and detector graphs

import numpy as np

MIN_DISTANCE = 3
MAX_DISTANCE = 13
NUM_GRAPHS = 2
NODE_EDGES = 6

GRAPH_Z = 0
GRAPH_X = 1
GRAPH_NAMES = ("Z", "X")

EDGE_TD = 0
EDGE_UL = 1
EDGE_UR = 2
EDGE_DL = 3
EDGE_DR = 4
EDGE_TU = 5
EDGE_NAMES = ("TD", "UL", "UR", "DL", "DR", "TU")

FAR_NONE = 0
FAR_NODE = 1
FAR_BOUNDARY_LOW = 2
FAR_BOUNDARY_HIGH = 3
FAR_TIME_BOUNDARY = 4
FAR_OPEN_TOP = 5
FAR_SEAM = 6
FAR_OUTCOME_CUT = 7
FAR_NAMES = ("none", "node", "boundary_low", "boundary_high", "time_boundary", "open_top", "seam",
             "outcome_cut")
BOUNDARY_KINDS = (FAR_BOUNDARY_LOW, FAR_BOUNDARY_HIGH, FAR_TIME_BOUNDARY, FAR_OPEN_TOP, FAR_SEAM,
                  FAR_OUTCOME_CUT)

LAYER_BITS = 5
ROW_BITS = 4
HCOL_BITS = 3
MAX_LAYERS = 1 << LAYER_BITS


def node_address(layer, row, hcol):
    return (layer << (ROW_BITS + HCOL_BITS)) | (row << HCOL_BITS) | hcol


def split_address(address):
    hcol = address & ((1 << HCOL_BITS) - 1)
    row = (address >> HCOL_BITS) & ((1 << ROW_BITS) - 1)
    layer = address >> (ROW_BITS + HCOL_BITS)
    return layer, row, hcol


class SpatialEdge:
    __slots__ = ("index", "kind", "far_row", "far_hcol", "qubit", "owner")

    def __init__(self, index, kind, far_row, far_hcol, qubit, owner):
        self.index = index
        self.kind = kind
        self.far_row = far_row
        self.far_hcol = far_hcol
        self.qubit = qubit
        self.owner = owner

    def __repr__(self):
        return (f"SpatialEdge({EDGE_NAMES[self.index]}, {FAR_NAMES[self.kind]}, "
                f"far=({self.far_row}, {self.far_hcol}), qubit={self.qubit}, owner={self.owner})")


class Lattice:
    """Rotated surface-code patch of odd distance d with its two detector graphs."""

    def __init__(self, distance):
        if distance % 2 == 0 or not MIN_DISTANCE <= distance <= MAX_DISTANCE:
            raise ValueError(f"distance {distance} is not odd in {MIN_DISTANCE}..{MAX_DISTANCE}")
        self.distance = distance
        self.rows = distance + 1
        self.hcols = (distance - 1) // 2
        self.nodes_per_layer = self.rows * self.hcols
        self.num_qubits = distance * distance
        self._spatial = [[self._spatial_edges(g, rowh // self.hcols, rowh % self.hcols)
                          for rowh in range(self.nodes_per_layer)] for g in range(NUM_GRAPHS)]
        self.support = [self._support_matrix(g) for g in range(NUM_GRAPHS)]
        self._owners = [self._qubit_owners(g) for g in range(NUM_GRAPHS)]

    # Patch coordinates

    def corner_type(self, r, c):
        return "X" if (r + c) % 2 == 0 else "Z"

    def in_patch(self, r, c):
        d = self.distance
        if not (0 <= r <= d and 0 <= c <= d):
            return False
        if 1 <= r <= d - 1 and 1 <= c <= d - 1:
            return True
        if c == 0:
            return r % 2 == 0 and 2 <= r <= d - 1
        if c == d:
            return r % 2 == 1 and 1 <= r <= d - 2
        if r == 0:
            return c % 2 == 1 and 1 <= c <= d - 2
        if r == d:
            return c % 2 == 0 and 2 <= c <= d - 1
        return False

    def stabilizers(self, kind):
        d = self.distance
        return [(r, c) for r in range(d + 1) for c in range(d + 1)
                if self.in_patch(r, c) and self.corner_type(r, c) == kind]

    def corner_support(self, r, c):
        d = self.distance
        return [(i, j) for i in (r - 1, r) for j in (c - 1, c) if 0 <= i < d and 0 <= j < d]

    def logical_z(self):
        return [(i, 0) for i in range(self.distance)]

    def logical_x(self):
        return [(0, j) for j in range(self.distance)]

    # Graph coordinates

    def position(self, g, row, hcol):
        return 2 * hcol + 1 + ((row + g) % 2)

    def node_corner(self, g, row, hcol):
        pos = self.position(g, row, hcol)
        return (row, pos) if g == GRAPH_Z else (pos, row)

    def qubit(self, g, a, b):
        return (a, b) if g == GRAPH_Z else (b, a)

    def node_index(self, row, hcol):
        return row * self.hcols + hcol

    def nodes(self):
        return [(row, hcol) for row in range(self.rows) for hcol in range(self.hcols)]

    def _spatial_edges(self, g, row, hcol):
        d = self.distance
        pos = self.position(g, row, hcol)
        parity = (row % 2) ^ g
        edges = []
        for index, far_row, far_hcol, a, b in (
                (EDGE_UL, row - 1, hcol - 1 + parity, row - 1, pos - 1),
                (EDGE_UR, row - 1, hcol + parity, row - 1, pos),
                (EDGE_DL, row + 1, hcol - 1 + parity, row, pos - 1),
                (EDGE_DR, row + 1, hcol + parity, row, pos)):
            if not 0 <= far_row <= d:
                edges.append(SpatialEdge(index, FAR_NONE, None, None, None, 0))
                continue
            if far_hcol == -1:
                kind = FAR_BOUNDARY_LOW
            elif far_hcol == self.hcols:
                kind = FAR_BOUNDARY_HIGH
            else:
                kind = FAR_NODE
            # Upper node owns a node-to-node edge; a boundary edge belongs to its node
            owner = 1 if kind != FAR_NODE or index in (EDGE_DL, EDGE_DR) else 0
            far = (far_row, far_hcol) if kind == FAR_NODE else (None, None)
            edges.append(SpatialEdge(index, kind, far[0], far[1], self.qubit(g, a, b), owner))
        return edges

    def spatial_edges(self, g, row, hcol):
        """Edges UL, UR, DL, DR of a node, in canonical order."""
        return self._spatial[g][self.node_index(row, hcol)]

    def incident_edges(self, g, row, hcol, td_kind=FAR_NODE, tu_kind=FAR_NODE):
        """The six canonical edges of a node as (index, kind, far, qubit, owner).

        A timelike far end is (layer offset, row, h). The caller gives the kinds of
        TD and TU, which depend on the window and the layer tags.
        """
        td_far = (-1, row, hcol) if td_kind == FAR_NODE else None
        td_owner = 1 if td_kind in (FAR_TIME_BOUNDARY, FAR_OPEN_TOP) else 0
        result = [(EDGE_TD, td_kind, td_far, None, td_owner)]
        for edge in self.spatial_edges(g, row, hcol):
            far = (0, edge.far_row, edge.far_hcol) if edge.kind == FAR_NODE else None
            result.append((edge.index, edge.kind, far, edge.qubit, edge.owner))
        tu_far = (1, row, hcol) if tu_kind == FAR_NODE else None
        result.append((EDGE_TU, tu_kind, tu_far, None, 0 if tu_kind == FAR_NONE else 1))
        return result

    def _support_matrix(self, g):
        d = self.distance
        matrix = np.zeros((self.nodes_per_layer, self.num_qubits), dtype=np.uint8)
        for row, hcol in self.nodes():
            r, c = self.node_corner(g, row, hcol)
            for i, j in self.corner_support(r, c):
                matrix[self.node_index(row, hcol), i * d + j] = 1
        return matrix

    def qubit_edges(self, g):
        """Map from data qubit (i, j) to the canonical owner (row, h, index) of its edge."""
        owners = {}
        for row, hcol in self.nodes():
            for edge in self.spatial_edges(g, row, hcol):
                if edge.kind != FAR_NONE and edge.owner:
                    owners[edge.qubit] = (row, hcol, edge.index)
        return owners

    def _qubit_owners(self, g):
        owners = [0] * self.num_qubits
        for (i, j), (row, hcol, _) in self.qubit_edges(g).items():
            owners[i * self.distance + j] = self.node_index(row, hcol)
        return owners

    def qubit_owners(self, g):
        """Node index in a layer of the owner of each data qubit's edge, by i d + j."""
        return self._owners[g]
