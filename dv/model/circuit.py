# Stabilizer circuit of a run with merges

import numpy as np

from lattice import GRAPH_X, GRAPH_Z, NUM_GRAPHS
from surgery import SeamGeometry
from tableau import Tableau, pauli_on


class CircuitCheck:
    """Replay a run of the merge model through a tableau of every physical qubit.

    Random outcomes take the values that the model's packets carry, and every determined
    outcome must equal them, with the planted faults of the run applied: a data fault is a
    Pauli on its qubit before the measurements of its round, and a measurement fault flips
    the reported value. A result's circuit value is the tableau's value of the logical
    operator XOR the anticommutation of the faults applied so far with it, which is its value
    in the fault-free circuit with the same random outcomes.

    Per merge it records:
    * outcome: the joint logical Z_L Z_L (ZZ) or X_L X_L (XX), on the west columns or north
      rows, after the measurements of round S;
    * preserved: the joint logical of the other type (X_L X_L after a ZZ merge), before S as
      its circuit value and after the seam readouts at E as the raw value of the circuit
      with the faults, which the frames and the byproduct must correct back to the value
      before S; None where it is random;
    * byproduct: the logical Pauli that the split leaves on the owner, the corrected value
      of the preserved joint logical after the seam readouts at E XOR its value before S.
    """

    def __init__(self, run, planted=()):
        self.run = run
        history = run.history
        patches = sorted(history.tiles, key=lambda h: (h.patch.alloc_round, h.patch.tile))
        if len({h.patch.tile for h in patches}) != len(patches):
            raise ValueError("the circuit check takes one patch per tile")
        self.histories = {h.patch.tile: h for h in patches}
        self.d = {tile: h.lattice.distance for tile, h in self.histories.items()}
        self.base = {}
        total = 0
        for tile in sorted(self.histories):
            self.base[tile] = total
            total += self.d[tile] ** 2
        self.seams = {seam.merge.key: seam for seam in history.seams}
        self.geometry = {key: SeamGeometry(seam.merge, seam.geometry.d)
                         for key, seam in self.seams.items()}
        self.seam_base = {}
        for key in sorted(self.seams):
            self.seam_base[key] = total
            total += self.geometry[key].d
        self.total = total
        self.tableau = Tableau(total, np.random.default_rng(0))
        self.planted = {}
        for plant in planted:
            self.planted.setdefault(plant.round, []).append(plant)
        self.faults = [np.zeros(total, dtype=np.uint8), np.zeros(total, dtype=np.uint8)]
        self.outcome = {}
        self.preserved_before = {}
        self.preserved_after = {}
        self.byproduct = {}
        self._run()

    # Qubits and operators

    def qubit(self, tile, i, j):
        return self.base[tile] + i * self.d[tile] + j

    def logical(self, tiles, kind):
        qubits = []
        for tile in tiles:
            lattice = self.histories[tile].lattice
            support = lattice.logical_z() if kind == "Z" else lattice.logical_x()
            qubits += [self.qubit(tile, i, j) for i, j in support]
        return pauli_on(self.total, qubits, kind)

    def anticommutes(self, px, pz):
        """Parity of the faults applied so far against a Pauli operator."""
        fx, fz = self.faults
        return int((np.dot(fx, pz) + np.dot(fz, px)) & 1)

    def corrected(self, px, pz):
        value = self.tableau.peek(px, pz)
        return None if value is None else value ^ self.anticommutes(px, pz)

    def measure(self, qubits, kind, reported, flipped=0):
        px, pz = pauli_on(self.total, qubits, kind)
        self.tableau.measure(px, pz, forced=int(reported) ^ flipped)

    def fault(self, qubit, kind):
        px, pz = pauli_on(self.total, [qubit], kind)
        self.tableau.pauli(px, pz)
        self.faults[0][qubit] ^= px[qubit]
        self.faults[1][qubit] ^= pz[qubit]

    # Rounds

    def _run(self):
        first = min(h.patch.alloc_round for h in self.histories.values())
        last = max(h.patch.measure_round for h in self.histories.values())
        for r in range(first, last + 1):
            plants = self.planted.get(r, [])
            live = [tile for tile, h in sorted(self.histories.items())
                    if h.patch.alloc_round <= r <= h.patch.measure_round]
            merged = {key: seam for key, seam in self.seams.items()
                      if seam.merge.start <= r <= seam.merge.end}

            # Prepare patches, then apply the data faults of the tiles
            for tile in live:
                history = self.histories[tile]
                if r == history.patch.alloc_round:
                    for q in range(self.d[tile] ** 2):
                        self.tableau.reset(self.base[tile] + q, history.patch.alloc_basis)
            for plant in plants:
                if plant.kind in ("X", "Z"):
                    self.fault(self.qubit(plant.tile, *plant.where), plant.kind)

            # Note the preserved joint logical before S, and prepare the seam qubits
            for key, seam in merged.items():
                merge = seam.merge
                geometry = self.geometry[key]
                if r == merge.start:
                    kind = "Z" if merge.vertical else "X"
                    self.preserved_before[key] = self.corrected(
                        *self.logical((merge.owner, merge.partner), kind))
                    for q in range(geometry.d):
                        self.tableau.reset(self.seam_base[key] + q,
                                           "Z" if merge.vertical else "X")
                for plant in plants:
                    if plant.kind in ("SX", "SZ") and plant.tile == merge.owner:
                        self.fault(self.seam_base[key] + plant.where[0], plant.kind[1])

            # Read the seam qubits out at E
            for key, seam in merged.items():
                merge = seam.merge
                if r != merge.end:
                    continue
                kind = "Z" if merge.vertical else "X"
                for q in range(self.geometry[key].d):
                    self.measure([self.seam_base[key] + q], kind, seam.readout[q])
                self.preserved_after[key] = self.tableau.peek(
                    *self.logical((merge.owner, merge.partner), kind))
                after = self.corrected(*self.logical((merge.owner, merge.partner), kind))
                before = self.preserved_before[key]
                self.byproduct[key] = None if None in (after, before) else after ^ before

            # Read out measured patches
            for tile in live:
                history = self.histories[tile]
                if r != history.patch.measure_round:
                    continue
                basis = history.patch.measure_basis
                d = self.d[tile]
                for i in range(d):
                    for j in range(d):
                        self.measure([self.qubit(tile, i, j)], basis, history.readout[i, j])

            # Measure the tile stabilizers, the other type's facing ones through the seam
            for tile in live:
                history = self.histories[tile]
                if r == history.patch.measure_round:
                    continue
                self._tile_stabilizers(tile, r, merged, plants)

            # Measure the seam stabilizers and note the outcome at S
            for key, seam in merged.items():
                merge = seam.merge
                if r == merge.end:
                    continue
                geometry = self.geometry[key]
                kind = "Z" if geometry.measured == GRAPH_Z else "X"
                for k in range(geometry.d + 1):
                    tile, qubits = geometry.stab_qubits(k)
                    support = [self.qubit(tile, i, j) for i, j in qubits]
                    support += [self.seam_base[key] + q for q in (k - 1, k)
                                if 0 <= q < geometry.d]
                    flipped = sum(1 for p in plants if p.kind == "SM" and p.tile == merge.owner
                                  and p.where[0] == k) & 1
                    self.measure(support, kind, seam.raw[r - merge.start, k], flipped)
                if r == merge.start:
                    kind = "X" if merge.vertical else "Z"
                    self.outcome[key] = self.corrected(
                        *self.logical((merge.owner, merge.partner), kind))
            self.after_round(r)

    def after_round(self, r):
        """Called once the measurements of round r are done, before the faults of r + 1."""

    def _tile_stabilizers(self, tile, r, merged, plants):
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
        for g in range(NUM_GRAPHS):
            for row, hcol in lattice.nodes():
                corner = lattice.node_corner(g, row, hcol)
                support = [self.qubit(tile, i, j) for i, j in lattice.corner_support(*corner)]
                support += through.get((g, lattice.node_index(row, hcol)), [])
                flipped = sum(1 for p in plants if p.kind == "M" and p.tile == tile
                              and p.where == (g, row, hcol)) & 1
                self.measure(support, "Z" if g == GRAPH_Z else "X",
                             history.raw[g][t, row, hcol], flipped)


def framed_outcome(check, key):
    """Circuit value of a merge outcome in the frame that the frame unit keeps: the joint
    logical XOR the byproducts of earlier splits that the owner took and that anticommute
    with it (a ZZ split leaves Z_L, an XX split X_L)."""
    merge = check.seams[key].merge
    value = check.outcome[key]
    for other_key, seam in check.seams.items():
        other = seam.merge
        if (other.end < merge.start and other.owner in (merge.owner, merge.partner)
                and other.vertical != merge.vertical):
            value ^= check.byproduct[other_key]
    return value


def tile_frame_through(run, tile, round_number):
    """(z, x) of a tile's frame from its committed tile windows through a round, without
    the byproducts of splits."""
    z = x = 0
    for key, records in run.commits.items():
        if key[0] != tile:
            continue
        for record in records:
            if record.last_round <= round_number:
                z ^= record.cut[GRAPH_X] ^ record.cut_late[GRAPH_X]
                x ^= record.cut[GRAPH_Z] ^ record.cut_late[GRAPH_Z]
    return z, x
