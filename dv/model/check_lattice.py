#!/usr/bin/env python3
# Stabilizer check of the lattice conventions

import sys

import numpy as np

from lattice import (BOUNDARY_KINDS, FAR_BOUNDARY_LOW, FAR_NODE, FAR_NONE, GRAPH_NAMES, GRAPH_Z,
                     MAX_DISTANCE, MIN_DISTANCE, NUM_GRAPHS, Lattice)


def pauli(lattice, qubits):
    vector = np.zeros(lattice.num_qubits, dtype=np.uint8)
    for i, j in qubits:
        vector[i * lattice.distance + j] ^= 1
    return vector


def anticommute(x_vector, z_vector):
    return int(np.dot(x_vector.astype(np.int64), z_vector.astype(np.int64)) % 2)


def check_stabilizers(lattice):
    failures = []
    d = lattice.distance
    x_stabs = [pauli(lattice, lattice.corner_support(r, c)) for r, c in lattice.stabilizers("X")]
    z_stabs = [pauli(lattice, lattice.corner_support(r, c)) for r, c in lattice.stabilizers("Z")]

    # Count each type
    expected = (d * d - 1) // 2
    for name, stabs in (("X", x_stabs), ("Z", z_stabs)):
        if len(stabs) != expected:
            failures.append(f"d={d}: {len(stabs)} {name} stabilizers, expected {expected}")

    # Commute X with Z stabilizers
    for a, x_vector in enumerate(x_stabs):
        for b, z_vector in enumerate(z_stabs):
            if anticommute(x_vector, z_vector):
                failures.append(f"d={d}: X stabilizer {a} anticommutes with Z stabilizer {b}")

    # Check the logical operators
    z_logical = pauli(lattice, lattice.logical_z())
    x_logical = pauli(lattice, lattice.logical_x())
    for a, x_vector in enumerate(x_stabs):
        if anticommute(x_vector, z_logical):
            failures.append(f"d={d}: Z_L anticommutes with X stabilizer {a}")
    for b, z_vector in enumerate(z_stabs):
        if anticommute(x_logical, z_vector):
            failures.append(f"d={d}: X_L anticommutes with Z stabilizer {b}")
    if not anticommute(x_logical, z_logical):
        failures.append(f"d={d}: X_L commutes with Z_L")

    # Check the products of all stabilizers of a type
    z_product = np.bitwise_xor.reduce(np.array(z_stabs), axis=0)
    columns = pauli(lattice, [(i, 0) for i in range(d)] + [(i, d - 1) for i in range(d)])
    if not np.array_equal(z_product, columns):
        failures.append(f"d={d}: product of Z stabilizers is not Z on the west and east columns")
    x_product = np.bitwise_xor.reduce(np.array(x_stabs), axis=0)
    rows = pauli(lattice, [(0, j) for j in range(d)] + [(d - 1, j) for j in range(d)])
    if not np.array_equal(x_product, rows):
        failures.append(f"d={d}: product of X stabilizers is not X on the north and south rows")
    return failures


def check_graph(lattice, g):
    failures = []
    d = lattice.distance
    kind = "Z" if g == GRAPH_Z else "X"
    label = f"d={d} {GRAPH_NAMES[g]} graph"

    # Map corners to nodes
    corner_node = {}
    for row, hcol in lattice.nodes():
        corner = lattice.node_corner(g, row, hcol)
        if corner in corner_node:
            failures.append(f"{label}: corner {corner} has two nodes")
        corner_node[corner] = (row, hcol)
    if set(corner_node) != set(lattice.stabilizers(kind)):
        failures.append(f"{label}: node corners differ from the {kind} stabilizers")
        return failures

    # Derive edges from the stabilizer supports
    from_support = {}
    for corner, node in corner_node.items():
        for qubit in lattice.corner_support(*corner):
            from_support.setdefault(qubit, []).append(node)

    # Derive edges from the coordinate rules
    from_rules = {}
    for row, hcol in lattice.nodes():
        for edge in lattice.spatial_edges(g, row, hcol):
            if edge.kind == FAR_NONE:
                continue
            far = (edge.far_row, edge.far_hcol) if edge.kind == FAR_NODE else None
            from_rules.setdefault(edge.qubit, []).append(((row, hcol), edge, far))

    # Compare them qubit by qubit
    low = set()
    for i in range(d):
        for j in range(d):
            qubit = (i, j)
            support_nodes = sorted(from_support.get(qubit, []))
            incidences = from_rules.get(qubit, [])
            if len(support_nodes) not in (1, 2):
                failures.append(f"{label}: qubit {qubit} is in {len(support_nodes)} stabilizers")
                continue
            if len(incidences) != len(support_nodes):
                failures.append(f"{label}: qubit {qubit} has {len(incidences)} edge incidences, "
                                f"expected {len(support_nodes)}")
                continue
            owners = sum(edge.owner for _, edge, _ in incidences)
            if owners != 1:
                failures.append(f"{label}: qubit {qubit} has {owners} owners")
            if len(support_nodes) == 2:
                pair = sorted(node for node, _, _ in incidences)
                fars = sorted(far for _, _, far in incidences if far is not None)
                if pair != support_nodes or fars != support_nodes:
                    failures.append(f"{label}: qubit {qubit} edge {pair} differs from "
                                    f"{support_nodes}")
                rows = [node[0] for node in support_nodes]
                if abs(rows[0] - rows[1]) != 1:
                    failures.append(f"{label}: qubit {qubit} joins rows {rows}")
            else:
                node, edge, _ = incidences[0]
                if node != support_nodes[0] or edge.kind not in BOUNDARY_KINDS:
                    failures.append(f"{label}: qubit {qubit} boundary edge at {node}, expected "
                                    f"{support_nodes[0]}")
                if edge.kind == FAR_BOUNDARY_LOW:
                    low.add(qubit)
            a = qubit[0] if g == GRAPH_Z else qubit[1]
            for node, _, _ in incidences:
                if node[0] not in (a, a + 1):
                    failures.append(f"{label}: qubit {qubit} edge at row {node[0]}")

    # Low boundary equals the logical support
    logical = lattice.logical_z() if g == GRAPH_Z else lattice.logical_x()
    if low != set(logical):
        failures.append(f"{label}: low boundary {sorted(low)} differs from {sorted(logical)}")
    return failures


def check_distance(distance):
    lattice = Lattice(distance)
    failures = check_stabilizers(lattice)
    for g in range(NUM_GRAPHS):
        failures += check_graph(lattice, g)
    return failures


def main():
    distances = range(MIN_DISTANCE, MAX_DISTANCE + 1, 2)
    total = 0
    for distance in distances:
        failures = check_distance(distance)
        total += len(failures)
        for failure in failures:
            print(f"FAIL: {failure}")
        print(f"d={distance}: {'ok' if not failures else f'{len(failures)} failures'}")
    if total:
        print(f"check_lattice: {total} failures")
        return 1
    print(f"check_lattice: all {len(distances)} distances pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
