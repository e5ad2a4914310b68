# Lattice surgery model: merged histories, rows, windows and frames

import copy
from dataclasses import dataclass, field

import numpy as np

from builder import TAG_ERASED, build, first_present, lost_pair_tag, tag_absent, tag_bottom
from decoder import GraphDecoder, GraphResult, Window, plan_windows
from lattice import (EDGE_DL, EDGE_DR, EDGE_TD, EDGE_TU, EDGE_UL, EDGE_UR, FAR_BOUNDARY_HIGH,
                     FAR_BOUNDARY_LOW, FAR_NODE, FAR_NONE, FAR_OPEN_TOP, FAR_OUTCOME_CUT,
                     FAR_SEAM, FAR_TIME_BOUNDARY, GRAPH_X, GRAPH_Z, NUM_GRAPHS, Lattice,
                     node_address)
from noise import NoiseSample, basis_graph, solve_gf2
from tableau import Tableau, pauli_on

NUM_TILES = 8
GRID_COLS = 4
MAX_LAYERS = 32

# Layer tag fields of merges
SIDE_WEST = 0
SIDE_EAST = 1
SIDE_NORTH = 2
SIDE_SOUTH = 3
PHASE_NONE = 0
PHASE_FIRST = 1
PHASE_MERGED = 2
PHASE_SPLIT = 3
TAG_PHASE_LSB = 8
TAG_SLOT_LSB = 10
TAG_SIDE_LSB = 12
TAG_OWNER = 1 << 14

# Seam word (detector row word 15) and seam store fields
SEAM_ROW_ERASURE = 14
SEAM_ROW_EDGE_ERASURE = 27
STORE_FACING_OWNER = 14
STORE_FACING_PARTNER = 20


def other_graph(g):
    return GRAPH_X if g == GRAPH_Z else GRAPH_Z


# Specifications of a run

@dataclass
class PatchSpec:
    tile: int
    alloc_round: int
    distance: int
    alloc_basis: str
    measure_round: int
    measure_basis: str
    p: float
    seed: int


@dataclass
class MergeSpec:
    """A merge of two neighbours from S to the split round E = S + L."""
    owner: int
    partner: int
    start: int
    length: int
    command_id: int = 0
    tile_a: int = None
    tile_b: int = None
    slot: int = 0

    @property
    def end(self):
        return self.start + self.length

    @property
    def vertical(self):
        return self.partner - self.owner == GRID_COLS

    @property
    def key(self):
        return (self.owner, self.start)


@dataclass(frozen=True)
class Planted:
    """An error placed by hand, before the measurements of its round.

    kind 'X' or 'Z' on data qubit where = (i, j) of tile; 'M' flips stabilizer where =
    (g, row, h) of tile; 'SX' or 'SZ' on seam qubit where = q, 'SE' erases seam qubit q
    (flag and random Pauli) and 'SM' flips seam stabilizer where = k of the merge whose
    owner is tile.
    """
    tile: int
    round: int
    kind: str
    where: tuple


class SeamGeometry:
    """Where the seam of a merge meets its two tiles."""

    def __init__(self, merge, distance):
        self.merge = merge
        self.d = distance
        self.lattice = Lattice(distance)
        self.owner = merge.owner
        self.partner = merge.partner
        self.vertical = merge.vertical
        self.measured = GRAPH_X if self.vertical else GRAPH_Z
        self.other = other_graph(self.measured)
        self.hcols = self.lattice.hcols

    def side(self, tile):
        if tile == self.owner:
            return SIDE_SOUTH if self.vertical else SIDE_EAST
        return SIDE_NORTH if self.vertical else SIDE_WEST

    def role(self, tile):
        """t of the seam-node rule: 0 for the west tile of ZZ and the south tile of XX."""
        return 0 if (tile == self.owner) != self.vertical else 1

    def facing_row(self, tile):
        return self.d if self.side(tile) in (SIDE_EAST, SIDE_SOUTH) else 0

    def merged_kind(self, tile):
        """Boundary kind of the merged edge in the measured graph."""
        return FAR_BOUNDARY_HIGH if self.side(tile) in (SIDE_EAST, SIDE_SOUTH) else \
            FAR_BOUNDARY_LOW

    def edge_qubit(self, tile, p):
        """Data qubit (i, j) of a tile at position p along its merged edge."""
        d = self.d
        near = d - 1 if tile == self.owner else 0
        return (near, p) if self.vertical else (p, near)

    def position(self, qubit):
        return qubit[1] if self.vertical else qubit[0]

    def seam_node(self, tile, p):
        return p + ((p + self.role(tile)) % 2)

    def chain(self, tile, h):
        row = self.facing_row(tile)
        return self.lattice.position(self.other, row, h) - 1

    def chain_tile(self, k):
        """Tile whose facing node is chain node k."""
        even_tile = self.partner if self.vertical else self.owner
        odd_tile = self.owner if self.vertical else self.partner
        return even_tile if k % 2 == 0 else odd_tile

    def store_bit(self, tile, h):
        return (STORE_FACING_OWNER if tile == self.owner else STORE_FACING_PARTNER) + h

    def stab_tile(self, k):
        return self.owner if k % 2 == self.role(self.owner) else self.partner

    def stab_qubits(self, k):
        """Tile data qubits of seam stabilizer k, as (tile, (i, j))."""
        tile = self.stab_tile(k)
        return tile, [self.edge_qubit(tile, p) for p in (k - 1, k) if 0 <= p < self.d]

    def boundary_qubit(self, tile):
        """The tile qubit on the seam graph's boundary edge of the tile's end chain node."""
        d = self.d
        if self.vertical:
            return (d - 1, d - 1) if tile == self.owner else (0, 0)
        return (0, d - 1) if tile == self.owner else (d - 1, 0)

    def facing_nodes(self, tile):
        """(h, node index in layer, chain k) of the tile's facing row in the other graph."""
        row = self.facing_row(tile)
        return [(h, self.lattice.node_index(row, h), self.chain(tile, h))
                for h in range(self.hcols)]


# Histories

class TileHistory:
    """Raw data of one patch: syndrome rounds A .. M - 1 and the readout at M."""

    def __init__(self, patch, lattice):
        self.patch = patch
        self.lattice = lattice
        rounds = patch.measure_round - patch.alloc_round
        self.rounds = rounds
        self.raw = [np.zeros((rounds, lattice.rows, lattice.hcols), dtype=np.uint8)
                    for _ in range(NUM_GRAPHS)]
        self.erased = np.zeros(rounds, dtype=bool)
        self.erasure = np.zeros((rounds + 1, lattice.distance, lattice.distance), dtype=bool)
        self.readout = None
        self.readout_erased = False
        self.truth = None
        self.seam = {}

    def index(self, round_number):
        return round_number - self.patch.alloc_round

    def noise_sample(self):
        patch = self.patch
        sample = NoiseSample(self.lattice, patch.alloc_round, patch.alloc_basis, self.rounds,
                             patch.measure_round, patch.measure_basis)
        sample.raw = self.raw
        sample.erased = self.erased
        sample.erasure = self.erasure
        sample.readout = self.readout
        return sample

    def readout_parity(self):
        lattice = self.lattice
        support = lattice.logical_z() if self.patch.measure_basis == "Z" else lattice.logical_x()
        return int(np.bitwise_xor.reduce([int(self.readout[i, j]) for i, j in support]))


class SeamHistory:
    """Seam field of the owner's packets from S to E, and the ideal values behind it."""

    def __init__(self, merge, geometry):
        self.merge = merge
        self.geometry = geometry
        d = geometry.d
        self.raw = np.zeros((merge.length, d + 1), dtype=np.uint8)
        self.erasure = np.zeros((merge.length + 1, d), dtype=bool)
        self.readout = np.zeros(d, dtype=np.uint8)
        self.truth = None
        self.ideal_readout = None
        self.split_erased = False


class RunHistory:
    """Physically consistent raw data of every patch and merge of a run.

    The ideal state is tracked as classical stabilizer values per tile, ideal seam values,
    and a tableau of the eight logical qubits; Pauli errors form a frame on top of it. A
    measurement reports its ideal value XOR the frame's anticommutation with it XOR a
    measurement error. Seam qubits are prepared at S in |+> (ZZ) or |0> (XX), so the other
    type's facing stabilizers continue; the seam stabilizers of round S are random with the
    product of the joint parity measured on the logical tableau. The truth of a result is
    its ideal value in the frame that the frame unit keeps, which includes the byproducts.
    """

    def __init__(self, patches, merges, seed, planted=(), dropped=()):
        self.patches = list(patches)
        self.merges = list(merges)
        self.rng = np.random.default_rng(seed)
        self.planted = {}
        for plant in planted:
            self.planted.setdefault((plant.tile, plant.round), []).append(plant)
        self.dropped = set(dropped)
        self.logical = Tableau(NUM_TILES, self.rng)
        self.lattices = {}
        self.tiles = []
        self.seams = []
        self._run()

    def lattice(self, distance):
        if distance not in self.lattices:
            self.lattices[distance] = Lattice(distance)
        return self.lattices[distance]

    def _logical(self, tiles, kind):
        return pauli_on(NUM_TILES, tiles, kind)

    def _run(self):
        patches = self.patches
        if not patches:
            return
        first = min(p.alloc_round for p in patches)
        last = max(p.measure_round for p in patches)
        live = {}
        seams = {}
        ideal_frame = [[0, 0] for _ in range(NUM_TILES)]
        allocs = {p.alloc_round: [] for p in patches}
        for p in patches:
            allocs[p.alloc_round].append(p)
        for r in range(first, last + 1):

            # Allocate patches
            for patch in sorted(allocs.get(r, []), key=lambda p: p.tile):
                if patch.tile in live:
                    raise ValueError(f"tile {patch.tile} allocated while live at {r}")
                lattice = self.lattice(patch.distance)
                history = TileHistory(patch, lattice)
                self.tiles.append(history)
                deterministic = basis_graph(patch.alloc_basis)
                ideal = [np.zeros(lattice.nodes_per_layer, dtype=np.uint8)
                         for _ in range(NUM_GRAPHS)]
                ideal[other_graph(deterministic)] = self.rng.integers(
                    0, 2, lattice.nodes_per_layer).astype(np.uint8)
                live[patch.tile] = {
                    "history": history, "lattice": lattice, "ideal": ideal,
                    "frame": [np.zeros(lattice.num_qubits, dtype=np.uint8)
                              for _ in range(NUM_GRAPHS)],
                    "rng": np.random.default_rng(patch.seed), "merge": None}
                self.logical.reset(patch.tile, patch.alloc_basis)
                ideal_frame[patch.tile] = [0, 0]

            # Draw data errors: frame[0] holds X errors, which the Z graph sees
            for tile in sorted(live):
                state = live[tile]
                patch = state["history"].patch
                n = state["lattice"].num_qubits
                for g in range(NUM_GRAPHS):
                    state["frame"][g] ^= (state["rng"].random(n) < patch.p).astype(np.uint8)
                for plant in self.planted.get((tile, r), []):
                    if plant.kind in ("X", "Z"):
                        i, j = plant.where
                        g = GRAPH_Z if plant.kind == "X" else GRAPH_X
                        state["frame"][g][i * patch.distance + j] ^= 1

            # Start merges
            for merge in sorted(self.merges, key=lambda m: m.owner):
                if merge.start != r:
                    continue
                owner = live[merge.owner]
                partner = live[merge.partner]
                d = owner["lattice"].distance
                if partner["lattice"].distance != d:
                    raise ValueError("merged tiles have different distances")
                geometry = SeamGeometry(merge, d)
                seam = SeamHistory(merge, geometry)
                self.seams.append(seam)
                kind = "X" if merge.vertical else "Z"
                value, _ = self.logical.measure(*self._logical([merge.owner, merge.partner],
                                                               kind))
                frame_bit = 0 if merge.vertical else 1
                seam.truth = (value ^ ideal_frame[merge.owner][frame_bit]
                              ^ ideal_frame[merge.partner][frame_bit])
                product = value ^ int(np.bitwise_xor.reduce(owner["ideal"][geometry.measured]))
                stabs = self.rng.integers(0, 2, d + 1).astype(np.uint8)
                stabs[d] ^= int(np.bitwise_xor.reduce(stabs)) ^ product
                seams[merge.key] = {"seam": seam, "geometry": geometry, "ideal": stabs,
                                    "frame": [np.zeros(d, dtype=np.uint8) for _ in range(2)]}
                owner["merge"] = seams[merge.key]
                partner["merge"] = seams[merge.key]
                for tile in (merge.owner, merge.partner):
                    live[tile]["history"].seam[merge.key] = seam

            # Draw seam errors, the owner's rate
            for key, state in sorted(seams.items()):
                merge = state["seam"].merge
                p = live[merge.owner]["history"].patch.p
                d = state["geometry"].d
                for g in range(2):
                    state["frame"][g] ^= (self.rng.random(d) < p).astype(np.uint8)
                for plant in self.planted.get((merge.owner, r), []):
                    if plant.kind in ("SX", "SZ"):
                        g = GRAPH_Z if plant.kind == "SX" else GRAPH_X
                        state["frame"][g][plant.where[0]] ^= 1
                    if plant.kind == "SE":
                        q = plant.where[0]
                        state["seam"].erasure[r - merge.start, q] = True
                        for g in range(2):
                            state["frame"][g][q] ^= int(self.rng.integers(0, 2))

            # Split merges: read the seam qubits in the other basis
            for key in sorted(seams):
                state = seams[key]
                seam = state["seam"]
                merge = seam.merge
                if merge.end != r:
                    continue
                geometry = state["geometry"]
                d = geometry.d
                ideal = self.rng.integers(0, 2, d).astype(np.uint8)
                seam.ideal_readout = ideal
                seam.readout = ideal ^ state["frame"][geometry.other]
                seam.split_erased = (merge.owner, r) in self.dropped
                for tile in (merge.owner, merge.partner):
                    tile_ideal = live[tile]["ideal"][geometry.other]
                    for h, node, k in geometry.facing_nodes(tile):
                        tile_ideal[node] ^= ideal[k] ^ ideal[k + 1]
                byproduct = int(ideal[0])
                if byproduct:
                    kind = "X" if merge.vertical else "Z"
                    self.logical.pauli(*self._logical([merge.owner], kind))
                    ideal_frame[merge.owner][1 if merge.vertical else 0] ^= 1
                live[merge.owner]["merge"] = None
                live[merge.partner]["merge"] = None
                del seams[key]

            # Measure the stabilizers of every live tile
            for tile in sorted(live):
                state = live[tile]
                history = state["history"]
                patch = history.patch
                lattice = state["lattice"]
                t = history.index(r)
                if r == patch.measure_round:
                    continue
                merged = state["merge"]
                for g in range(NUM_GRAPHS):
                    values = state["ideal"][g] ^ ((lattice.support[g].astype(np.int32)
                                                   @ state["frame"][g]) & 1).astype(np.uint8)
                    if merged is not None:
                        geometry = merged["geometry"]
                        if g == geometry.other:
                            seam_frame = merged["frame"][g]
                            for h, node, k in geometry.facing_nodes(tile):
                                values[node] ^= seam_frame[k] ^ seam_frame[k + 1]
                    values ^= (state["rng"].random(values.shape) < patch.p).astype(np.uint8)
                    history.raw[g][t] = values.reshape(lattice.rows, lattice.hcols)
                for plant in self.planted.get((tile, r), []):
                    if plant.kind == "M":
                        g, row, h = plant.where
                        history.raw[g][t, row, h] ^= 1
                if (tile, r) in self.dropped:
                    history.erased[t] = True

            # Measure the seam stabilizers
            for key, state in sorted(seams.items()):
                seam = state["seam"]
                merge = seam.merge
                geometry = state["geometry"]
                g = geometry.measured
                d = geometry.d
                values = state["ideal"].copy()
                for k in range(d + 1):
                    tile, qubits = geometry.stab_qubits(k)
                    frame = live[tile]["frame"][g]
                    for i, j in qubits:
                        values[k] ^= frame[i * d + j]
                    for q in (k - 1, k):
                        if 0 <= q < d:
                            values[k] ^= state["frame"][g][q]
                p = live[merge.owner]["history"].patch.p
                values ^= (self.rng.random(d + 1) < p).astype(np.uint8)
                for plant in self.planted.get((merge.owner, r), []):
                    if plant.kind == "SM":
                        values[plant.where[0]] ^= 1
                seam.raw[r - merge.start] = values

            # Read out measured patches
            for tile in sorted(live):
                state = live[tile]
                history = state["history"]
                patch = history.patch
                if r != patch.measure_round:
                    continue
                lattice = state["lattice"]
                measured = basis_graph(patch.measure_basis)
                value, _ = self.logical.measure(*self._logical([tile], patch.measure_basis))
                history.truth = value ^ ideal_frame[tile][1 if patch.measure_basis == "Z" else 0]
                logical = lattice.logical_z() if measured == GRAPH_Z else lattice.logical_x()
                row = np.zeros(lattice.num_qubits, dtype=np.uint8)
                for i, j in logical:
                    row[i * lattice.distance + j] = 1
                matrix = np.vstack((lattice.support[measured], row))
                rhs = np.concatenate((state["ideal"][measured], [value])).astype(np.uint8)
                pattern = solve_gf2(matrix, rhs)
                gauge_bits = self.rng.integers(0, 2, lattice.support[other_graph(measured)]
                                               .shape[0])
                pattern ^= ((gauge_bits @ lattice.support[other_graph(measured)]
                             .astype(np.int64)) & 1).astype(np.uint8)
                state_bits = pattern ^ state["frame"][measured]
                history.readout = state_bits.reshape(lattice.distance, lattice.distance)
                history.readout_erased = (tile, r) in self.dropped
                del live[tile]
        if live or seams:
            raise ValueError("patches or merges are still open at the end of the run")


# Detector rows with merges

class MergedRows:
    """Detector rows of one patch, with the merge fields of the layer tags and word 15."""

    def __init__(self, history, seams):
        self.history = history
        rows = build(history.noise_sample())
        self.rows = rows
        self.lattice = rows.lattice
        self.first_round = rows.first_round
        self.tags = rows.tags.astype(np.uint32)
        total = len(rows)
        self.seam_word = np.zeros(total, dtype=np.uint64)
        self.merges = []
        self.seams = {}
        patch = history.patch
        tile = patch.tile
        for seam in seams:
            merge = seam.merge
            if tile not in (merge.owner, merge.partner):
                continue

            # Skip the merges of the tile's other patches
            if not patch.alloc_round <= merge.start <= patch.measure_round:
                continue
            geometry = seam.geometry
            self.merges.append(geometry)
            self.seams[merge.key] = seam
            for r in range(merge.start, merge.end + 1):
                t = history.index(r)
                phase = (PHASE_FIRST if r == merge.start else
                         PHASE_SPLIT if r == merge.end else PHASE_MERGED)
                tag = (phase << TAG_PHASE_LSB | merge.slot << TAG_SLOT_LSB
                       | geometry.side(tile) << TAG_SIDE_LSB)
                if tile == merge.owner:
                    tag |= TAG_OWNER
                self.tags[t] |= tag
                erased = bool(self.tags[t] & TAG_ERASED)
                i, j = geometry.boundary_qubit(tile)
                if not erased and history.erasure[t, i, j]:
                    self.seam_word[t] |= np.uint64(1 << SEAM_ROW_EDGE_ERASURE)
            if tile == merge.owner:
                self._owner_words(history, seam)

    def _owner_words(self, history, seam):
        merge = seam.merge
        d = seam.geometry.d
        previous = np.zeros(d + 1, dtype=np.uint8)
        for r in range(merge.start, merge.end + 1):
            t = history.index(r)
            if self.tags[t] & TAG_ERASED:
                continue
            word = 0
            if r == merge.end:
                bits = seam.readout
            else:
                raw = seam.raw[r - merge.start]
                bits = np.zeros(d + 1, dtype=np.uint8) if r == merge.start else raw ^ previous
                previous = raw
            for k in np.flatnonzero(bits):
                word |= 1 << int(k)
            for q in np.flatnonzero(seam.erasure[r - merge.start]):
                word |= 1 << (SEAM_ROW_ERASURE + int(q))
            self.seam_word[t] |= np.uint64(word)

    def __len__(self):
        return len(self.tags)

    def erased(self, round_number):
        t = round_number - self.first_round
        return 0 <= t < len(self.tags) and bool(self.tags[t] & TAG_ERASED)

    def det(self, g, round_number):
        return self.rows.det[g][round_number - self.first_round]

    def window(self, start, layers, commit_layers, final, carry):
        offset = start - self.first_round
        det = [self.rows.det[g][offset:offset + layers] for g in range(NUM_GRAPHS)]
        return Window(self.lattice, det, self.rows.erasure[offset:offset + layers],
                      self.tags[offset:offset + layers], commit_layers, final, carry, start)


# Windows of a patch with merges

def plan_patch_windows(alloc_round, distance, splits, measure_round):
    """Windows of a patch as (start, layers, commit layers, final), spans ending at splits."""
    d = distance
    windows = []
    start = alloc_round
    for split in sorted(splits):
        while start <= split:
            n = split - start + 1
            if n >= 2 * d:
                commit = d
            elif n <= MAX_LAYERS - d:
                commit = n
            else:
                commit = n - d
            last = start + commit + d - 1
            if start <= measure_round <= last:
                windows.append((start, measure_round - start + 1, measure_round - start + 1,
                                True))
                return windows
            windows.append((start, commit + d, commit, False))
            start += commit
    windows += list(plan_windows(start, d, measure_round, measure_round))
    return windows


class TileCommit:
    """Commit record of a tile window, as the extended commit record gives it."""

    def __init__(self, tile, start, layers, commit_layers, final):
        self.tile = tile
        self.first_round = start
        self.layers = layers
        self.commit_layers = commit_layers
        self.final = final
        self.cut = [0, 0]
        self.segment_valid = 0
        self.segment_layer = 0
        self.cut_late = [0, 0]
        self.facing = 0
        self.offset = [0, 0]
        self.cut_high = [0, 0]
        self.cut_high_late = [0, 0]
        self.crossings = []
        self.corrections = []
        self.aborted = False

    @property
    def last_round(self):
        return self.first_round + self.commit_layers - 1

    def fields(self):
        return (self.first_round, self.commit_layers, int(self.final), self.cut[0], self.cut[1],
                self.segment_valid, self.segment_layer, self.cut_late[0], self.cut_late[1],
                self.facing, self.offset[0], self.offset[1], self.cut_high[0], self.cut_high[1],
                self.cut_high_late[0], self.cut_high_late[1])


class MergeGraphDecoder(GraphDecoder):
    """Growth and peeling of one graph of a tile window that meets merges."""

    def __init__(self, window, g, tile, geometries, facing=None):
        super().__init__(window, g)
        self.tile = tile
        self.geometries = geometries
        self.rounds = [window.first_round + layer for layer in range(window.num_layers)]
        self.info = {}
        self.facing = facing or {}
        self.seam_far = {}

    def root_rank(self, key):
        # A seam edge into a facing node goes first when the node's own detector is set, and
        # after the other boundary edges when it is clear
        far = self.seam_far.get(key)
        if far is None:
            return (1, key)
        return (0 if self.facing.get(far, 0) else 2, key)

    def merge_at(self, round_number):
        for geometry in self.geometries:
            merge = geometry.merge
            if merge.start <= round_number <= merge.end:
                return geometry
        return None

    def hidden(self, layer, row):
        if not 0 <= layer < self.window.num_layers:
            return None
        return self.hidden_round(self.rounds[layer], row)

    def hidden_round(self, round_number, row):
        """Merge whose seam region holds the facing-row node of this row and round."""
        geometry = self.merge_at(round_number)
        if geometry is None or self.g != geometry.other or row != geometry.facing_row(self.tile):
            return None
        return geometry

    def exists(self, node):
        layer, local = divmod(node, self.layer_nodes)
        return self.present[layer] and self.hidden(layer, local // self.lattice.hcols) is None

    def _seam_target(self, geometry, round_number, row, hcol):
        return (geometry.merge.key, round_number, geometry.store_bit(self.tile, hcol))

    def incident(self, node):
        edges = self.cache.get(node)
        if edges is not None:
            return edges
        lattice = self.lattice
        layer, local = divmod(node, self.layer_nodes)
        row, hcol = divmod(local, lattice.hcols)
        r = self.rounds[layer]
        edges = []

        # Time down
        kind = self.td_kind[layer]
        zero = self.td_zero[layer]
        if kind == FAR_NODE:
            far = node - self.layer_nodes
            geometry = self.hidden(layer - 1, row)
            if geometry is not None:
                key = node * 8 + EDGE_TD
                self.info[key] = (None, self._seam_target(geometry, r - 1, row, hcol))
                edges.append((EDGE_TD, FAR_SEAM, -1, key, zero))
            else:
                edges.append((EDGE_TD, kind, far, far * 8 + EDGE_TU, zero))
        elif kind != FAR_NONE:
            key = node * 8 + EDGE_TD
            self.info[key] = (None, None)
            edges.append((EDGE_TD, kind, -1, key, zero))

        # Spacelike edges
        base = layer * self.layer_nodes
        flags = self.erasure[layer]
        geometry = self.merge_at(r)
        for index, kind, far_local, at_far, key_index, qubit in self.template[local]:
            zero = bool(flags[qubit])
            if kind == FAR_NODE:
                far_row = far_local // lattice.hcols
                far_geometry = self.hidden(layer, far_row)
                if far_geometry is not None:
                    key = node * 8 + index
                    self.info[key] = (qubit, self._seam_target(far_geometry, r, far_row,
                                                               far_local % lattice.hcols))
                    self.seam_far[key] = (r, far_row, far_local % lattice.hcols)
                    edges.append((index, FAR_SEAM, -1, key, zero))
                    continue
                far = base + far_local
                key = (far if at_far else node) * 8 + key_index
                self.info[key] = (qubit, None)
                edges.append((index, kind, far, key, zero))
                continue
            key = node * 8 + index
            if (geometry is not None and self.g == geometry.measured
                    and kind == geometry.merged_kind(self.tile)
                    and geometry.merge.start <= r < geometry.merge.end):
                if r == geometry.merge.start:
                    self.info[key] = (qubit, None)
                    edges.append((index, FAR_OUTCOME_CUT, -1, key, zero))
                else:
                    d = lattice.distance
                    p = geometry.position(divmod(qubit, d))
                    k = geometry.seam_node(self.tile, p)
                    self.info[key] = (qubit, (geometry.merge.key, r, k))
                    edges.append((index, FAR_SEAM, -1, key, zero))
                continue
            self.info[key] = (qubit, None)
            edges.append((index, kind, -1, key, zero))

        # Time up; the TU edge of the last layer into a seam row is a seam edge, not an open top
        kind = self.tu_kind[layer]
        zero = self.tu_zero[layer]
        key = node * 8 + EDGE_TU
        if kind == FAR_OPEN_TOP:
            geometry = self.hidden_round(r + 1, row)
            if geometry is not None:
                self.info[key] = (None, self._seam_target(geometry, r + 1, row, hcol))
                edges.append((EDGE_TU, FAR_SEAM, -1, key, zero))
                kind = FAR_NONE
        if kind == FAR_NODE:
            geometry = self.hidden(layer + 1, row)
            if geometry is not None:
                self.info[key] = (None, self._seam_target(geometry, r + 1, row, hcol))
                edges.append((EDGE_TU, FAR_SEAM, -1, key, zero))
            else:
                self.info[key] = (None, None)
                edges.append((EDGE_TU, kind, node + self.layer_nodes, key, zero))
        elif kind != FAR_NONE:
            self.info[key] = (None, None)
            edges.append((EDGE_TU, kind, -1, key, zero))
        edges = tuple(edges)
        self.cache[node] = edges
        return edges

    def defects_of_window(self):
        return [node for node in super().defects_of_window() if self.exists(node)]

    def grow_zero_weight(self):
        window = self.window
        layers = set()
        for layer in range(window.num_layers):
            if window.tags[layer] & TAG_ERASED or window.erasure[layer].any():
                layers.update((layer - 1, layer, layer + 1))
        for layer in sorted(layers):
            if not 0 <= layer < window.num_layers or not self.present[layer]:
                continue
            base = layer * self.layer_nodes
            for node in range(base, base + self.layer_nodes):
                if not self.exists(node):
                    continue
                for index, kind, far, key, zero in self.incident(node):
                    if zero and self.growth.get(key, 0) != 2:
                        self.growth[key] = 2
                        self.join(node, kind, far)

    def decode_commit(self, record, r4):
        """Decode and fold the committed flips into the commit record."""
        g = self.g
        lattice = self.lattice
        d = lattice.distance
        result = GraphResult()
        self.defect_list = self.defects_of_window()
        self.defect = {node: 1 for node in self.defect_list}
        self.grow_zero_weight()
        self.grow()
        self.peel(result)
        commit = self.window.commit_layers
        carry = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
        segment = record.first_round + record.segment_layer if record.segment_valid else None
        for key, kind in result.flips:
            node, index = divmod(key, 8)
            layer, local = divmod(node, self.layer_nodes)
            row, hcol = divmod(local, lattice.hcols)
            late_seam = r4 and layer == commit and index == EDGE_TD and kind == FAR_SEAM
            if layer >= commit and not late_seam:
                continue
            record.corrections.append((g, node_address(layer, row, hcol), index))
            if (index == EDGE_TU and kind == FAR_NODE and layer == commit - 1) or late_seam:
                carry[row, hcol] ^= 1
            qubit, target = self.info[key]
            if qubit is not None:
                i, j = divmod(qubit, d)
                across = j if g == GRAPH_Z else i
                late = segment is not None and self.rounds[layer] >= segment
                if across == 0:
                    cut = record.cut_late if late else record.cut
                    cut[g] ^= 1
                if across == d - 1:
                    cut = record.cut_high_late if late else record.cut_high
                    cut[g] ^= 1
            if kind == FAR_OUTCOME_CUT:
                record.facing ^= 1
            if (index == EDGE_TD and kind == FAR_TIME_BOUNDARY
                    and self.window.tags[layer] & tag_bottom(g)):
                record.offset[g] ^= 1
            if kind == FAR_SEAM:
                record.crossings.append(target)
        return carry


def tile_record(rows, tile, start, layers, commit, final):
    """Empty commit record of a tile window, with the merge segment of its commit region."""
    record = TileCommit(tile, start, layers, commit, final)
    last = start + commit - 1
    for geometry in rows.merges:
        if start <= geometry.merge.start <= last:
            record.segment_valid = 1
            record.segment_layer = geometry.merge.start - start
    return record


def facing_detectors(rows, tile, g):
    """Detectors of the tile's own facing-row nodes in the seam region, as {(round, row, h):
    bit}; the nodes of round E are closed with the seam readouts."""
    facing = {}
    for geometry in rows.merges:
        if g != geometry.other:
            continue
        merge = geometry.merge
        seam = rows.seams[merge.key]
        row = geometry.facing_row(tile)
        for r in range(merge.start, merge.end + 1):
            if rows.erased(r):
                continue
            det = rows.det(g, r)
            for h, node, k in geometry.facing_nodes(tile):
                bit = int(det[row, h])
                if r == merge.end and not seam.split_erased:
                    bit ^= int(seam.readout[k]) ^ int(seam.readout[k + 1])
                facing[(r, row, h)] = bit
    return facing


def decode_tile_window(rows, tile, start, layers, commit, final, carry):
    """Decode one tile window with merges; returns the commit record and the carry row."""
    window = rows.window(start, layers, commit, final, carry)
    record = tile_record(rows, tile, start, layers, commit, final)
    last = start + commit - 1
    r4 = not final and any(geometry.merge.end == last for geometry in rows.merges)
    lattice = rows.lattice
    carry_out = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
    for g in range(NUM_GRAPHS):
        decoder = MergeGraphDecoder(window, g, tile, rows.merges, facing_detectors(rows, tile, g))
        carry_out[g] = decoder.decode_commit(record, r4)
    record.corrections.sort()
    return record, carry_out


# Seam windows

class SeamCommit:
    def __init__(self, owner, start, layers, commit_layers, final):
        self.tile = owner
        self.first_round = start
        self.layers = layers
        self.commit_layers = commit_layers
        self.final = final
        self.outcome_cut = 0
        self.byproduct = 0
        self.closure = [0, 0]
        self.aborted = False
        self.corrections = []
        self.carry_in = None
        self.carry_out = None

    @property
    def last_round(self):
        return self.first_round + self.layers - 1


class SeamGraphDecoder(GraphDecoder):
    """Growth and peeling of one seam graph of one seam window."""

    def __init__(self, context, g, start, layers, commit_layers, final, carry):
        geometry = context.geometry
        self.context = context
        self.geometry = geometry
        self.g = g
        self.start = start
        self.num_layers = layers
        self.commit_layers = commit_layers
        self.final = final
        self.carry_in = carry
        merge = geometry.merge
        d = geometry.d
        self.d = d
        self.measured = g == geometry.measured
        self.layer_nodes = d + 1 if self.measured else d - 1
        if self.measured:
            self.first_present, self.last_present = merge.start + 1, merge.end - 1
        else:
            self.first_present, self.last_present = merge.start, merge.end
        self.growth = {}
        self.parent = {}
        self.parity = {}
        self.boundary = set()
        self.members = {}
        self.cache = {}

    def round_of(self, layer):
        return self.start + layer

    def present(self, layer):
        return (0 <= layer < self.num_layers
                and self.first_present <= self.round_of(layer) <= self.last_present)

    def erased(self, round_number):
        return self.context.erased(round_number)

    def incident(self, node):
        edges = self.cache.get(node)
        if edges is not None:
            return edges
        layer, k = divmod(node, self.layer_nodes)
        r = self.round_of(layer)
        merge = self.geometry.merge
        context = self.context
        last_k = self.layer_nodes - 1
        edges = []

        # Time down
        key = node * 8 + EDGE_TD
        if self.measured and r == merge.start + 1:
            zero = self.erased(r) or self.erased(r - 1)
            edges.append((EDGE_TD, FAR_TIME_BOUNDARY, -1, key, zero))
        elif layer > 0 and self.present(layer - 1):
            far = node - self.layer_nodes
            zero = self.erased(r) or self.erased(r - 1)
            edges.append((EDGE_TD, FAR_NODE, far, far * 8 + EDGE_TU, zero))

        # Low tile-qubit edge, then the seam qubit to k - 1 (indices of both ends add to 5)
        if not self.measured and k == 0:
            edges.append((EDGE_UL, FAR_BOUNDARY_LOW, -1, node * 8 + EDGE_UL,
                          context.edge_erased(r, self.geometry.chain_tile(0))))
        if k > 0:
            edges.append((EDGE_UR, FAR_NODE, node - 1, (node - 1) * 8 + EDGE_DL,
                          context.seam_erased(r, k if not self.measured else k - 1)))
        elif not self.measured:
            edges.append((EDGE_UR, FAR_BOUNDARY_LOW, -1, node * 8 + EDGE_UR,
                          context.seam_erased(r, 0)))

        # Seam qubit to k + 1, then the high tile-qubit edge
        if k < last_k:
            edges.append((EDGE_DL, FAR_NODE, node + 1, node * 8 + EDGE_DL,
                          context.seam_erased(r, k if self.measured else k + 1)))
        elif not self.measured:
            edges.append((EDGE_DL, FAR_BOUNDARY_HIGH, -1, node * 8 + EDGE_DL,
                          context.seam_erased(r, self.d - 1)))
        if not self.measured and k == last_k:
            edges.append((EDGE_DR, FAR_BOUNDARY_HIGH, -1, node * 8 + EDGE_DR,
                          context.edge_erased(r, self.geometry.chain_tile(last_k))))

        # Time up
        key = node * 8 + EDGE_TU
        if self.measured and r == merge.end - 1:
            edges.append((EDGE_TU, FAR_TIME_BOUNDARY, -1, key, self.erased(r)))
        elif layer == self.num_layers - 1:
            if not self.final:
                edges.append((EDGE_TU, FAR_OPEN_TOP, -1, key, self.erased(r)))
        elif self.present(layer + 1):
            zero = self.erased(r) or self.erased(r + 1)
            edges.append((EDGE_TU, FAR_NODE, node + self.layer_nodes, key, zero))
        edges = tuple(edges)
        self.cache[node] = edges
        return edges

    def _defects(self):
        context = self.context
        defects = []
        for layer in range(self.num_layers):
            if not self.present(layer):
                continue
            r = self.round_of(layer)
            bits = context.seam_defects(self.g, r)
            if layer == 0:
                bits = bits ^ self.carry_in
            for k in np.flatnonzero(bits):
                defects.append(layer * self.layer_nodes + int(k))
        return defects

    def decode_commit(self, record):
        result = GraphResult()
        self.defect_list = self._defects()
        self.defect = {node: 1 for node in self.defect_list}
        for node in sorted({n for layer in range(self.num_layers) if self.present(layer)
                            for n in range(layer * self.layer_nodes,
                                           (layer + 1) * self.layer_nodes)}):
            for index, kind, far, key, zero in self.incident(node):
                if zero and self.growth.get(key, 0) != 2:
                    self.growth[key] = 2
                    self.join(node, kind, far)
        self.grow()
        self.peel(result)
        carry = np.zeros(self.layer_nodes, dtype=np.uint8)
        for key, kind in result.flips:
            node, index = divmod(key, 8)
            layer, k = divmod(node, self.layer_nodes)
            if layer >= self.commit_layers:
                continue
            record.corrections.append((self.g, node_address(layer, k, 0), index))
            if index == EDGE_TU and kind == FAR_NODE and layer == self.commit_layers - 1:
                carry[k] ^= 1
            if self.measured and index == EDGE_TD and kind == FAR_TIME_BOUNDARY:
                record.outcome_cut ^= 1
            if not self.measured and kind == FAR_BOUNDARY_LOW:
                record.byproduct ^= 1

            # Count a spacelike flip on the side of each chain node that it touches
            if not self.measured and index != EDGE_TD and index != EDGE_TU:
                record.closure[k % 2] ^= 1
                if kind == FAR_NODE:
                    record.closure[(k + 1) % 2] ^= 1
        return carry


class SeamContext:
    """What the seam decoder reads of one merge: both tiles' rows and the seam store."""

    def __init__(self, seam, owner_rows, partner_rows, store):
        self.seam = seam
        self.geometry = seam.geometry
        self.rows = {seam.merge.owner: owner_rows, seam.merge.partner: partner_rows}
        self.owner_rows = owner_rows
        self.store = store

    def erased(self, round_number):
        return any(rows.erased(round_number) for rows in self.rows.values())

    def _word(self, round_number):
        rows = self.owner_rows
        return int(rows.seam_word[round_number - rows.first_round])

    def seam_erased(self, round_number, q):
        return bool((self._word(round_number) >> (SEAM_ROW_ERASURE + q)) & 1)

    def edge_erased(self, round_number, tile):
        rows = self.rows[tile]
        word = int(rows.seam_word[round_number - rows.first_round])
        return bool((word >> SEAM_ROW_EDGE_ERASURE) & 1)

    def seam_defects(self, g, round_number):
        geometry = self.geometry
        merge = geometry.merge
        d = geometry.d
        store = self.store.get((merge.key, round_number), 0)
        word = self._word(round_number)
        if g == geometry.measured:
            bits = np.array([(word >> k) & 1 for k in range(d + 1)], dtype=np.uint8)
            return bits ^ np.array([(store >> k) & 1 for k in range(d + 1)], dtype=np.uint8)
        bits = np.zeros(d - 1, dtype=np.uint8)
        for tile in (merge.owner, merge.partner):
            det = self.rows[tile].det(g, round_number)
            row = geometry.facing_row(tile)
            for h, node, k in geometry.facing_nodes(tile):
                bits[k] = det[row, h] ^ ((store >> geometry.store_bit(tile, h)) & 1)
        if round_number == merge.end:
            for k in range(d - 1):
                bits[k] ^= ((word >> k) & 1) ^ ((word >> (k + 1)) & 1)
        return bits


def seam_plan(merge, distance):
    """Seam windows of a merge, planned as a static patch from S read out at E."""
    return list(plan_windows(merge.start, distance, merge.end, merge.end))


def decode_seam(context, aborted=frozenset()):
    """Seam windows of one merge; a window whose first round is in aborted commits nothing
    and reports 0, and the next one starts from a zero carry row."""
    geometry = context.geometry
    merge = geometry.merge
    d = geometry.d
    zero = {geometry.measured: np.zeros(d + 1, dtype=np.uint8),
            geometry.other: np.zeros(d - 1, dtype=np.uint8)}
    carry = dict(zero)
    records = []
    for start, layers, commit, final in seam_plan(merge, d):
        record = SeamCommit(merge.owner, start, layers, commit, final)
        records.append(record)
        record.carry_in = dict(carry)
        if start in aborted:
            record.aborted = True
            carry = dict(zero)
            record.carry_out = dict(zero)
            continue
        for g in (GRAPH_Z, GRAPH_X):
            decoder = SeamGraphDecoder(context, g, start, layers, commit, final, carry[g])
            carry[g] = decoder.decode_commit(record)
        record.carry_out = dict(carry)
        record.corrections.sort()
    return records


# Frames and outcomes

@dataclass(frozen=True)
class FrameState:
    through: int
    live: int
    untrusted: int
    z: int
    x: int


@dataclass
class MergeResult:
    merge: MergeSpec
    raw_product: int = 0
    outcome_cut: int = 0
    facing: int = 0
    frame_terms: int = 0
    value: int = 0
    untrusted: int = 0
    byproduct: int = 0
    seam_readout: int = 0
    closure: dict = field(default_factory=dict)
    truth: int = 0
    seam_aborted: bool = False
    split_erased: bool = False
    formed: int = 0
    completed: int = 0
    seam_records: list = field(default_factory=list)


# Raw words that a rebuild meets lost: the raw header of a round of the window, that header and
# the round's detector header, a payload word of a round of the window, or a payload word of
# the row before the window
REBUILD_HEADER = "header"
REBUILD_PAIR = "pair"
REBUILD_PAYLOAD = "payload"
REBUILD_BEFORE = "before"


@dataclass(frozen=True)
class Rebuild:
    """A tile window restarted for an uncorrectable detector-ring word, whose rebuild meets
    the raw word of a round lost. With seam set, the window is a seam window, named by its
    first round, whose rebuild of the tile's rows meets it."""
    tile: int
    window: int
    kind: str
    round: int
    seam: bool = False


@dataclass
class AllocEvent:
    sent_round: int
    product_round: int
    erased: bool


@dataclass
class ReadoutResult:
    patch: PatchSpec
    raw_parity: int = 0
    value: int = 0
    untrusted: int = 0
    truth: int = 0
    erased: bool = False


# Rounds after a split round at which a missing packet of it is erased
REPLAY_DEADLINE = 6


class SurgeryRun:
    """Packets, windows, commit records, frames and outcomes of a run with merges.

    deadline_pulses lists spans (X, Y) of current rounds in which DEADLINES.HARD_DEADLINE is
    1 round. A window is aborted when its deadline round, one round after the last layer L
    that the deadline counts from, lies in a span: a tile window at L + 1, as the last layer
    is built only after the packet of round L has arrived, and a seam window one round after
    the last layer of the later tile window that commits its last round. The caller keeps
    every other window at least two rounds away from a span's ends.

    seam_aborts lists seam windows (owner, S, first round) that are aborted for a cause other
    than a deadline, such as an uncorrectable seam store word, or (owner, S, first round,
    round) for a seam window aborted at its hard deadline in that round.

    read_erased lists the tile-rounds of dropped that arrive and are erased when the builder
    reads their raw row, which is lost to an uncorrectable word. A split round among them marks
    both frames when it is built rather than at its replay deadline.

    window_aborts lists tile windows (tile, first round, round) that the scenario has aborted
    at their hard deadline in that round, later than one round after their last layer, for
    example because they wait for a dropped round.
    """

    def __init__(self, patches, merges, seed, planted=(), dropped=(), deadline_pulses=(),
                 seam_aborts=(), rebuilds=(), read_erased=(), window_aborts=()):
        self.patches = list(patches)
        self.read_erased = set(read_erased)
        self.window_aborts = {(tile, first): round_number
                              for tile, first, round_number in window_aborts}
        self.rebuilds = list(rebuilds)
        self.rebuilt_readouts = set()
        self.rebuilt_erased = {}
        self.rebuilt_alloc_erased = {}
        self.merges = sorted(merges, key=lambda m: (m.start, m.owner))
        self._assign_slots()
        self.deadline_pulses = list(deadline_pulses)
        self.seam_aborts = {tuple(entry[:3]) for entry in seam_aborts}
        self.seam_abort_rounds = {tuple(entry[:3]): entry[3] for entry in seam_aborts
                                  if len(entry) > 3}
        self.history = RunHistory(self.patches, self.merges, seed, planted, dropped)
        self.rows = {}
        self.windows = {}
        self.commits = {}
        self.store = {}
        for history in self.history.tiles:
            patch = history.patch
            key = (patch.tile, patch.alloc_round)
            rows = MergedRows(history, self.history.seams)
            self.rows[key] = rows
            splits = [g.merge.end for g in rows.merges]
            self.windows[key] = plan_patch_windows(patch.alloc_round, patch.distance, splits,
                                                   patch.measure_round)
            rebuilt = self._rebuilt_rows(history, rows, self.windows[key])
            self.commits[key] = self._decode_patch(patch, rows, self.windows[key], rebuilt)
        self.seam_records = {}
        self.seam_deadline_layer = {}
        self.seam_owner_rows = {}
        for seam in self.history.seams:
            merge = seam.merge
            owner = self._rows_at(merge.owner, merge.start)
            partner = self._rows_at(merge.partner, merge.start)
            aborted = set()
            for start, layers, commit, final in seam_plan(merge, seam.geometry.d):
                last = start + layers - 1
                layer = max(self._committing_window(tile, last)[1]
                            for tile in (merge.owner, merge.partner))
                self.seam_deadline_layer[(merge.key, start)] = layer
                if self.pulsed(layer) or (merge.owner, merge.start, start) in self.seam_aborts:
                    aborted.add(start)
            owner = self._seam_rebuilt_rows(merge, merge.owner, owner)
            partner = self._seam_rebuilt_rows(merge, merge.partner, partner)
            self.seam_owner_rows[merge.key] = owner
            context = SeamContext(seam, owner, partner, self.store)
            self.seam_records[merge.key] = decode_seam(context, aborted)
        self._alloc_events()
        self._frames()

    def split_erasure_delay(self, merge):
        """Rounds from E to the erasure of the owner's split round."""
        return 0 if (merge.owner, merge.end) in self.read_erased else REPLAY_DEADLINE

    def abort_round(self, tile, record):
        """Round whose events come after the abort of a tile window."""
        last = record.first_round + record.layers - 1
        return self.window_aborts.get((tile, record.first_round), last)

    def pulsed(self, last_layer):
        return any(x <= last_layer + 1 < y for x, y in self.deadline_pulses)

    def _assign_slots(self):
        busy = {}
        for merge in self.merges:
            free = [slot for slot in range(4)
                    if busy.get(slot) is None or busy[slot] < merge.start]
            if not free:
                raise ValueError(f"no merge slot for the merge at {merge.start}")
            merge.slot = free[0]
            busy[merge.slot] = merge.end

    def _rows_at(self, tile, round_number):
        return self.rows[self._patch_key(tile, round_number)]

    def _committing_window(self, tile, round_number):
        """(first round, last layer round) of the tile window that commits a round."""
        for start, layers, commit, final in self.windows[self._patch_key(tile, round_number)]:
            if start <= round_number < start + commit:
                return start, start + layers - 1
        raise ValueError(f"no window of tile {tile} commits round {round_number}")

    def _rebuilt_rows(self, history, rows, windows):
        """(first round, rows) of the window whose rebuild meets a lost raw word, and of every
        later window, which read the rebuilt rows; None without such a rebuild."""
        patch = history.patch
        found = None
        for rebuild in self.rebuilds:
            if (rebuild.seam or rebuild.tile != patch.tile
                    or not patch.alloc_round <= rebuild.window < patch.measure_round):
                continue
            if found is not None:
                raise NotImplementedError(f"tile {patch.tile}: two rebuilds in one patch")
            plan = [w for w in windows if w[0] == rebuild.window]
            if plan and plan[0][0] == patch.alloc_round and all(
                    geometry.merge.start >= plan[0][0] + plan[0][1] for geometry in rows.merges):
                found = self._first_window_rows(history, rows, rebuild, plan[0])
                continue
            if not plan or rows.merges:
                raise NotImplementedError(f"tile {patch.tile}: rebuild of window "
                                          f"{rebuild.window} not modelled")
            start, layers = plan[0][0], plan[0][1]
            kind = rebuild.kind
            if kind == REBUILD_PAIR:
                self._check_pair_tag(patch, rows, rebuild.round)
            if kind in (REBUILD_PAIR, REBUILD_PAYLOAD):
                kind = REBUILD_HEADER
            if kind == REBUILD_HEADER and rebuild.round == patch.measure_round:
                # The readout layer is erased in the rebuilt rows, and the readout event that
                # the rebuild sends again replaces the first one before the outcome is formed
                if start + layers - 1 != patch.measure_round:
                    raise ValueError(f"readout round {rebuild.round} is not the last layer of "
                                     f"window {start}")
                lost = copy.deepcopy(rows)
                t = rebuild.round - rows.first_round
                for g in range(NUM_GRAPHS):
                    lost.rows.det[g][t] = 0
                lost.rows.erasure[t] = False
                lost.tags[t] |= TAG_ERASED
                self.rebuilt_readouts.add((patch.tile, patch.alloc_round))
                found = (start, lost)
            elif kind == REBUILD_HEADER:
                if not start <= rebuild.round < rebuild.round + 1 < start + layers:
                    raise ValueError(f"round {rebuild.round} and the next are not in window "
                                     f"{start}")
                erased = copy.copy(history)
                erased.erased = history.erased.copy()
                erased.erased[history.index(rebuild.round)] = True
                found = (start, MergedRows(erased, self.history.seams))
            elif kind == REBUILD_BEFORE:
                if rebuild.round != start - 1 or history.erased[history.index(start)]:
                    raise NotImplementedError(f"tile {patch.tile}: lost row {rebuild.round} "
                                              f"before window {start} not modelled")
                lost = copy.deepcopy(rows)
                t = start - rows.first_round
                for g in range(NUM_GRAPHS):
                    lost.rows.det[g][t] = 0
                lost.rows.erasure[t] = False
                lost.tags[t] |= TAG_ERASED
                found = (start, lost)
            else:
                raise ValueError(f"unknown rebuild kind {rebuild.kind}")
        return found

    def _first_window_rows(self, history, rows, rebuild, window):
        """(first round, rows) of a patch's first window rebuilt after a lost raw word. Two
        cases are modelled: both headers of A lost while A and A + 1 were present, and a
        lost word of the window's last round L when every round from A to L - 1 is erased
        already. The second leaves no round of the window present, so the allocation event
        is sent again erased and the rows after the window stay as the lane built them."""
        patch = history.patch
        key = (patch.tile, patch.alloc_round)
        start, layers = window[0], window[1]
        last = start + layers - 1
        other = other_graph(basis_graph(patch.alloc_basis))
        present = ~np.asarray(history.erased, dtype=bool)
        if (rebuild.kind == REBUILD_PAIR and rebuild.round == patch.alloc_round
                and present[0] and present[1]):
            # Name the other type of A from the raw header of A + 1, then move its absent and
            # BOTTOM flags by the erased allocation round rule
            if not int(rows.tags[1]) & tag_bottom(other):
                raise ValueError(f"tile {patch.tile}: round A + 1 has no BOTTOM flag")
            erased = copy.copy(history)
            erased.erased = history.erased.copy()
            erased.erased[0] = True
            lost = MergedRows(erased, self.history.seams)
            if int(lost.tags[0]) != TAG_ERASED | tag_absent(other):
                raise ValueError(f"tile {patch.tile}: rebuilt tag of A is {int(lost.tags[0]):#x}")
            self.rebuilt_erased[key] = erased.erased
            return start, lost
        t = last - patch.alloc_round
        if (rebuild.kind in (REBUILD_HEADER, REBUILD_PAYLOAD) and rebuild.round == last
                and not present[:t].any() and present[t]):
            lost = copy.deepcopy(rows)
            for g in range(NUM_GRAPHS):
                lost.rows.det[g][t] = 0
            lost.rows.erasure[t] = False
            lost.tags[t] |= TAG_ERASED
            self.rebuilt_alloc_erased[key] = last
            return start, lost
        raise NotImplementedError(f"tile {patch.tile}: rebuild of the first window at "
                                  f"{start} with {rebuild.kind} at {rebuild.round} not modelled")

    def _seam_rebuilt_rows(self, merge, tile, rows):
        """Rows of a tile that the seam windows of a merge read: as the tile windows read
        them, or rebuilt with round S erased when the first seam window's rebuild of the
        tile meets both headers of S lost. Only merges whose tile windows that hold S have
        all been decoded when the seam window starts are modelled. For the seam owner the
        seam-start event is sent again erased, so the seam product is 0."""
        found = rows
        for rebuild in self.rebuilds:
            if (not rebuild.seam or rebuild.tile != tile
                    or not merge.start <= rebuild.window <= merge.end):
                continue
            first = seam_plan(merge, rows.lattice.distance)[0][0]
            if (found is not rows or rebuild.window != first
                    or rebuild.kind != REBUILD_PAIR or rebuild.round != merge.start):
                raise NotImplementedError(f"tile {tile}: seam rebuild {rebuild} not modelled")
            key = self._patch_key(tile, merge.start)
            layer = self.seam_deadline_layer[(merge.key, first)]
            late = [w for w in self.windows[key]
                    if w[0] <= merge.start < w[0] + w[1] and w[0] + w[1] - 1 > layer]
            if late:
                raise NotImplementedError(f"tile {tile}: window {late[0][0]} reads round "
                                          f"{merge.start} after the seam window's rebuild")

            # Take the round before for the tag and the next round for the seam fields
            t = merge.start - rows.first_round
            seam_fields = 0x7F << TAG_PHASE_LSB
            if int(rows.tags[t - 1]) & seam_fields:
                raise NotImplementedError(f"tile {tile}: merge at {merge.start} follows "
                                          f"another one")
            derived = (lost_pair_tag(rows.tags[t - 1])
                       | (int(rows.tags[t + 1]) & seam_fields & ~(3 << TAG_PHASE_LSB))
                       | PHASE_FIRST << TAG_PHASE_LSB)
            history = rows.history
            erased = copy.copy(history)
            erased.erased = history.erased.copy()
            erased.erased[history.index(merge.start)] = True
            found = MergedRows(erased, self.history.seams)
            if int(found.tags[t]) != derived:
                raise ValueError(f"tile {tile}: rebuilt tag of S is "
                                 f"{int(found.tags[t]):#x}, the rule gives {derived:#x}")
        return found

    @staticmethod
    def _check_pair_tag(patch, rows, round_number):
        """Refuse a lost header pair whose tag, derived from the round before, differs from
        the detector header's tag with the erased flag, which a lost raw header alone gives;
        where they agree, the rebuilt rows are those of a lost raw header."""
        t = round_number - rows.first_round
        if not patch.alloc_round < round_number <= patch.measure_round:
            raise NotImplementedError(f"tile {patch.tile}: lost header pair at round "
                                      f"{round_number} not modelled")
        phase_mask = 3 << TAG_PHASE_LSB
        if (int(rows.tags[t - 1]) | int(rows.tags[t])) & phase_mask:
            raise NotImplementedError(f"tile {patch.tile}: lost header pair at round "
                                      f"{round_number} next to a merge not modelled")
        derived = lost_pair_tag(rows.tags[t - 1])
        if derived != int(rows.tags[t]) | TAG_ERASED:
            raise NotImplementedError(f"tile {patch.tile}: lost header pair at round "
                                      f"{round_number} changes the layout, not modelled")

    def _decode_patch(self, patch, rows, windows, rebuilt=None):
        lattice = rows.lattice
        zero = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
        carry = zero
        records = []
        original = rows
        for start, layers, commit, final in windows:
            rows = rebuilt[1] if rebuilt is not None and start >= rebuilt[0] else original
            if self.pulsed(start + layers - 1) or (patch.tile, start) in self.window_aborts:
                record = tile_record(rows, patch.tile, start, layers, commit, final)
                record.aborted = True
                records.append(record)
                carry = zero
                continue
            record, carry = decode_tile_window(rows, patch.tile, start, layers, commit, final,
                                               carry)
            for target in record.crossings:
                merge_key, round_number, bit = target
                self.store[(merge_key, round_number)] = (
                    self.store.get((merge_key, round_number), 0) ^ (1 << bit))
            records.append(record)
        return records

    # Frame unit

    def _alloc_events(self):
        """Allocation event of every patch: sent when the builder builds the first round that
        is not erased, or erased and sent at the first merge start or the readout round when
        every round before it is erased."""
        self.alloc_event = {}
        for history in self.history.tiles:
            patch = history.patch
            key = (patch.tile, patch.alloc_round)
            starts = [m.start for m in self.merges if patch.tile in (m.owner, m.partner)
                      and patch.alloc_round <= m.start <= patch.measure_round]
            limit = min(starts + [patch.measure_round])
            first = patch.alloc_round + first_present(self.rebuilt_erased.get(key,
                                                                              history.erased))
            if key in self.rebuilt_alloc_erased:
                # Send it again erased when the first window's rebuild ends, before that
                # window commits
                self.alloc_event[key] = AllocEvent(self.rebuilt_alloc_erased[key], None, True)
            elif first < limit:
                self.alloc_event[key] = AllocEvent(first, first, False)
            else:
                self.alloc_event[key] = AllocEvent(limit, None, True)

    def _taints(self):
        """Rounds at which each patch's frame turns untrusted through an event outside its
        own windows, as {patch key: [round]}; the event comes after the windows whose last
        layer lies before that round."""
        taints = {key: [] for key in self.commits}

        # Allocation events sent erased
        for key, event in self.alloc_event.items():
            if event.erased:
                taints[key].append((event.sent_round, None))
        for merge in self.merges:
            keys = [self._patch_key(tile, merge.start) for tile in (merge.owner, merge.partner)]
            rounds = []

            # Tile windows aborted with a round in S - 1 .. E + 1
            for key in keys:
                for record in self.commits[key]:
                    last = record.first_round + record.layers - 1
                    if (record.aborted and record.first_round <= merge.end + 1
                            and last >= merge.start - 1):
                        rounds.append((self.abort_round(key[0], record), key))

            # Seam windows aborted, and the split round erased in the owner's stream
            for record in self.seam_records[merge.key]:
                if record.aborted:
                    layer = self.seam_deadline_layer[(merge.key, record.first_round)]
                    rounds.append((self.seam_abort_rounds.get(
                        (merge.owner, merge.start, record.first_round), layer), None))
            if self.rows[keys[0]].erased(merge.end):
                rounds.append((merge.end + self.split_erasure_delay(merge), None))
            for key in keys:
                taints[key] += [(r, source) for r, source in rounds if source != key]
        return {key: sorted(r for r, source in rounds) for key, rounds in taints.items()}

    def _frames(self):
        self.merge_results = {}
        self.readouts = {}
        self.frame_states = {}
        seams = {seam.merge.key: seam for seam in self.history.seams}
        by_patch = {(h.patch.tile, h.patch.alloc_round): h for h in self.history.tiles}

        # Offsets: raw product at the first round that is not erased, and the committed
        # bottom flips
        offsets = {}
        for key, records in self.commits.items():
            history = by_patch[key]
            values = [0, 0]
            other = other_graph(basis_graph(history.patch.alloc_basis))
            event = self.alloc_event[key]
            if not event.erased:
                t = history.index(event.product_round)
                values[other] = int(np.bitwise_xor.reduce(history.raw[other][t].reshape(-1)))
            for record in records:
                values[other] ^= record.offset[other]
            offsets[key] = values
        self.offsets = offsets

        # Byproducts of splits, each into the owner's frame
        for merge in self.merges:
            seam = seams[merge.key]
            result = MergeResult(merge)
            owner_rows = self._rows_at(merge.owner, merge.start)
            result.truth = seam.truth
            result.seam_records = self.seam_records[merge.key]
            aborted = any(record.aborted for record in result.seam_records)
            split_erased = owner_rows.erased(merge.end)
            if not self.seam_owner_rows[merge.key].erased(merge.start):
                result.raw_product = int(np.bitwise_xor.reduce(seam.raw[0]))
            if not split_erased:
                result.seam_readout = int(seam.readout[0])
            for record in result.seam_records:
                result.outcome_cut ^= record.outcome_cut
                result.byproduct ^= record.byproduct
            result.byproduct ^= result.seam_readout

            # Closure parity of each tile: the seam readouts and the committed spacelike
            # flips at its chain nodes, which change the product of its facing stabilizers
            geometry = SeamGeometry(merge, owner_rows.lattice.distance)
            d = geometry.d
            for side in range(2):
                value = 0
                if not split_erased:
                    value = int(np.bitwise_xor.reduce(seam.readout[side:side + d - 1]))
                for record in result.seam_records:
                    value ^= record.closure[side]
                result.closure[geometry.chain_tile(side)] = 0 if aborted else value
            if aborted:
                result.byproduct = 0
            result.seam_aborted = aborted
            result.split_erased = split_erased
            # Form the outcome when the first seam window ends, and complete the split when
            # the last one does
            ends = [self._seam_end(merge, record) for record in result.seam_records]
            first = result.seam_records[0]
            result.formed = ends[0]
            result.completed = max(ends)

            # A seam window that holds an erased split round ends after the erasure, which
            # has marked both frames by then
            if split_erased and first.last_round >= merge.end:
                result.formed = max(result.formed, merge.end + self.split_erasure_delay(merge))
            if split_erased:
                result.completed = max(result.completed,
                                       merge.end + self.split_erasure_delay(merge))
            self.merge_results[merge.key] = result

        # Frame of each patch through every window, and the samples through S - 1
        taints = self._taints()
        self.taints = taints
        samples = {}
        for key, records in self.commits.items():
            history = by_patch[key]
            patch = history.patch
            tile = patch.tile
            in_patch = [r for r in self.merge_results.values()
                        if tile in (r.merge.owner, r.merge.partner)
                        and patch.alloc_round <= r.merge.start <= patch.measure_round]
            folds = sorted((r.merge.end, r) for r in in_patch if r.merge.owner == tile)
            pending = list(taints[key])
            frame = [0, 0]
            high = [0, 0]
            untrusted = 0
            states = [FrameState(patch.alloc_round - 1, 1, 0, 0, 0)]
            for record in records:
                last_layer = record.first_round + record.layers - 1
                while pending and pending[0] <= last_layer:
                    pending.pop(0)
                    if not untrusted:
                        untrusted = 1
                        previous = states[-1]
                        states.append(FrameState(previous.through, 1, 1, previous.z,
                                                 previous.x))
                if record.segment_valid:
                    start = record.first_round + record.segment_layer
                    sample = self._folded([frame[0] ^ record.cut[GRAPH_X],
                                           frame[1] ^ record.cut[GRAPH_Z]], folds, start - 1)
                    high_sample = self._folded([high[0] ^ record.cut_high[GRAPH_X],
                                                high[1] ^ record.cut_high[GRAPH_Z]], folds,
                                               start - 1)
                    samples[(tile, start)] = (sample, record.facing, high_sample)
                for cut, bits in ((record.cut, frame), (record.cut_late, frame),
                                  (record.cut_high, high), (record.cut_high_late, high)):
                    bits[0] ^= cut[GRAPH_X]
                    bits[1] ^= cut[GRAPH_Z]
                untrusted |= int(record.aborted)
                z, x = self._folded(frame, folds, record.last_round)
                states.append(FrameState(record.last_round, 1, untrusted, z, x))

            # Take the marks that come before the readout outcome, which waits for the
            # pending splits with E before M, after the final window
            waits = [r.completed for r in in_patch if r.merge.end < patch.measure_round]
            while pending and waits and pending[0] <= max(waits):
                pending.pop(0)
                if not untrusted:
                    untrusted = 1
                    previous = states[-1]
                    states.append(FrameState(previous.through, 1, 1, previous.z, previous.x))
            self.frame_states[key] = states

            # Readout outcome after the final window
            final = states[-1]
            readout = ReadoutResult(patch)
            readout.truth = history.truth
            readout.raw_parity = history.readout_parity()
            readout.erased = history.readout_erased or key in self.rebuilt_readouts
            bit = final.x if patch.measure_basis == "Z" else final.z
            readout.value = 0 if readout.erased else readout.raw_parity ^ bit
            readout.untrusted = int(final.untrusted or readout.erased)
            self.readouts[key] = readout
            states.append(FrameState(final.through, 0, final.untrusted, final.z, final.x))

        # Merge outcomes from the samples through S - 1
        for merge in self.merges:
            result = self.merge_results[merge.key]
            geometry = SeamGeometry(merge, self._rows_at(merge.owner, merge.start).lattice
                                    .distance)
            frame_bit = 0 if merge.vertical else 1
            measured = GRAPH_X if merge.vertical else GRAPH_Z
            untrusted = int(result.seam_aborted)
            terms = 0
            facing = 0
            for tile in (merge.owner, merge.partner):
                key = self._patch_key(tile, merge.start)
                sample, tile_facing, high = samples[(tile, merge.start)]
                facing ^= tile_facing

                # Take the frame bit of the merged edge's column or row
                if geometry.side(tile) in (SIDE_EAST, SIDE_SOUTH):
                    terms ^= high[frame_bit] ^ self.offset_at(key, measured, merge.start)
                else:
                    terms ^= sample[frame_bit]
                tainted = [r for r in taints[key] if r <= result.formed]
                aborts = [record for record in self.commits[key] if record.aborted
                          and self.abort_round(tile, record) <= result.formed]
                untrusted |= int(bool(tainted or aborts))
            result.facing = facing
            result.frame_terms = terms
            result.value = result.raw_product ^ result.outcome_cut ^ facing ^ terms
            result.untrusted = untrusted

    def _seam_end(self, merge, record):
        """Round in which a seam window ends: that of its deadline layer, or the round of its
        abort when the deadline plan gives one."""
        layer = self.seam_deadline_layer[(merge.key, record.first_round)]
        if not record.aborted:
            return layer
        return max(layer, self.seam_abort_rounds.get((merge.owner, merge.start,
                                                      record.first_round), layer))

    def offset_at(self, key, g, round_number):
        """Offset of a graph of a patch for a merge that starts at a round: the offset at
        allocation XOR the closure parities of the splits before that round whose other graph
        it is."""
        tile = key[0]
        offset = self.offsets[key][g]
        for result in self.merge_results.values():
            merge = result.merge
            if (tile in (merge.owner, merge.partner) and merge.end < round_number
                    and self._patch_key(tile, merge.end) == key
                    and g == (GRAPH_Z if merge.vertical else GRAPH_X)):
                offset ^= result.closure[tile]
        return offset

    def _folded(self, frame, folds, through):
        """Frame (z, x) with the byproducts of the splits at or before through."""
        z, x = frame[0], frame[1]
        for end, result in folds:
            if end <= through:
                if result.merge.vertical:
                    x ^= result.byproduct
                else:
                    z ^= result.byproduct
        return z, x

    def _patch_key(self, tile, round_number):
        for (t, alloc), rows in self.rows.items():
            patch = rows.history.patch
            if t == tile and patch.alloc_round <= round_number <= patch.measure_round:
                return (t, alloc)
        raise ValueError(f"tile {tile} is not live at {round_number}")

    # Packets

    def packet_payloads(self):
        """(tile, round, kind, payload, erased) of every packet of the run."""
        from top_model import PKT_READOUT, PKT_SYNDROME, readout_payload, syndrome_payload
        items = []
        for history in self.history.tiles:
            patch = history.patch
            seams = [s for s in self.history.seams if s.merge.owner == patch.tile
                     and patch.alloc_round <= s.merge.start <= patch.measure_round]
            for t in range(history.rounds):
                r = patch.alloc_round + t
                payload = syndrome_payload(history.raw[GRAPH_Z][t], history.raw[GRAPH_X][t],
                                           history.erasure[t])
                for seam in seams:
                    merge = seam.merge
                    if merge.start <= r <= merge.end:
                        payload |= seam_field(seam, r)
                items.append((patch.tile, r, PKT_SYNDROME, payload, bool(history.erased[t])))
            payload = readout_payload(history.readout, history.erasure[history.rounds])
            items.append((patch.tile, patch.measure_round, PKT_READOUT, payload,
                          history.readout_erased))
        return items


PAY_SEAM = 337
PAY_SEAM_ERASURE = 351


def seam_field(seam, round_number):
    """Seam and seam erasure bits of the owner's SYNDROME payload in a round from S to E."""
    merge = seam.merge
    t = round_number - merge.start
    bits = seam.readout if round_number == merge.end else seam.raw[t]
    payload = 0
    for k in np.flatnonzero(bits):
        payload |= 1 << (PAY_SEAM + int(k))
    for q in np.flatnonzero(seam.erasure[t]):
        payload |= 1 << (PAY_SEAM_ERASURE + int(q))
    return payload
