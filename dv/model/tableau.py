# Stabilizer tableau simulator

import numpy as np


class Tableau:
    """Aaronson-Gottesman tableau of n qubits, all in |0> at the start.

    Rows 0 to n - 1 are destabilizers and rows n to 2n - 1 stabilizers. A Pauli is given
    as two bit vectors (x, z) over the qubits. Random measurement outcomes come from
    choose(operator) when given, else from the generator rng.
    """

    def __init__(self, num_qubits, rng=None):
        n = num_qubits
        self.n = n
        self.x = np.zeros((2 * n, n), dtype=np.uint8)
        self.z = np.zeros((2 * n, n), dtype=np.uint8)
        self.r = np.zeros(2 * n, dtype=np.uint8)
        for q in range(n):
            self.x[q, q] = 1
            self.z[n + q, q] = 1
        self.rng = np.random.default_rng(0) if rng is None else rng

    # Row products with the phase rule of Aaronson and Gottesman

    @staticmethod
    def _phase(x1, z1, x2, z2):
        x1 = x1.astype(np.int64)
        z1 = z1.astype(np.int64)
        x2 = x2.astype(np.int64)
        z2 = z2.astype(np.int64)
        g = np.where((x1 == 1) & (z1 == 1), z2 - x2,
                     np.where((x1 == 1) & (z1 == 0), z2 * (2 * x2 - 1),
                              np.where((x1 == 0) & (z1 == 1), x2 * (1 - 2 * z2), 0)))
        return int(g.sum())

    def _rowsum(self, h, i):
        total = 2 * int(self.r[h]) + 2 * int(self.r[i]) + self._phase(
            self.x[i], self.z[i], self.x[h], self.z[h])
        self.r[h] = 0 if total % 4 == 0 else 1
        self.x[h] ^= self.x[i]
        self.z[h] ^= self.z[i]

    def _anticommuting(self, px, pz):
        return (((self.x @ pz.astype(np.int64)) + (self.z @ px.astype(np.int64))) & 1).astype(bool)

    # Operations

    def pauli(self, px, pz):
        """Apply a Pauli operator: flip the sign of every row that anticommutes with it."""
        px = np.asarray(px, dtype=np.uint8)
        pz = np.asarray(pz, dtype=np.uint8)
        self.r ^= self._anticommuting(px, pz).astype(np.uint8)

    def peek(self, px, pz):
        """Value of a Pauli operator without measuring it: 0, 1, or None when random."""
        px = np.asarray(px, dtype=np.uint8)
        pz = np.asarray(pz, dtype=np.uint8)
        n = self.n
        anti = self._anticommuting(px, pz)
        if anti[n:].any():
            return None
        x = np.zeros(n, dtype=np.uint8)
        z = np.zeros(n, dtype=np.uint8)
        r = 0
        for i in np.flatnonzero(anti[:n]):
            row = n + i
            total = 2 * r + 2 * int(self.r[row]) + self._phase(self.x[row], self.z[row], x, z)
            r = 0 if total % 4 == 0 else 1
            x ^= self.x[row]
            z ^= self.z[row]
        if not (np.array_equal(x, px) and np.array_equal(z, pz)):
            raise RuntimeError("operator is not in the stabilizer group")
        return r

    def measure(self, px, pz, forced=None):
        """Measure a Pauli operator; forced fixes a random outcome, and must match a
        determined one. Returns (outcome, was_random)."""
        px = np.asarray(px, dtype=np.uint8)
        pz = np.asarray(pz, dtype=np.uint8)
        n = self.n
        anti = self._anticommuting(px, pz)
        candidates = np.flatnonzero(anti[n:])
        if candidates.size == 0:
            value = self.peek(px, pz)
            if forced is not None and forced != value:
                raise AssertionError(f"determined outcome {value}, expected {forced}")
            return value, False
        p = n + int(candidates[0])
        for i in np.flatnonzero(anti):
            if i != p:
                self._rowsum(int(i), p)
        self.x[p - n] = self.x[p]
        self.z[p - n] = self.z[p]
        self.r[p - n] = self.r[p]
        value = int(self.rng.integers(0, 2)) if forced is None else int(forced)
        self.x[p] = px
        self.z[p] = pz
        self.r[p] = value
        return value, True

    def reset(self, qubit, basis):
        """Prepare one qubit in |0> (basis Z) or |+> (basis X)."""
        px = np.zeros(self.n, dtype=np.uint8)
        pz = np.zeros(self.n, dtype=np.uint8)
        if basis == "Z":
            pz[qubit] = 1
        else:
            px[qubit] = 1
        value, _ = self.measure(px, pz)
        if value:
            flip_x = np.zeros(self.n, dtype=np.uint8)
            flip_z = np.zeros(self.n, dtype=np.uint8)
            if basis == "Z":
                flip_x[qubit] = 1
            else:
                flip_z[qubit] = 1
            self.pauli(flip_x, flip_z)


def pauli_on(num_qubits, qubits, kind):
    """Bit vectors (x, z) of X or Z on the given qubits."""
    px = np.zeros(num_qubits, dtype=np.uint8)
    pz = np.zeros(num_qubits, dtype=np.uint8)
    for q in qubits:
        if kind == "X":
            px[q] = 1
        else:
            pz[q] = 1
    return px, pz
