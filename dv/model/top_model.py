# Top-level model of the static-patch path

import zlib
from dataclasses import dataclass, field

import numpy as np

from builder import build, tag_bottom
from decoder import Window, decode_window, plan_windows
from lattice import EDGE_TD, GRAPH_X, GRAPH_Z, HCOL_BITS, NUM_GRAPHS, ROW_BITS, Lattice
from noise import sample
from deadlines import DeadlinePlan
from surgery import MergeSpec, PatchSpec, SurgeryRun, plan_patch_windows, seam_plan

# Grid and rounds
NUM_TILES = 8
GRID_ROWS = 2
GRID_COLS = 4
ROUND_BITS = 24
ROUND_MASK = (1 << ROUND_BITS) - 1
ROUND_HALF = 1 << (ROUND_BITS - 1)
ROUND_HORIZON = 1 << 22
CMD_LEAD = 4
QUEUE_DEPTH = 4
MIN_DISTANCE = 3
MAX_DISTANCE = 13

# Packet layout
PKT_SYNDROME = 1
PKT_READOUT = 2
PKT_BEATS = 4
BEAT_BITS = 128
PKT_PAYLOAD_LSB = 64
PKT_CRC_LSB = 480
PKT_CRC_BYTES = 60
PAY_STAB_STRIDE = 6
PAY_STAB_X = 84
PAY_ERASURE = 168
PAY_READOUT_ERASURE = 169
QUBIT_STRIDE = 13

# Opcodes
OP_ALLOC = 1
OP_MERGE = 2
OP_SPLIT = 3
OP_MEASURE = 4
OP_FRAME = 5
OP_FENCE = 6
OPCODE_NAMES = {OP_ALLOC: "ALLOC", OP_MERGE: "MERGE", OP_SPLIT: "SPLIT",
                OP_MEASURE: "MEASURE", OP_FRAME: "FRAME", OP_FENCE: "FENCE"}
TIMED_OPCODES = (OP_ALLOC, OP_MERGE, OP_SPLIT, OP_MEASURE)
SURGERY_OPCODES = (OP_MERGE, OP_SPLIT)
BASIS_VALUES = {"Z": 0, "X": 1}
BASIS_NAMES = ("Z", "X")

# Fields each opcode uses besides ROUND and ID
USED_FIELDS = {
    OP_ALLOC: ("tile_a", "basis", "distance"),
    OP_MERGE: ("tile_a", "tile_b", "basis", "length"),
    OP_SPLIT: ("tile_a", "tile_b", "basis"),
    OP_MEASURE: ("tile_a", "basis"),
    OP_FRAME: ("tile_a",),
    OP_FENCE: ("tile_a", "tile_b"),
}
OPTIONAL_FIELDS = ("length", "distance", "basis", "tile_b")

# Error codes
ERR_NONE = 0
ERR_BAD_OPCODE = 1
ERR_BAD_FIELD = 2
ERR_BAD_DISTANCE = 3
ERR_NOT_ADJACENT = 4
ERR_BAD_BASIS = 5
ERR_TILE_BUSY = 6
ERR_NOT_ALLOCATED = 7
ERR_NOT_MERGED = 8
ERR_PAST_ROUND = 9
ERR_QUEUE_FULL = 10
ERR_UNSUPPORTED = 11
ERROR_NAMES = {ERR_NONE: "NONE", ERR_BAD_OPCODE: "BAD_OPCODE", ERR_BAD_FIELD: "BAD_FIELD",
               ERR_BAD_DISTANCE: "BAD_DISTANCE", ERR_NOT_ADJACENT: "NOT_ADJACENT",
               ERR_BAD_BASIS: "BAD_BASIS", ERR_TILE_BUSY: "TILE_BUSY",
               ERR_NOT_ALLOCATED: "NOT_ALLOCATED", ERR_NOT_MERGED: "NOT_MERGED",
               ERR_PAST_ROUND: "PAST_ROUND", ERR_QUEUE_FULL: "QUEUE_FULL",
               ERR_UNSUPPORTED: "UNSUPPORTED"}

# Fault kinds
FAULT_WINDOW_ABORT = 1
FAULT_LOG_UNCORRECTABLE = 2
FAULT_RING_UNCORRECTABLE = 3
FAULT_ENGINE_UNCORRECTABLE = 4
FAULT_SEAM_ABORT = 5
FAULT_READOUT_ERASED = 6
FAULT_SPLIT_ERASED = 7
FAULT_ALLOC_ERASED = 8

# Result kinds
RES_OUTCOME = 1
RES_FRAME = 2
RES_FENCE = 3
RES_ERROR = 4


# Round arithmetic

def round_after(r, x):
    """Round r is after round x."""
    return 1 <= ((r - x) & ROUND_MASK) <= ROUND_HALF - 1


def round_reached(r, x):
    """Round r has been reached by round x."""
    return (r & ROUND_MASK) == (x & ROUND_MASK) or round_after(x, r)


# Packets

def packet_crc(packet):
    """zlib crc32 over packet bytes 0 to 59."""
    data = (packet & ((1 << (8 * PKT_CRC_BYTES)) - 1)).to_bytes(PKT_CRC_BYTES, "little")
    return zlib.crc32(data)


def make_packet(tile, round_number, kind, payload, replay=0):
    header = (tile & 0xF) | (kind & 0xF) << 4 | (replay & 1) << 8 | (round_number & 0xFFFF) << 16
    packet = header | payload << PKT_PAYLOAD_LSB
    return packet | packet_crc(packet) << PKT_CRC_LSB


def packet_beats(packet):
    mask = (1 << BEAT_BITS) - 1
    return [(packet >> (BEAT_BITS * b)) & mask for b in range(PKT_BEATS)]


def parse_packet(packet):
    header = packet & ((1 << PKT_PAYLOAD_LSB) - 1)
    return {
        "tile": header & 0xF,
        "kind": (header >> 4) & 0xF,
        "replay": (header >> 8) & 1,
        "reserved_low": (header >> 9) & 0x7F,
        "round": (header >> 16) & 0xFFFF,
        "reserved_high": header >> 32,
        "payload": (packet >> PKT_PAYLOAD_LSB) & ((1 << 416) - 1),
        "crc": packet >> PKT_CRC_LSB,
        "crc_ok": (packet >> PKT_CRC_LSB) == packet_crc(packet),
    }


def syndrome_payload(raw_z, raw_x, erasure):
    """SYNDROME payload from raw stabilizers in graph coordinates and data erasure flags."""
    payload = 0
    for base, raw in ((0, raw_z), (PAY_STAB_X, raw_x)):
        for row, hcol in zip(*np.nonzero(raw)):
            payload |= 1 << (base + PAY_STAB_STRIDE * int(row) + int(hcol))
    for i, j in zip(*np.nonzero(erasure)):
        payload |= 1 << (PAY_ERASURE + QUBIT_STRIDE * int(i) + int(j))
    return payload


def readout_payload(readout, erasure):
    payload = 0
    for i, j in zip(*np.nonzero(readout)):
        payload |= 1 << (QUBIT_STRIDE * int(i) + int(j))
    for i, j in zip(*np.nonzero(erasure)):
        payload |= 1 << (PAY_READOUT_ERASURE + QUBIT_STRIDE * int(i) + int(j))
    return payload


# Command and result words

@dataclass(frozen=True)
class Command:
    opcode: int
    id: int = 0
    tile_a: int = 0
    tile_b: int = 0
    basis: int = 0
    distance: int = 0
    length: int = 0
    reserved: int = 0
    round: int = 0

    @property
    def word(self):
        return ((self.opcode & 0xF) << 60 | (self.id & 0xFF) << 52 | (self.tile_a & 0xF) << 48
                | (self.tile_b & 0xF) << 44 | (self.basis & 0x3) << 42
                | (self.distance & 0xF) << 38 | (self.length & 0x3F) << 32
                | (self.reserved & 0xFF) << 24 | (self.round & ROUND_MASK))

    @classmethod
    def from_word(cls, word):
        return cls(opcode=(word >> 60) & 0xF, id=(word >> 52) & 0xFF, tile_a=(word >> 48) & 0xF,
                   tile_b=(word >> 44) & 0xF, basis=(word >> 42) & 0x3,
                   distance=(word >> 38) & 0xF, length=(word >> 32) & 0x3F,
                   reserved=(word >> 24) & 0xFF, round=word & ROUND_MASK)

    def tiles(self):
        if self.opcode in (OP_MERGE, OP_SPLIT, OP_FENCE):
            return sorted({self.tile_a, self.tile_b})
        return [self.tile_a]

    def text(self):
        name = OPCODE_NAMES.get(self.opcode, f"OP{self.opcode}")
        return (f"{name} id={self.id} a={self.tile_a} b={self.tile_b} basis={self.basis} "
                f"d={self.distance} len={self.length} res={self.reserved} round={self.round}")


def result_word(kind, command_id, tile_a, tile_b, info, round_number):
    return ((kind & 0xF) << 60 | (command_id & 0xFF) << 52 | (tile_a & 0xF) << 48
            | (tile_b & 0xF) << 44 | (info & 0xFFFFF) << 24 | (round_number & ROUND_MASK))


def error_word(command, code):
    return result_word(RES_ERROR, command.id, command.tile_a, command.tile_b, code << 16,
                       command.round)


def fence_word(command):
    return result_word(RES_FENCE, command.id, command.tile_a, command.tile_b, 0, command.round)


def outcome_word(command_id, tile, round_number, basis, value, readout=1, untrusted=0,
                 tile_b=0):
    info = (value & 1) << 19 | (untrusted & 1) << 18 | (readout & 1) << 17 | (basis & 3) << 15
    return result_word(RES_OUTCOME, command_id, tile, tile_b, info, round_number)


def decode_result(word):
    return {"kind": (word >> 60) & 0xF, "id": (word >> 52) & 0xFF, "tile_a": (word >> 48) & 0xF,
            "tile_b": (word >> 44) & 0xF, "info": (word >> 24) & 0xFFFFF,
            "round": word & ROUND_MASK}


# Command checks

def grid_position(tile):
    return tile // GRID_COLS, tile % GRID_COLS


def neighbour_kind(a, b):
    """'h' for horizontal neighbours, 'v' for vertical ones, None otherwise."""
    row_a, column_a = grid_position(a)
    row_b, column_b = grid_position(b)
    if row_a == row_b and abs(column_a - column_b) == 1:
        return "h"
    if column_a == column_b and abs(row_a - row_b) == 1:
        return "v"
    return None


@dataclass
class Merge:
    partner: int
    start: int
    length: int

    @property
    def end(self):
        return (self.start + self.length) & ROUND_MASK


@dataclass
class ProjectedTile:
    live: bool = False
    distance: int = 0
    merge: Merge = None
    closed: tuple = None
    last_round: int = None
    last_reached: bool = False
    queue: list = field(default_factory=list)


class CommandChecker:
    """Projected state and the rejection rules of the command controller."""

    def __init__(self, surgery_en=True, cmd_lead=CMD_LEAD):
        self.surgery_en = surgery_en
        self.cmd_lead = cmd_lead
        self.tiles = [ProjectedTile() for _ in range(NUM_TILES)]

    def pending(self, tile, started=None):
        """Timed commands of a tile whose rounds the builder has not started."""
        queue = self.tiles[tile].queue
        if started is None:
            return len(queue)
        return sum(1 for round_number in queue if not started(tile, round_number))

    def advance(self, current):
        """Note the last command rounds that the current round has reached.

        The controller keeps this as a flag, so a round more than 2^23 behind never looks
        like a future one again; call it at least once every 2^23 rounds.
        """
        for state in self.tiles:
            if state.last_round is not None and round_reached(state.last_round, current):
                state.last_reached = True

    def open_merge(self, tile, round_number):
        """The tile's open merge as a command at a round sees it: one whose E is before the
        round has ended, SPLIT or not."""
        merge = self.tiles[tile].merge
        if merge is not None and round_after(round_number, merge.end):
            return None
        return merge

    def last_closed(self, tile, round_number):
        """(partner, E) of the tile's last closed merge as a command at a round sees it."""
        merge = self.tiles[tile].merge
        if merge is not None and round_after(round_number, merge.end):
            return merge.partner, merge.end
        return self.tiles[tile].closed

    def close_ended(self, tile, round_number):
        """Close the tile's merge on both tiles if it ended before the round. Both tiles take
        E as their last command round, as the SPLIT would have given them, so that the
        partner takes no command at a round of the merge."""
        merge = self.tiles[tile].merge
        if merge is None or not round_after(round_number, merge.end):
            return
        for one, other in ((tile, merge.partner), (merge.partner, tile)):
            state = self.tiles[one]
            state.merge = None
            state.closed = (other, merge.end)
            state.last_round = merge.end
            state.last_reached = False

    def check(self, command, current, started=None):
        """Error code of a command taken at round current, ERR_NONE when accepted.

        started(tile, round) tells whether the builder has started a queued round; without
        it every queued command counts.
        """
        op = command.opcode
        if op not in OPCODE_NAMES:
            return ERR_BAD_OPCODE
        if op in SURGERY_OPCODES and not self.surgery_en:
            return ERR_UNSUPPORTED

        # Check the fields
        used = USED_FIELDS[op]
        if command.tile_a >= NUM_TILES:
            return ERR_BAD_FIELD
        if "tile_b" in used and command.tile_b >= NUM_TILES:
            return ERR_BAD_FIELD
        if command.reserved:
            return ERR_BAD_FIELD
        for name in OPTIONAL_FIELDS:
            if name not in used and getattr(command, name):
                return ERR_BAD_FIELD
        if "basis" in used and command.basis > 1:
            return ERR_BAD_FIELD
        if op in SURGERY_OPCODES and command.tile_a == command.tile_b:
            return ERR_BAD_FIELD
        if op not in TIMED_OPCODES:
            return ERR_NONE

        a = self.tiles[command.tile_a]
        b = self.tiles[command.tile_b] if op in SURGERY_OPCODES else None

        # Check distances and the merge length
        if op == OP_ALLOC and (command.distance % 2 == 0
                               or not MIN_DISTANCE <= command.distance <= MAX_DISTANCE):
            return ERR_BAD_DISTANCE
        if op == OP_MERGE and a.live and b.live and a.distance != b.distance:
            return ERR_BAD_DISTANCE
        if op == OP_MERGE and command.length < (a.distance if a.live else MIN_DISTANCE):
            return ERR_BAD_FIELD

        # Check the seam geometry
        if op in SURGERY_OPCODES:
            kind = neighbour_kind(command.tile_a, command.tile_b)
            if kind is None:
                return ERR_NOT_ADJACENT
            horizontal_basis = BASIS_VALUES["Z"] if op == OP_MERGE else BASIS_VALUES["X"]
            if (kind == "h") != (command.basis == horizontal_basis):
                return ERR_BAD_BASIS

        # Check the tile states
        if op != OP_ALLOC and (not a.live or (b is not None and not b.live)):
            return ERR_NOT_ALLOCATED
        if op == OP_ALLOC and a.live:
            return ERR_TILE_BUSY
        # A MERGE or MEASURE after E of an open merge closes it first
        if op == OP_MERGE and (self.open_merge(command.tile_a, command.round) is not None
                               or self.open_merge(command.tile_b, command.round) is not None):
            return ERR_TILE_BUSY
        if op == OP_MEASURE and self.open_merge(command.tile_a, command.round) is not None:
            return ERR_TILE_BUSY
        before = (command.round - 1) & ROUND_MASK
        if op == OP_MERGE and (
                self.last_closed(command.tile_a, command.round) == (command.tile_b, before)
                or self.last_closed(command.tile_b, command.round) == (command.tile_a, before)):
            return ERR_TILE_BUSY
        if op == OP_SPLIT:
            if (a.merge is None or b.merge is None or a.merge.partner != command.tile_b
                    or b.merge.partner != command.tile_a):
                return ERR_NOT_MERGED
            if command.round != (a.merge.start + a.merge.length) & ROUND_MASK:
                return ERR_NOT_MERGED

        # Check the round
        ahead = (command.round - current) & ROUND_MASK
        if not self.cmd_lead < ahead < ROUND_HORIZON:
            return ERR_PAST_ROUND
        for tile in command.tiles():
            state = self.tiles[tile]
            last = state.last_round
            if (last is not None and not state.last_reached and not round_reached(last, current)
                    and not round_after(command.round, last)):
                return ERR_PAST_ROUND

        # Check the queues
        for tile in command.tiles():
            if self.pending(tile, started) >= QUEUE_DEPTH:
                return ERR_QUEUE_FULL
        return ERR_NONE

    def accept(self, command):
        """Apply an accepted command to the projected state."""
        op = command.opcode
        if op not in TIMED_OPCODES:
            return
        a = self.tiles[command.tile_a]
        if op in (OP_MERGE, OP_MEASURE):
            for tile in command.tiles():
                self.close_ended(tile, command.round)
        if op == OP_ALLOC:
            a.live = True
            a.distance = command.distance
        elif op == OP_MERGE:
            b = self.tiles[command.tile_b]
            a.merge = Merge(command.tile_b, command.round, command.length)
            b.merge = Merge(command.tile_a, command.round, command.length)
        elif op == OP_SPLIT:
            a.merge = None
            self.tiles[command.tile_b].merge = None
            a.closed = (command.tile_b, command.round)
            self.tiles[command.tile_b].closed = (command.tile_a, command.round)
        elif op == OP_MEASURE:
            a.live = False
        for tile in command.tiles():
            self.tiles[tile].last_round = command.round
            self.tiles[tile].last_reached = False
            self.tiles[tile].queue.append(command.round)


# Static patches

@dataclass(frozen=True)
class FrameState:
    through: int
    live: int
    untrusted: int
    z: int
    x: int


# A patch of the run: the merge model's specification serves both paths
Patch = PatchSpec


@dataclass
class CommitRecord:
    tile: int
    first_round: int
    layers: int
    commit_layers: int
    final: bool
    cut_z: int
    cut_x: int
    corrections: int
    offset_z: int = 0
    offset_x: int = 0
    cut_high_z: int = 0
    cut_high_x: int = 0

    def fields(self):
        """Fields of the extended commit record; a static window has no merge segment."""
        return (self.first_round, self.commit_layers, int(self.final), self.cut_z, self.cut_x,
                0, 0, 0, 0, 0, self.offset_z, self.offset_x, self.cut_high_z, self.cut_high_x,
                0, 0)


class PatchResult:
    """Packets, windows, frame states and readout outcome of one static patch.

    With abort_all every window misses its hard deadline: nothing commits, each window's
    rounds still count as committed, and the frame turns untrusted with its bits at 0.
    erasure is the probability of a heralded erasure of each data qubit in each round.
    """

    def __init__(self, patch, abort_all=False, erasure=0.0):
        self.patch = patch
        self.abort_all = abort_all
        lattice = Lattice(patch.distance)
        rounds = patch.measure_round - patch.alloc_round
        rng = np.random.default_rng(patch.seed)
        self.noise = sample(lattice, rng, patch.p, rounds, q=patch.p, erasure=erasure,
                            alloc_basis=patch.alloc_basis, readout=True,
                            first_round=patch.alloc_round, measure_basis=patch.measure_basis)
        self.rows = build(self.noise)
        self.packets = self._packets()
        self.commits = []
        self.frames = [FrameState(patch.alloc_round - 1, 1, 0, 0, 0)]
        self.windows = list(plan_windows(patch.alloc_round, patch.distance, patch.measure_round,
                                         patch.measure_round))
        if not self.windows or not self.windows[-1][3]:
            raise RuntimeError(f"tile {patch.tile}: window plan does not end at the readout")
        if abort_all:
            self._abort()
        else:
            self._decode()
        frame = self.frames[-1]
        self.untrusted = frame.untrusted
        self.raw_parity = self.noise.readout_parity()
        frame_bit = frame.x if patch.measure_basis == "Z" else frame.z
        self.value = self.raw_parity ^ frame_bit
        self.frames.append(FrameState(frame.through, 0, frame.untrusted, frame.z, frame.x))

    def _packets(self):
        noise = self.noise
        patch = self.patch
        packets = []
        for index in range(noise.rounds):
            payload = syndrome_payload(noise.raw[GRAPH_Z][index], noise.raw[GRAPH_X][index],
                                       noise.erasure[index])
            packets.append((patch.alloc_round + index,
                            make_packet(patch.tile, patch.alloc_round + index, PKT_SYNDROME,
                                        payload)))
        payload = readout_payload(noise.readout, noise.erasure[noise.rounds])
        packets.append((patch.measure_round,
                        make_packet(patch.tile, patch.measure_round, PKT_READOUT, payload)))
        return packets

    def _decode(self):
        patch = self.patch
        lattice = self.rows.lattice
        carry = np.zeros((NUM_GRAPHS, lattice.rows, lattice.hcols), dtype=np.uint8)
        frame_z = 0
        frame_x = 0
        for start, layers, commit, final in self.windows:
            window = Window.from_rows(self.rows, start - patch.alloc_round, layers, commit,
                                      final, carry)
            result = decode_window(window)
            carry = result.carry
            frame_x ^= result.cut[GRAPH_Z]
            frame_z ^= result.cut[GRAPH_X]
            offset = window_offsets(window, result)
            self.commits.append(CommitRecord(patch.tile, start, layers, commit, final,
                                             result.cut[GRAPH_Z], result.cut[GRAPH_X],
                                             len(result.corrections), offset[GRAPH_Z],
                                             offset[GRAPH_X], result.cut_high[GRAPH_Z],
                                             result.cut_high[GRAPH_X]))
            self.frames.append(FrameState(start + commit - 1, 1, 0, frame_z, frame_x))


    def _abort(self):
        for start, _, commit, _ in self.windows:
            self.frames.append(FrameState(start + commit - 1, 1, 1, 0, 0))


def window_offsets(window, result):
    """Parity per graph of the committed TD flips in layers with the graph's BOTTOM flag."""
    offset = [0, 0]
    for g, address, index in result.corrections:
        layer = address >> (ROW_BITS + HCOL_BITS)
        if index == EDGE_TD and window.tags[layer] & tag_bottom(g):
            offset[g] ^= 1
    return offset


class SurgeryPatchResult:
    """One patch of a run with merges, in the shape of PatchResult."""

    def __init__(self, patch, run):
        self.patch = patch
        self.abort_all = False
        key = (patch.tile, patch.alloc_round)
        self.windows = run.windows[key]
        self.commits = [record for record in run.commits[key] if not record.aborted]
        self.frames = run.frame_states[key]
        readout = run.readouts[key]
        self.raw_parity = readout.raw_parity
        self.value = readout.value
        self.untrusted = readout.untrusted
        self.truth = readout.truth
        self.packets = []
        for tile, round_number, kind, payload, erased in run.packet_payloads():
            if tile == patch.tile and patch.alloc_round <= round_number <= patch.measure_round:
                self.packets.append((round_number,
                                     make_packet(tile, round_number, kind, payload)))


# Whole block

@dataclass
class Sent:
    send_round: int
    command: Command
    verdict: int = ERR_NONE
    results: list = field(default_factory=list)
    waits_for: list = field(default_factory=list)
    beyond_run: bool = False


class TopModel:
    """Expected behaviour of the block for a run of static patches.

    commands is the list of (send round, Command) in the order the control processor sends
    them. noise maps (tile, ALLOC round) to (p, seed) for every patch that starts within the
    run. Timed commands whose rounds lie at or past the end of the run are checked and
    queued, but nothing of them is expected.

    hard_deadline is the DEADLINES.HARD_DEADLINE value of the whole run. At 0 every window
    commits, and so it does at LONG_HARD_DEADLINE or more, which no default reaches. At 1
    every window is aborted: its last layer L is built only after the packet of round L,
    which anchors the current round to L + 1 at the latest, and the window is aborted when
    the current round reaches L + 1. Other values depend on the decode timing
    and are not modelled, except in deadline_pulses: spans (X, Y) of rounds in which the
    scenario holds HARD_DEADLINE at 1 and outside which it is 0 (see SurgeryRun).

    dropped lists tile-rounds whose packet is never sent or replayed; erased lists tile-rounds
    whose packets are sent but that end erased all the same, because every transmission is
    corrupted or the raw row is lost to an uncorrectable word. noise entries may carry a third
    value, the heralded erasure probability of the patch, which only runs of static patches
    without erased rounds, planted errors or deadline pulses model. seam_aborts lists seam
    windows (owner, S, first round) aborted for an uncorrectable seam store word. rebuilds
    lists surgery.Rebuild entries: tile windows restarted for an uncorrectable detector-ring
    word whose rebuild meets a raw word lost, and which it still completes. read_erased lists
    the tile-rounds of erased whose raw row is lost when the builder reads it, so the round is
    erased as it is built rather than at its replay deadline. window_aborts lists tile windows
    (tile, first round, round) aborted at their hard deadline in that round, which the
    scenario arranges, while every other window commits. cmd_lead is the command lead in
    rounds that the block applies, which is at least AHEAD_ROUNDS + 2.

    deadlines is (SOFT_DEADLINE, HARD_DEADLINE, REPLAY_DEADLINE) of the whole run, and
    optionally AHEAD_ROUNDS, which also raises cmd_lead, in place of hard_deadline. The
    deadline plan (deadlines.DeadlinePlan) then gives every tile
    and seam window's late and abort rounds from the dropped and erased rounds, and the
    windows that it aborts are added to window_aborts and seam_aborts.

    builder_lag is the (least, most) number of rounds by which the builder's last started
    round of a tile may trail the current round when a command is checked, BUILDER_LAG
    unless the scenario gives a narrower span.
    """

    # Hard deadline above the largest default, 2 d at d = 13
    LONG_HARD_DEADLINE = 27

    # Spread of the block's round against the sender's, and of the builder behind it
    ROUND_SPREAD = (-1, 0, 1)
    BUILDER_LAG = (0, 3)

    def __init__(self, variant, run_rounds, commands, noise, hard_deadline=0, seed=0,
                 planted=(), dropped=(), deadline_pulses=(), erased=(), seam_aborts=(),
                 rebuilds=(), read_erased=(), window_aborts=(), cmd_lead=CMD_LEAD,
                 deadlines=None, builder_lag=None):
        self.seed = seed
        self.builder_lag = self.BUILDER_LAG if builder_lag is None else builder_lag
        self.deadlines = deadlines
        self.deadline_plan = None
        self.read_erased = tuple(read_erased)
        self.window_aborts = tuple(window_aborts)
        self.rebuilds = tuple(rebuilds)
        self.seam_aborts = tuple(seam_aborts)
        self.planted = tuple(planted)
        self.dropped = tuple(dropped)
        self.erased = tuple(erased)
        self.deadline_pulses = tuple(deadline_pulses)
        self.merges = []
        self._open_merges = {}
        if hard_deadline >= self.LONG_HARD_DEADLINE:
            hard_deadline = 0
        if hard_deadline not in (0, 1):
            raise NotImplementedError(f"hard deadline {hard_deadline} depends on decode timing")
        self.hard_deadline = hard_deadline
        self.variant = variant
        self.run_rounds = run_rounds
        if deadlines is not None and len(deadlines) > 3:
            cmd_lead = max(cmd_lead, deadlines[3] + 2)
        self.checker = CommandChecker(surgery_en=(variant == "A"), cmd_lead=cmd_lead)
        self.noise = dict(noise)
        self.sent = []
        self.intervals = [[] for _ in range(NUM_TILES)]
        self.patches = []
        self._open_allocs = {}
        self._check_all(commands)
        if deadlines is not None:
            self._plan_deadlines()
        self._run_patches()
        self._form_results()

    # Commands

    def _started(self, current, lag):
        def started(tile, round_number):
            if round_number >= self.run_rounds or round_number > current - lag:
                return False
            return any(first <= round_number <= last for first, last in self.intervals[tile])
        return started

    def _check_all(self, commands):
        previous = 0
        for send_round, command in commands:
            if send_round < previous:
                raise ValueError(f"send rounds go backwards at {command.text()}")
            previous = send_round

            # Require one verdict over every plausible block round and builder position
            self.checker.advance(max(0, send_round + self.ROUND_SPREAD[0]))
            verdicts = set()
            for spread in self.ROUND_SPREAD:
                current = max(0, send_round + spread)
                for lag in self.builder_lag:
                    verdicts.add(self.checker.check(command, current,
                                                    self._started(current, lag)))
            if len(verdicts) != 1:
                names = ", ".join(ERROR_NAMES[v] for v in sorted(verdicts))
                raise ValueError(f"verdict of {command.text()} sent at {send_round} depends on "
                                 f"timing: {names}")
            sent = Sent(send_round, command, verdicts.pop())
            self.sent.append(sent)
            if sent.verdict == ERR_NONE:
                self.checker.accept(command)
                self._track(sent)

    def _track(self, sent):
        command = sent.command
        op = command.opcode
        if op in SURGERY_OPCODES:
            self._track_merge(sent)
            return
        if op in (OP_FRAME, OP_FENCE):
            return
        sent.beyond_run = command.round >= self.run_rounds
        if op == OP_ALLOC:
            self._open_allocs[command.tile_a] = sent
            if not sent.beyond_run:
                self.intervals[command.tile_a].append((command.round, ROUND_MASK))
            return
        alloc = self._open_allocs.pop(command.tile_a)
        if alloc.beyond_run:
            return
        if sent.beyond_run:
            raise ValueError(f"tile {command.tile_a}: patch at {alloc.command.round} is not "
                             f"measured within the run")
        first = alloc.command.round
        self.intervals[command.tile_a][-1] = (first, command.round)
        key = (command.tile_a, first)
        if key not in self.noise:
            raise ValueError(f"no noise parameters for the patch of tile {key[0]} at {key[1]}")
        p, seed = self.noise[key][:2]
        self.patches.append(Patch(command.tile_a, first, alloc.command.distance,
                                  BASIS_NAMES[alloc.command.basis], command.round,
                                  BASIS_NAMES[command.basis], p, seed))

    def _track_merge(self, sent):
        command = sent.command
        sent.beyond_run = command.round >= self.run_rounds
        pair = (min(command.tile_a, command.tile_b), max(command.tile_a, command.tile_b))
        if command.opcode == OP_SPLIT:
            self._open_merges.pop(pair)
            return

        # Record the merge at its MERGE, as it ends at E whether or not a SPLIT follows
        self._open_merges[pair] = sent
        if sent.beyond_run:
            return
        if command.round + command.length >= self.run_rounds:
            raise ValueError(f"the merge of tiles {pair} does not end within the run")
        self.merges.append(MergeSpec(pair[0], pair[1], command.round, command.length,
                                     command.id, command.tile_a, command.tile_b))

    # Deadlines

    def _plan_deadlines(self):
        if self.hard_deadline or self.deadline_pulses or self.window_aborts or self.seam_aborts:
            raise ValueError("a deadline plan replaces hard_deadline, pulses and named aborts")
        if self.read_erased or self.rebuilds:
            raise NotImplementedError("the deadline plan takes dropped and erased rounds only")
        soft, hard, replay_deadline, *ahead_rounds = self.deadlines
        patches = []
        for patch in self.patches:
            splits = [m.end for m in self.merges if patch.tile in (m.owner, m.partner)
                      and patch.alloc_round <= m.start <= patch.measure_round]
            patches.append((patch.tile, patch.alloc_round, patch.measure_round, patch.distance,
                            plan_patch_windows(patch.alloc_round, patch.distance, splits,
                                               patch.measure_round)))
        distance = {(p.tile, p.alloc_round): p.distance for p in self.patches}
        seams = []
        starts = {}
        for merge in self.merges:
            d = [distance[key] for key in distance if key[0] == merge.owner
                 and key[1] <= merge.start][-1]
            windows = seam_plan(merge, d)
            seams.append((merge.owner, merge.partner, merge.start, d, windows))
            starts.update({(merge.owner, first): merge.start for first, _, _, _ in windows})
        self.deadline_plan = DeadlinePlan(patches, seams, self.dropped + self.erased, soft,
                                          hard, replay_deadline, *ahead_rounds)
        self.window_aborts = tuple(self.deadline_plan.tile_aborts())
        self.seam_aborts = tuple(self.deadline_plan.seam_aborts(starts))

    # Patches

    def _run_patches(self):
        for tile, alloc in self._open_allocs.items():
            if not alloc.beyond_run:
                raise ValueError(f"tile {tile}: patch at {alloc.command.round} is not measured")
        self.surgery = None
        erasure = {key: value[2] for key, value in self.noise.items() if len(value) > 2}
        if (self.merges or self.dropped or self.erased or self.planted or self.deadline_pulses
                or self.rebuilds or self.window_aborts):
            if self.hard_deadline == 1:
                raise NotImplementedError("merges with every window aborted are not modelled")
            if any(erasure.values()):
                raise NotImplementedError("heralded erasures are modelled in static runs only")
            self.surgery = SurgeryRun(
                self.patches, self.merges, self.seed, self.planted,
                self.dropped + self.erased, self.deadline_pulses, self.seam_aborts,
                self.rebuilds, self.read_erased, self.window_aborts)
            self.patch_results = [SurgeryPatchResult(patch, self.surgery)
                                  for patch in self.patches]
        else:
            self.patch_results = [
                PatchResult(patch, abort_all=self.hard_deadline == 1,
                            erasure=erasure.get((patch.tile, patch.alloc_round), 0.0))
                for patch in self.patches]
        self.by_measure = {(r.patch.tile, r.patch.measure_round): r for r in self.patch_results}
        self.by_merge = {}
        if self.surgery is not None:
            # Command ids repeat in long runs, so a merge is found by its id and round
            self.by_merge = {(m.command_id, m.start): self.surgery.merge_results[m.key]
                             for m in self.merges}

    def frame_states(self, tile):
        """Admissible FRAME states of a tile in the order the tile passes through them."""
        states = [FrameState(0, 0, 0, 0, 0)]
        for result in sorted(self.patch_results, key=lambda r: r.patch.alloc_round):
            if result.patch.tile == tile:
                states += result.frames
        return states

    # Results

    def _form_results(self):
        outstanding = [[] for _ in range(NUM_TILES)]
        for sent in self.sent:
            command = sent.command
            if sent.verdict != ERR_NONE:
                sent.results.append(error_word(command, sent.verdict))
                continue
            if command.opcode == OP_MERGE:
                pair = sorted((command.tile_a, command.tile_b))
                if sent.beyond_run:
                    for tile in pair:
                        outstanding[tile].append(None)
                    continue
                result = self.by_merge[(command.id, command.round)]
                word = outcome_word(command.id, command.tile_a, command.round, command.basis,
                                    result.value, readout=0, untrusted=result.untrusted,
                                    tile_b=command.tile_b)
                sent.results.append(word)
                for tile in pair:
                    outstanding[tile].append(word)
            elif command.opcode == OP_MEASURE:
                if sent.beyond_run:
                    outstanding[command.tile_a].append(None)
                    continue
                result = self.by_measure[(command.tile_a, command.round)]
                word = outcome_word(command.id, command.tile_a, command.round,
                                    command.basis, result.value, untrusted=result.untrusted)
                sent.results.append(word)
                outstanding[command.tile_a].append(word)
            elif command.opcode == OP_FENCE:
                waits = [w for tile in command.tiles() for w in outstanding[tile]]
                if None in waits:
                    raise ValueError(f"{command.text()} waits for an outcome beyond the run")
                sent.waits_for = waits
                sent.results.append(fence_word(command))

    def result_words(self):
        return [word for sent in self.sent for word in sent.results]

    def packets(self):
        """Every packet that the front end sends, as (tile, round, packet), by round and tile.

        A dropped packet is neither sent nor replayed and is not listed; a packet of an erased
        round is.
        """
        packets = [(result.patch.tile, round_number, packet)
                   for result in self.patch_results for round_number, packet in result.packets
                   if (result.patch.tile, round_number) not in self.dropped]
        return sorted(packets, key=lambda item: (item[1], item[0]))

    def seam_records(self):
        """Seam window commit records of every merge, in the order the windows end.

        An aborted seam window commits nothing and is not listed.
        """
        if self.surgery is None:
            return []
        records = [record for merge in self.merges
                   for record in self.surgery.merge_results[merge.key].seam_records
                   if not record.aborted]
        return sorted(records, key=lambda record: (record.last_round, record.tile))

    def commits(self, tile):
        return [commit for result in sorted(self.patch_results,
                                            key=lambda r: r.patch.alloc_round)
                if result.patch.tile == tile for commit in result.commits]

    def windows(self, tile):
        """Window plan of a tile as (start round, layers, commit layers, final)."""
        return [window for result in sorted(self.patch_results,
                                            key=lambda r: r.patch.alloc_round)
                if result.patch.tile == tile for window in result.windows]

    def aborted_windows(self):
        if self.surgery is not None:
            return sum(record.aborted for records in self.surgery.commits.values()
                       for record in records)
        return sum(len(result.windows) for result in self.patch_results if result.abort_all)


    def aborted_seam_windows(self):
        if self.surgery is None:
            return 0
        return sum(record.aborted for merge in self.merges
                   for record in self.surgery.merge_results[merge.key].seam_records)

    def faults(self):
        """Fault records (kind, tile, round) that the run logs, in no particular order."""
        records = []
        if self.surgery is None:
            return records
        for (tile, _), commits in self.surgery.commits.items():
            records += [(FAULT_WINDOW_ABORT, tile, record.first_round)
                        for record in commits if record.aborted]
        for result in self.patch_results:
            if not self.surgery.readouts[(result.patch.tile, result.patch.alloc_round)].erased:
                continue
            records.append((FAULT_READOUT_ERASED, result.patch.tile, result.patch.measure_round))
        for rebuild in self.rebuilds:
            records.append((FAULT_RING_UNCORRECTABLE, rebuild.tile, rebuild.window))
            records.append((FAULT_LOG_UNCORRECTABLE, rebuild.tile, rebuild.round))
        for (tile, alloc_round), event in self.surgery.alloc_event.items():
            if event.erased:
                records.append((FAULT_ALLOC_ERASED, tile, alloc_round))
        for merge in self.merges:
            result = self.surgery.merge_results[merge.key]
            records += [(FAULT_SEAM_ABORT, merge.owner, merge.start)
                        for record in result.seam_records if record.aborted]
            if result.split_erased:
                records.append((FAULT_SPLIT_ERASED, merge.owner, merge.end))
        return records
