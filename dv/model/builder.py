# Detector row builder

import numpy as np

from lattice import GRAPH_X, GRAPH_Z, NUM_GRAPHS
from noise import basis_graph

ROW_WORDS = 16
WORD_HEADER = 0
WORD_DET = (1, 5)
DET_WORDS = 4
DET_STRIDE = 8
WORD_ERASURE = 9
ERASURE_WORDS = 6
ERASURE_STRIDE = 13
WORD_SEAM = 15

TAG_ERASED = 1 << 0
TAG_READOUT = 1 << 7


def tag_absent(g):
    return 1 << (1 + g)


def tag_bottom(g):
    return 1 << (3 + g)


def tag_top(g):
    return 1 << (5 + g)


def lost_pair_tag(previous):
    """Tag that a rebuild writes for a round whose raw and detector headers are both lost,
    from the tag of the round before it, for rounds outside a merge."""
    tops = tag_top(GRAPH_Z) | tag_top(GRAPH_X)
    bottoms = tag_bottom(GRAPH_Z) | tag_bottom(GRAPH_X)
    tag = (int(previous) | TAG_ERASED) & ~(tops | bottoms | TAG_READOUT)

    # Mark the readout round after a TOP flag
    for g in range(NUM_GRAPHS):
        if int(previous) & tag_top(g):
            tag |= TAG_READOUT | tag_absent(g)
    return tag


def describe_tag(tag):
    names = []
    if tag & TAG_ERASED:
        names.append("erased")
    for g, graph in enumerate("ZX"):
        for name, bit in (("absent", tag_absent(g)), ("bottom", tag_bottom(g)),
                          ("top", tag_top(g))):
            if tag & bit:
                names.append(f"{name}_{graph}")
    if tag & TAG_READOUT:
        names.append("readout")
    return "+".join(names) or "none"


class DetectorRows:
    """Detector rows of consecutive rounds of one tile, as the builder writes them."""

    def __init__(self, lattice, first_round, det, erasure, tags):
        self.lattice = lattice
        self.first_round = first_round
        self.det = det
        self.erasure = erasure
        self.tags = tags
        self._words = None

    def __len__(self):
        return len(self.tags)

    @property
    def words(self):
        if self._words is None:
            self._words = pack_rows(self.lattice, self.det, self.erasure, self.tags)
        return self._words


def build(noise):
    """Turn a raw syndrome history into detector rows, round by round as the builder does."""
    lattice = noise.lattice
    rounds = noise.rounds
    total = noise.total_rounds
    d = lattice.distance
    deterministic = basis_graph(noise.alloc_basis)
    other = GRAPH_X if deterministic == GRAPH_Z else GRAPH_Z

    # Find the last good raw row before each round
    good = ~noise.erased
    index = np.where(good, np.arange(rounds), -1)
    last_good = np.maximum.accumulate(index)
    previous = np.concatenate(([-1], last_good))

    # Compare each raw row with the last good one, the basis value before the first
    det = []
    for g in range(NUM_GRAPHS):
        raw = noise.raw[g]
        padded = np.concatenate((np.zeros((1,) + raw.shape[1:], dtype=np.uint8), raw))
        rows = np.zeros((total, lattice.rows, lattice.hcols), dtype=np.uint8)
        rows[:rounds] = raw ^ padded[previous[:rounds] + 1]
        rows[:rounds][noise.erased] = 0
        if g == other:
            rows[0] = 0
        det.append(rows)

    # Close the measured type with the data readouts
    measured = basis_graph(noise.measure_basis)
    unmeasured = GRAPH_X if measured == GRAPH_Z else GRAPH_Z
    if noise.readout_round is not None:
        flat = noise.readout.reshape(-1).astype(np.int32)
        closing = (lattice.support[measured].astype(np.int32) @ flat) & 1
        closing = closing.astype(np.uint8).reshape(lattice.rows, lattice.hcols)
        det[measured][rounds] = closing ^ padded_row(noise.raw[measured], previous[rounds])

    # Set the layer tags
    tags = np.zeros(total, dtype=np.uint32)
    tags[0] |= tag_absent(other)
    tags[1] |= tag_bottom(other)

    # Move the other type's bottom boundary past the erased rounds from A on
    first = first_present(noise.erased)
    if 0 < first and first + 1 < rounds:
        det[other][1:first + 1] = 0
        tags[1] &= ~np.uint32(tag_bottom(other))
        tags[1:first + 1] |= tag_absent(other)
        tags[first + 1] |= tag_bottom(other)
    if noise.readout_round is not None:
        tags[rounds - 1] |= tag_top(unmeasured)
        tags[rounds] |= tag_absent(unmeasured) | TAG_READOUT
    tags[:rounds][noise.erased] |= TAG_ERASED

    # Copy the erasure flags of the packets that arrived
    erasure = noise.erasure.copy()
    erasure[:rounds][noise.erased] = False
    if erasure.shape[1] != d:
        raise ValueError("erasure flags do not match the distance")
    return DetectorRows(lattice, noise.first_round, det, erasure, tags)


def first_present(erased):
    """Index of the first round that is not erased, or the round count when none is."""
    present = np.flatnonzero(~np.asarray(erased, dtype=bool))
    return int(present[0]) if len(present) else len(erased)


def padded_row(raw, index):
    if index < 0:
        return np.zeros(raw.shape[1:], dtype=np.uint8)
    return raw[index]


def pack_rows(lattice, det, erasure, tags):
    """Pack detector rows into the 16-word layout of the detector ring."""
    total = len(tags)
    words = np.zeros((total, ROW_WORDS), dtype=np.uint64)

    # Pack detector bits, one byte per plaquette row
    for g in range(NUM_GRAPHS):
        for row in range(lattice.rows):
            word = WORD_DET[g] + row // 4
            for hcol in range(lattice.hcols):
                shift = DET_STRIDE * (row % 4) + hcol
                words[:, word] |= det[g][:, row, hcol].astype(np.uint64) << np.uint64(shift)

    # Pack erasure flags at bit 13 i + j
    d = lattice.distance
    for i in range(d):
        for j in range(d):
            bit = ERASURE_STRIDE * i + j
            words[:, WORD_ERASURE + bit // 32] |= (
                erasure[:, i, j].astype(np.uint64) << np.uint64(bit % 32))

    # Form the header from the summary bits and the tag
    summary = np.zeros(total, dtype=np.uint64)
    for word in range(1, ROW_WORDS):
        summary |= (words[:, word] != 0).astype(np.uint64) << np.uint64(word)
    words[:, WORD_HEADER] = (summary << np.uint64(16)) | tags.astype(np.uint64)
    return words.astype(np.uint32)


def unpack_row(lattice, words):
    """Read one packed row back into detector arrays, erasure flags and tag."""
    det = []
    for g in range(NUM_GRAPHS):
        rows = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
        for row in range(lattice.rows):
            word = int(words[WORD_DET[g] + row // 4])
            for hcol in range(lattice.hcols):
                rows[row, hcol] = (word >> (DET_STRIDE * (row % 4) + hcol)) & 1
        det.append(rows)
    d = lattice.distance
    field = 0
    for k in range(ERASURE_WORDS):
        field |= int(words[WORD_ERASURE + k]) << (32 * k)
    erasure = np.zeros((d, d), dtype=bool)
    for i in range(d):
        for j in range(d):
            erasure[i, j] = (field >> (ERASURE_STRIDE * i + j)) & 1
    tag = int(words[WORD_HEADER]) & 0xFFFF
    summary = int(words[WORD_HEADER]) >> 16
    return det, erasure, tag, summary


# Packet payload in the raw row

RAW_PAYLOAD_WORDS = 12
PAY_STAB_STRIDE = 6
PAY_STAB_X = 84
PAY_ERASURE = 168
PAY_READOUT_ERASURE = 169
QUBIT_STRIDE = 13


def raw_payload_words(payload):
    """Payload bits 383:0 as the 12 words that follow the header word of a raw row."""
    return [(payload >> (32 * k)) & 0xFFFFFFFF for k in range(RAW_PAYLOAD_WORDS)]


def _payload_value(words):
    value = 0
    for k, word in enumerate(words):
        value |= int(word) << (32 * k)
    return value


def _qubit_flags(lattice, value, base):
    d = lattice.distance
    flags = np.zeros((d, d), dtype=bool)
    for i in range(d):
        for j in range(d):
            flags[i, j] = (value >> (base + QUBIT_STRIDE * i + j)) & 1
    return flags


def unpack_syndrome(lattice, words):
    """Raw stabilizers of both graphs and the erasure flags of a SYNDROME raw row."""
    value = _payload_value(words)
    raw = []
    for base in (0, PAY_STAB_X):
        rows = np.zeros((lattice.rows, lattice.hcols), dtype=np.uint8)
        for row in range(lattice.rows):
            for hcol in range(lattice.hcols):
                rows[row, hcol] = (value >> (base + PAY_STAB_STRIDE * row + hcol)) & 1
        raw.append(rows)
    return raw, _qubit_flags(lattice, value, PAY_ERASURE)


def unpack_readout(lattice, words):
    """Data readouts and their erasure flags of a READOUT raw row."""
    value = _payload_value(words)
    readout = _qubit_flags(lattice, value, 0).astype(np.uint8)
    return readout, _qubit_flags(lattice, value, PAY_READOUT_ERASURE)
