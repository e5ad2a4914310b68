# Phenomenological noise generator

import numpy as np

from lattice import GRAPH_X, GRAPH_Z, NUM_GRAPHS


def basis_graph(basis):
    """The graph whose stabilizers are deterministic after an allocation in this basis."""
    if basis == "Z":
        return GRAPH_Z
    if basis == "X":
        return GRAPH_X
    raise ValueError(f"basis {basis!r} is not Z or X")


class NoiseSample:
    """Raw syndrome history of one static tile.

    Round first_round + t is index t. Syndrome rounds are indices 0 .. rounds - 1, and the
    readout round, when there is one, is index rounds. raw[g] holds the stabilizer values of
    graph g in graph coordinates (round, row, h) as the front end measured them, including
    erased rounds, whose packets the decoder never sees. initial holds the random values at
    allocation of the graph that the allocation basis leaves random.
    """

    def __init__(self, lattice, first_round, alloc_basis, rounds, readout_round,
                 measure_basis=None):
        self.lattice = lattice
        self.first_round = first_round
        self.alloc_basis = alloc_basis
        self.measure_basis = alloc_basis if measure_basis is None else measure_basis
        self.rounds = rounds
        self.readout_round = readout_round
        self.raw = [None] * NUM_GRAPHS
        self.initial = None
        self.erased = None
        self.erasure = None
        self.readout = None
        self.flip_x = None
        self.flip_z = None
        self.logical_value = 0

    @property
    def total_rounds(self):
        return self.rounds + (1 if self.readout_round is not None else 0)

    @property
    def last_round(self):
        return self.first_round + self.total_rounds - 1

    def readout_parity(self):
        """Raw parity of the measured logical over the data readouts."""
        lattice = self.lattice
        support = lattice.logical_z() if self.measure_basis == "Z" else lattice.logical_x()
        return int(np.bitwise_xor.reduce([int(self.readout[i, j]) for i, j in support]))

    def truth(self):
        """Logical value that a perfect decoder reports at readout."""
        return self.logical_value


def sample(lattice, rng, p, rounds, q=None, erasure=0.0, erased_rounds=0.0, alloc_basis="Z",
           readout=True, first_round=0, measure_basis=None):
    """Draw one history: ALLOC at first_round, rounds syndrome rounds, then MEASURE if readout.

    The MEASURE reads every data qubit in measure_basis, by default the allocation basis.

    Each round, before its measurement, every data qubit gets an X and a Z error with
    probability p each, and an erasure with probability erasure, which applies a uniformly
    random Pauli and sets the qubit's flag. Each stabilizer value is flipped with probability q.
    A syndrome round other than the allocation round is lost with probability erased_rounds.
    """
    if rounds < 2:
        raise ValueError("a tile needs at least two syndrome rounds")
    q = p if q is None else q
    d = lattice.distance
    n = lattice.num_qubits
    total = rounds + (1 if readout else 0)
    result = NoiseSample(lattice, first_round, alloc_basis, rounds,
                         first_round + rounds if readout else None, measure_basis)
    deterministic = basis_graph(alloc_basis)

    # Draw data errors and erasures
    error_x = rng.random((total, n)) < p
    error_z = rng.random((total, n)) < p
    erased_qubits = np.zeros((total, n), dtype=bool)
    if erasure > 0.0:
        erased_qubits = rng.random((total, n)) < erasure
        paulis = rng.integers(0, 4, size=(total, n))
        error_x ^= erased_qubits & ((paulis & 1) == 1)
        error_z ^= erased_qubits & ((paulis & 2) == 2)
    result.erasure = erased_qubits.reshape(total, d, d)

    # Accumulate errors and logical flips
    accumulated = [np.bitwise_xor.accumulate(error_x, axis=0).astype(np.uint8),
                   np.bitwise_xor.accumulate(error_z, axis=0).astype(np.uint8)]
    west = np.array([i * d for i in range(d)])
    north = np.arange(d)
    result.flip_x = np.bitwise_xor.reduce(accumulated[0][:, west], axis=1)
    result.flip_z = np.bitwise_xor.reduce(accumulated[1][:, north], axis=1)

    # Measure stabilizers: the Z graph sees X errors and the X graph Z errors
    for g in (GRAPH_Z, GRAPH_X):
        support = lattice.support[g]
        errors = accumulated[0] if g == GRAPH_Z else accumulated[1]
        values = (errors[:rounds] @ support.T.astype(np.int32)) & 1
        values = values.astype(np.uint8)
        if g != deterministic:
            initial = (rng.random(support.shape[0]) < 0.5).astype(np.uint8)
            result.initial = initial
            values ^= initial
        values ^= (rng.random(values.shape) < q).astype(np.uint8)
        result.raw[g] = values.reshape(rounds, lattice.rows, lattice.hcols)

    # Lose whole rounds, never the allocation round
    erased = rng.random(rounds) < erased_rounds
    erased[0] = False
    result.erased = erased

    # Read out every data qubit in the measure basis
    if readout:
        measured = basis_graph(result.measure_basis)
        other = GRAPH_X if measured == GRAPH_Z else GRAPH_Z
        gauge_bits = (rng.random(lattice.support[other].shape[0]) < 0.5).astype(np.int32)
        gauge = (gauge_bits @ lattice.support[other].astype(np.int32)) & 1
        errors = accumulated[0] if measured == GRAPH_Z else accumulated[1]
        state = errors[rounds] ^ gauge
        if measured != deterministic:
            state ^= random_basis_readout(lattice, rng, measured, result.initial)
        result.readout = state.astype(np.uint8).reshape(d, d)
    return result


# Readout in the basis that the allocation left random

def solve_gf2(matrix, rhs):
    """One solution x of matrix x = rhs over GF(2); the rows of matrix are independent."""
    rows, columns = matrix.shape
    augmented = np.concatenate((matrix.astype(np.uint8) & 1,
                                (rhs.astype(np.uint8) & 1).reshape(-1, 1)), axis=1)
    pivots = []
    row = 0
    for column in range(columns):
        if row == rows:
            break
        candidates = np.flatnonzero(augmented[row:, column])
        if candidates.size == 0:
            continue
        pivot = row + int(candidates[0])
        augmented[[row, pivot]] = augmented[[pivot, row]]
        others = np.flatnonzero(augmented[:, column])
        others = others[others != row]
        augmented[others] ^= augmented[row]
        pivots.append(column)
        row += 1
    if augmented[row:, -1].any():
        raise ValueError("stabilizer values are inconsistent")
    solution = np.zeros(columns, dtype=np.uint8)
    for index, column in enumerate(pivots):
        solution[column] = augmented[index, -1]
    return solution


def random_basis_readout(lattice, rng, measured, initial):
    """Readout pattern for the stabilizer values drawn at allocation and a random logical.

    A readout in the other basis must reproduce the random stabilizer values of the
    measured graph; the logical operator of the prepared basis flips its logical outcome
    with probability one half.
    """
    particular = solve_gf2(lattice.support[measured], initial)
    prepared = lattice.logical_z() if measured == GRAPH_X else lattice.logical_x()
    flip = np.zeros(lattice.num_qubits, dtype=np.uint8)
    if rng.random() < 0.5:
        for i, j in prepared:
            flip[i * lattice.distance + j] = 1
    return particular ^ flip
