#!/usr/bin/env python3
# Top-level scenario writer
#
# Records, one a line, fields separated by single spaces, '#' starts a comment:
#   variant A|B
#   rounds N
#   expect_hold 1, expect_aborts N
#   csr send_round address data
#   cmd send_round word, cmd_after send_round fence_id word
#   pkt tile round beat0 beat1 beat2 beat3
#   corrupt tile round: corrupt the first transmission of this packet (the block must
#     request a replay; the replay carries the listed packet with REPLAY set)
#   drop tile round: the packet is neither sent nor replayed (no pkt line); the block
#     erases the round
#   result word, frame_exact word
#   window tile first_round layers commit_layers final
#   commit tile first_round commit_layers final cut_z cut_x segment_valid segment_layer
#     cut_late_z cut_late_x facing offset_z offset_x cut_high_z cut_high_x cut_high_late_z
#     cut_high_late_x: one per committed tile window; an aborted window has none
#   seam owner first_round commit_layers final outcome_cut byproduct: one per committed
#     seam window, in the order the seam windows end (last layer, then owner); an aborted
#     window has none
#   merge id owner partner vertical S E: one per merge of the run
#   seam_deadline owner first_round layer: one per seam window, the last layer of the later
#     tile window that commits its last round, which its deadlines count from
#   deadline tile|seam tile first_round late_round hard_round end_round aborted: one per
#     window when the model plans every deadline; late_round is L + SOFT, hard_round the
#     round of the hard deadline, end_round the round of the abort, or the first round in
#     which the window can commit. The bench then checks hold in every round, and that every
#     window that is not aborted commits before the block's current round reaches hard_round
#   byproduct owner E z x: what the split at E folds into the owner's frame; a frame
#     state with through >= E lists it folded in, and a FRAME reply sent before the seam
#     record of that merge has been seen may still lack it
#   frame tile through live untrusted z x
#   corrupt_all tile round: every transmission of the packet, first and replays, is corrupted
#     and the round ends erased
#   erase tile round: the packet is sent, but the round ends erased (an upset raw row)
#   upset kind:index:address:bits:cycle[:mode]: an SRAM upset (see psc_tb_upset.sv)
#   check_faults: the fault log holds exactly the fault records of the file
#   fault kind tile round|any: one expected fault record; any is the first round of any
#     window of the tile
#   counter index value, counter_min index value: a counter's value at the end of the run
#   seam_carry owner first_round in_z in_x out_z out_x: carry rows into and out of a
#     committed seam window, bit k for node k of the seam graph
#   seam_correction owner first_round graph node edge: one committed flip of a seam window
#   seam_handover: some seam window with a nonzero carry row in runs on another seam decoder
#     than the window of its merge before it

import argparse
import os
import sys
import time

from deadlines import REPLAY_DEADLINE
from top_model import (BASIS_VALUES, ERR_BAD_DISTANCE, ERR_BAD_FIELD, ERR_BAD_BASIS,
                       ERR_BAD_OPCODE, ERR_NONE, ERR_NOT_ADJACENT, ERR_NOT_ALLOCATED,
                       ERR_NOT_MERGED, ERR_PAST_ROUND, ERR_QUEUE_FULL, ERR_TILE_BUSY,
                       ERR_UNSUPPORTED, ERROR_NAMES, FAULT_LOG_UNCORRECTABLE, NUM_TILES,
                       OP_ALLOC, OP_FENCE, OP_FRAME, OP_MEASURE, OP_MERGE, OP_SPLIT, RES_FRAME,
                       ROUND_HORIZON, SURGERY_OPCODES, Command, FrameState, TopModel,
                       packet_beats, result_word)
from lattice import GRAPH_X, GRAPH_Z
from surgery import (REBUILD_BEFORE, REBUILD_HEADER, REBUILD_PAIR, REBUILD_PAYLOAD, Planted,
                     Rebuild)

# Rounds between a command's send round and the round it names
SEND_LEAD = 9
MERGE_LEAD = 7
MEASURE_NOTICE = 30
DRAIN_ROUNDS = 4
FAR_ROUND = 1_000_000
MAX_COMMANDS = 256

# Register offsets and fields
CSR_DEADLINES = 0x020
HARD_DEADLINE_LSB = 8
HARD_DEADLINE_MASK = 0xFF

REACHABLE = {
    "A": {ERR_BAD_OPCODE, ERR_BAD_FIELD, ERR_BAD_DISTANCE, ERR_NOT_ADJACENT, ERR_BAD_BASIS,
          ERR_NOT_ALLOCATED, ERR_TILE_BUSY, ERR_NOT_MERGED, ERR_PAST_ROUND, ERR_QUEUE_FULL},
    "B": {ERR_BAD_OPCODE, ERR_UNSUPPORTED, ERR_BAD_FIELD, ERR_BAD_DISTANCE, ERR_NOT_ALLOCATED,
          ERR_TILE_BUSY, ERR_PAST_ROUND, ERR_QUEUE_FULL},
}


class Scenario:
    """Commands, patches and expected verdicts of one scenario before the model runs."""

    def __init__(self, name, variant, seed):
        self.name = name
        self.variant = variant
        self.seed = seed
        self.commands = []
        self.noise = {}
        self.expected = {}
        self.next_id = 1
        self.last_round = 0
        self.notes = []
        self.after = {}
        self.exact_frames = []
        self.csrs = []
        self.hard_deadline = 0
        self.expect_hold = False
        self.expect_aborts = False
        self.planted = []
        self.dropped = []
        self.corrupted = []
        self.deadline_pulses = []
        self.corrupted_all = []
        self.upset_erased = []
        self.seam_aborts = []
        self.upsets = []
        self.faults = []
        self.counters = {}
        self.counters_min = {}
        self.count_windows = False
        self.check_faults = False
        self.rebuilds = []
        self.window_aborts = []
        self.window_deadlines = None
        self.builder_lag = None

    def merge(self, tile_a, tile_b, start, length, send=None, split_send=None):
        """MERGE and SPLIT of two neighbours, ZZ between horizontal ones."""
        vertical = abs(tile_a - tile_b) == NUM_TILES // 2
        send = start - MERGE_LEAD if send is None else send
        split_send = max(send, start + length - MERGE_LEAD) if split_send is None else split_send
        merge = self.command(send, OP_MERGE, tile_a=tile_a, tile_b=tile_b,
                             basis=BASIS_VALUES["X" if vertical else "Z"], length=length,
                             round=start)
        self.command(split_send, OP_SPLIT, tile_a=tile_b, tile_b=tile_a,
                     basis=BASIS_VALUES["Z" if vertical else "X"], round=start + length)
        self.last_round = max(self.last_round, start + length)
        return merge

    def command(self, send_round, opcode, expect=ERR_NONE, after=None, **fields):
        """Add a command; with after, the sender holds it until that FENCE's token is seen."""
        command = Command(opcode, id=self.next_id & 0xFF, **fields)
        self.next_id += 1
        if opcode in SURGERY_OPCODES and self.variant == "B" and expect != ERR_BAD_OPCODE:
            expect = ERR_UNSUPPORTED
        self.commands.append((send_round, command))
        self.expected[command.id] = expect
        if after is not None:
            self.after[command.id] = after.id
        return command

    def csr(self, send_round, address, data):
        """Register write that the sender makes before the commands of its send round."""
        self.csrs.append((send_round, address, data))
        if address == CSR_DEADLINES:
            self.hard_deadline = (data >> HARD_DEADLINE_LSB) & HARD_DEADLINE_MASK

    def deadline_pulse(self, first, stop):
        """Hold HARD_DEADLINE at 1 round from send round first until send round stop."""
        self.csr(first, CSR_DEADLINES, 1 << HARD_DEADLINE_LSB)
        self.csr(stop, CSR_DEADLINES, 0)
        self.deadline_pulses.append((first, stop))
        self.expect_hold = True

    def exact_frame(self, send_round, tile, after=None):
        """FRAME whose reply the model predicts exactly: a never-allocated tile, or a tile
        whose last readout outcome the FENCE after has waited for."""
        command = self.command(send_round, OP_FRAME, after=after, tile_a=tile, round=send_round)
        self.exact_frames.append((command, after))
        return command

    def patch(self, tile, alloc_round, distance, basis, measure_round, p, alloc_send=None,
              measure_send=None, measure_basis=None):
        alloc_send = alloc_round - SEND_LEAD if alloc_send is None else alloc_send
        measure_send = measure_round - MEASURE_NOTICE if measure_send is None else measure_send
        seed = self.seed * 1000 + tile * 100 + len(self.noise)
        self.noise[(tile, alloc_round)] = (p, seed)
        self.command(alloc_send, OP_ALLOC, tile_a=tile, basis=BASIS_VALUES[basis],
                     distance=distance, round=alloc_round)
        measure_basis = basis if measure_basis is None else measure_basis
        self.command(measure_send, OP_MEASURE, tile_a=tile, basis=BASIS_VALUES[measure_basis],
                     round=measure_round)
        self.last_round = max(self.last_round, measure_round)

    def frames_and_fences(self, first, last, step, frame_tiles, fence_tiles):
        for count, send_round in enumerate(range(first, last, step)):
            self.command(send_round, OP_FRAME, tile_a=frame_tiles[count % len(frame_tiles)],
                         round=send_round)
            tile_a = fence_tiles[count % len(fence_tiles)]
            tile_b = tile_a if count % 2 == 0 else fence_tiles[(count + 3) % len(fence_tiles)]
            self.command(send_round, OP_FENCE, tile_a=tile_a, tile_b=tile_b,
                         round=0xF00000 | send_round)

    def ordered(self):
        return sorted(self.commands, key=lambda item: item[0])


# Scenarios

def static_scenario(name, variant, seed):
    scenario = Scenario(name, variant, seed)
    distances = (3, 5, 7, 9, 11, 13)
    for tile, distance in enumerate(distances):
        alloc_round = 10 + tile
        scenario.patch(tile, alloc_round, distance, "ZX"[tile % 2], 212 + 2 * tile, 0.003)

    # Reuse tile 0 after its readout
    scenario.patch(0, 232, 5, "X", 272, 0.003, alloc_send=202, measure_send=252)
    run_rounds = scenario.last_round + DRAIN_ROUNDS

    scenario.frames_and_fences(15, run_rounds - 10, 20, list(range(NUM_TILES)),
                               list(range(NUM_TILES - 1)))
    error_commands(scenario, 100)
    queue_full_commands(scenario, 150, 7)

    # Reject an ALLOC on a freed tile before its readout round
    measure_round = 212 + 2 * 3
    scenario.command(measure_round - 23, OP_ALLOC, ERR_PAST_ROUND, tile_a=3, distance=3,
                     round=measure_round - 5)
    return scenario, run_rounds


def error_commands(scenario, start):
    """One or more commands for every error code while tiles 0 to 5 are live and 6, 7 free."""
    s = start
    command = scenario.command

    # Bad opcodes
    command(s, 0, ERR_BAD_OPCODE, round=s)
    command(s, 7, ERR_BAD_OPCODE, tile_a=1, round=s)
    command(s, 15, ERR_BAD_OPCODE, reserved=0x3C, tile_a=9, basis=3, round=s)

    # Bad fields
    s += 2
    command(s, OP_ALLOC, ERR_BAD_FIELD, tile_a=9, distance=3, round=s + 20)
    command(s, OP_FRAME, ERR_BAD_FIELD, tile_a=1, reserved=0x5A, round=s)
    command(s, OP_ALLOC, ERR_BAD_FIELD, tile_a=6, distance=3, length=5, round=s + 20)
    command(s, OP_MEASURE, ERR_BAD_FIELD, tile_a=2, distance=7, round=s + 20)
    command(s, OP_FRAME, ERR_BAD_FIELD, tile_a=1, basis=1, round=s)
    command(s, OP_FENCE, ERR_BAD_FIELD, tile_a=2, tile_b=8, round=s)
    command(s, OP_ALLOC, ERR_BAD_FIELD, tile_a=6, basis=2, distance=3, round=s + 20)
    command(s, OP_MEASURE, ERR_BAD_FIELD, tile_a=3, tile_b=1, basis=1, round=s + 20)
    command(s, OP_ALLOC, ERR_BAD_FIELD, tile_a=6, distance=4, reserved=1, round=s + 20)
    command(s, OP_MERGE, ERR_BAD_FIELD, tile_a=1, tile_b=1, length=5, round=s + 20)
    command(s, OP_MERGE, ERR_BAD_FIELD, tile_a=5, tile_b=6, length=10, round=s + 20)
    command(s, OP_MERGE, ERR_BAD_FIELD, tile_a=6, tile_b=7, length=2, round=s + 20)

    # Bad distances
    s += 2
    for distance in (4, 15, 1, 0):
        command(s, OP_ALLOC, ERR_BAD_DISTANCE, tile_a=6, distance=distance, round=s + 20)
    command(s, OP_MERGE, ERR_BAD_DISTANCE, tile_a=0, tile_b=1, length=5, round=s + 20)

    # Seams that cannot exist
    s += 2
    command(s, OP_SPLIT, ERR_NOT_ADJACENT, tile_a=0, tile_b=2, basis=1, round=s + 20)
    command(s, OP_MERGE, ERR_NOT_ADJACENT, tile_a=5, tile_b=7, length=13, round=s + 20)
    command(s, OP_MERGE, ERR_BAD_BASIS, tile_a=6, tile_b=7, basis=1, length=5, round=s + 20)
    command(s, OP_SPLIT, ERR_BAD_BASIS, tile_a=2, tile_b=6, basis=1, round=s + 20)
    command(s, OP_MERGE, ERR_BAD_BASIS, tile_a=2, tile_b=6, length=7, round=s + 20)

    # Tile states
    s += 2
    command(s, OP_MEASURE, ERR_NOT_ALLOCATED, tile_a=6, round=s + 20)
    command(s, OP_MERGE, ERR_NOT_ALLOCATED, tile_a=6, tile_b=7, length=5, round=s + 20)
    command(s, OP_SPLIT, ERR_NOT_ALLOCATED, tile_a=7, tile_b=6, basis=1, round=s + 20)
    command(s, OP_MERGE, ERR_NOT_ALLOCATED, tile_a=5, tile_b=6, length=13, round=s + 20)
    command(s, OP_ALLOC, ERR_TILE_BUSY, tile_a=3, distance=3, round=s + 20)
    command(s, OP_ALLOC, ERR_TILE_BUSY, tile_a=4, distance=11, basis=0, round=s + 20)
    command(s, OP_SPLIT, ERR_NOT_MERGED, tile_a=0, tile_b=1, basis=1, round=s + 20)
    command(s, OP_SPLIT, ERR_NOT_MERGED, tile_a=5, tile_b=4, basis=1, round=s + 20)

    # Past and far rounds
    s += 2
    command(s, OP_ALLOC, ERR_PAST_ROUND, tile_a=6, distance=3, round=s)
    command(s, OP_MEASURE, ERR_PAST_ROUND, tile_a=2, round=s - 10)
    command(s, OP_ALLOC, ERR_PAST_ROUND, tile_a=6, distance=3, round=s + ROUND_HORIZON + 10)
    command(s, OP_MEASURE, ERR_PAST_ROUND, tile_a=1, basis=1, round=5)


def queue_full_commands(scenario, send_round, tile):
    """Fill the queue of a free tile with rounds far beyond the run."""
    command = scenario.command
    far = FAR_ROUND
    command(send_round, OP_ALLOC, tile_a=tile, distance=3, round=far)
    command(send_round, OP_MEASURE, tile_a=tile, round=far + 10)
    command(send_round, OP_ALLOC, tile_a=tile, distance=5, basis=1, round=far + 20)
    command(send_round, OP_MEASURE, tile_a=tile, basis=1, round=far + 30)
    command(send_round, OP_ALLOC, ERR_PAST_ROUND, tile_a=tile, distance=3, round=send_round)
    command(send_round, OP_ALLOC, ERR_QUEUE_FULL, tile_a=tile, distance=3, round=far + 40)
    command(send_round + 1, OP_ALLOC, ERR_QUEUE_FULL, tile_a=tile, distance=13, basis=1,
            round=far + 50)
    scenario.notes.append(f"tile {tile} holds four commands at rounds {far} to {far + 30}; "
                          f"their two MEASURE outcomes lie beyond the run and are not expected")


def eight_d13_scenario(name, seed):
    scenario = Scenario(name, "A", seed)
    for tile in range(NUM_TILES):
        scenario.patch(tile, 10 + tile, 13, "ZX"[tile % 2], 210 + tile, 0.001)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 4, 20, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


def short_scenario(name, variant, seed, tiles, rounds, p, fence_round, frame_round):
    scenario = Scenario(name, variant, seed)
    for tile, (distance, basis) in enumerate(tiles):
        alloc_round = 10 + tile
        scenario.patch(tile, alloc_round, distance, basis, alloc_round + rounds, p,
                       measure_send=alloc_round + rounds - 20)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.command(frame_round, OP_FRAME, tile_a=0, round=frame_round)
    scenario.command(fence_round, OP_FENCE, tile_a=0, tile_b=len(tiles) - 1, round=fence_round)
    return scenario, run_rounds


def mixed_short_scenario(name, seed):
    """Every distance, every error code, FRAME and FENCE, in about 70 rounds."""
    scenario = Scenario(name, "A", seed)
    for tile, distance in enumerate((3, 5, 7, 9, 11, 13)):
        alloc_round = 10 + tile
        scenario.patch(tile, alloc_round, distance, "ZX"[tile % 2], 64 + 2 * tile, 0.005,
                       measure_send=44)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(12, run_rounds - 6, 7, list(range(NUM_TILES)),
                               list(range(NUM_TILES - 1)))
    error_commands(scenario, 20)
    queue_full_commands(scenario, 34, 7)
    return scenario, run_rounds


def realloc_scenario(name, seed):
    """Tiles allocated again in the round after their readout while other tiles run on."""
    scenario = Scenario(name, "A", seed)
    chains = {
        0: ((10, 13, "Z", 40), (41, 3, "X", 43), (44, 5, "Z", 70)),
        1: ((11, 3, "X", 30), (31, 13, "Z", 58), (59, 3, "Z", 70)),
        2: ((12, 7, "Z", 45), (46, 9, "X", 71)),
        3: ((13, 5, "X", 40), (41, 5, "X", 47), (48, 3, "Z", 56), (57, 11, "X", 74)),
    }
    for tile, chain in chains.items():
        for alloc_round, distance, basis, measure_round in chain:
            scenario.patch(tile, alloc_round, distance, basis, measure_round, 0.004,
                           alloc_send=max(alloc_round - 8, 1),
                           measure_send=max(measure_round - 8, 1))
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 9, list(range(NUM_TILES)),
                               list(range(NUM_TILES - 1)))
    return scenario, run_rounds


def reset_part1(name, seed):
    scenario, run_rounds = short_scenario(name, "A", seed, ((3, "Z"), (5, "X")), 60, 0.003,
                                          fence_round=55, frame_round=35)
    scenario.command(run_rounds - 2, OP_FRAME, tile_a=1, round=run_rounds - 2)

    # Leave commands queued so that the reset must clear the projected state
    for tile in (0, 1):
        scenario.command(run_rounds - 2, OP_ALLOC, tile_a=tile, distance=7, round=FAR_ROUND)
    scenario.notes.append(f"tiles 0 and 1 hold an ALLOC at round {FAR_ROUND} when the run "
                          f"ends; after a reset part 2 allocates them again from round 10")
    return scenario, run_rounds


def slots_scenario(name, seed):
    """More commands that keep a result slot than the FIFO has slots, while the bench holds
    the result port closed.

    Every verdict after the two MEASUREs is independent of the round in which the block
    takes the command, since the commands behind the 32nd slot wait until the port opens.
    Two ALLOCs far beyond the run are accepted and give their slots back.
    """
    scenario = Scenario(name, "A", seed)
    scenario.patch(0, 10, 3, "Z", 30, 0.005, alloc_send=1, measure_send=2)
    scenario.patch(1, 11, 5, "X", 32, 0.005, alloc_send=1, measure_send=2)
    command = scenario.command
    s = 3
    burst = [
        lambda: command(s, OP_FRAME, tile_a=2, round=s),
        lambda: command(s, OP_FENCE, tile_a=0, tile_b=0, round=s),
        lambda: command(s, 0, ERR_BAD_OPCODE, tile_a=3, round=s),
        lambda: command(s, OP_FENCE, tile_a=3, tile_b=4, round=s),
        lambda: command(s, OP_FRAME, ERR_BAD_FIELD, tile_a=1, reserved=0x11, round=s),
        lambda: command(s, OP_MEASURE, ERR_NOT_ALLOCATED, tile_a=6, round=FAR_ROUND),
        lambda: command(s, OP_FRAME, tile_a=0, round=s),
        lambda: command(s, OP_FENCE, tile_a=1, tile_b=5, round=s),
        lambda: command(s, OP_ALLOC, ERR_BAD_DISTANCE, tile_a=5, distance=4, round=FAR_ROUND),
        lambda: command(s, OP_MERGE, ERR_NOT_ADJACENT, tile_a=2, tile_b=4, length=5,
                        round=FAR_ROUND),
        lambda: command(s, 9, ERR_BAD_OPCODE, round=s),
        lambda: command(s, OP_FENCE, ERR_BAD_FIELD, tile_a=2, tile_b=8, round=s),
    ]
    for count in range(44):
        if count == 9:
            command(s, OP_ALLOC, tile_a=7, distance=3, round=FAR_ROUND)
        if count == 38:
            command(s, OP_ALLOC, tile_a=5, distance=5, basis=1, round=FAR_ROUND + 10)
        burst[count % len(burst)]()
    scenario.notes.append(f"tiles 7 and 5 hold an ALLOC at round {FAR_ROUND} and later, "
                          f"accepted and beyond the run")
    return scenario, scenario.last_round + 18


def frame_exact_scenario(name, seed):
    """FRAME replies after the readout outcome, behind a FENCE token, and of tiles never
    allocated.

    A held FRAME holds every later command too. The ALLOC that reuses tile 0 follows the
    held FRAMEs and names a round 28 rounds after its send round, so a token that comes
    within the hard deadlines cannot change its verdict.
    """
    scenario = Scenario(name, "A", seed)
    patches = ((0, 3, "Z", "Z"), (1, 5, "X", "Z"), (2, 7, "Z", "X"), (3, 9, "X", "X"))
    for tile, distance, basis, measure_basis in patches:
        scenario.patch(tile, 10 + tile, distance, basis, 60 + 2 * tile, 0.012,
                       measure_send=30, measure_basis=measure_basis)
    scenario.exact_frame(2, 7)
    fence = scenario.command(3, OP_FENCE, tile_a=5, tile_b=5, round=3)
    scenario.exact_frame(3, 5, after=fence)
    scenario.exact_frame(45, 6)

    # Read each frame once the FENCE on its tile has waited for the readout
    for tile in (0, 1):
        measure_round = 60 + 2 * tile
        fence = scenario.command(measure_round + 1, OP_FENCE, tile_a=tile, tile_b=tile,
                                 round=measure_round + 1)
        scenario.exact_frame(measure_round + 1, tile, after=fence)
    fence = scenario.command(65, OP_FENCE, tile_a=3, tile_b=2, round=65)
    scenario.exact_frame(65, 2, after=fence)
    scenario.exact_frame(65, 3, after=fence)
    scenario.exact_frame(65, 7, after=fence)
    scenario.patch(0, 100, 5, "X", 130, 0.012, alloc_send=72, measure_send=73)
    fence = scenario.command(131, OP_FENCE, tile_a=0, tile_b=0, round=131)
    scenario.exact_frame(131, 0, after=fence)
    scenario.exact_frame(131, 6)
    return scenario, scenario.last_round + DRAIN_ROUNDS + 4


def aborts_scenario(name, seed):
    """Hard deadline of one round from round 1, so that every window of every tile is
    aborted: no commit, untrusted frames with bits 0, untrusted raw readout outcomes."""
    scenario = Scenario(name, "A", seed)
    scenario.csr(1, CSR_DEADLINES, 0x0101)
    scenario.expect_hold = True
    scenario.expect_aborts = True
    for tile, (distance, basis) in enumerate(((3, "Z"), (5, "X"), (3, "X"))):
        alloc_round = 12 + tile
        scenario.patch(tile, alloc_round, distance, basis, alloc_round + 30, 0.02,
                       measure_send=alloc_round + 12)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(16, run_rounds - 4, 6, [0, 1, 2, 3], [0, 1, 2])

    # Read the untrusted frames once the readouts are out
    fence = scenario.command(run_rounds - 4, OP_FENCE, tile_a=0, tile_b=1, round=run_rounds - 4)
    scenario.exact_frame(run_rounds - 4, 0, after=fence)
    scenario.exact_frame(run_rounds - 4, 1, after=fence)
    return scenario, run_rounds


SCENARIOS = {
    "static_mixed": lambda seed: static_scenario("static_mixed", "A", seed),
    "static_b": lambda seed: static_scenario("static_b", "B", seed),
    "eight_d13": lambda seed: eight_d13_scenario("eight_d13", seed),
    "short_d3": lambda seed: short_scenario("short_d3", "A", seed, ((3, "Z"), (5, "X")), 40,
                                            0.005, fence_round=45, frame_round=30),
    "mixed_short": lambda seed: mixed_short_scenario("mixed_short", seed),
    "realloc": lambda seed: realloc_scenario("realloc", seed),
    "reset_part1": lambda seed: reset_part1("reset_part1", seed),
    "reset_part2": lambda seed: short_scenario("reset_part2", "A", seed, ((5, "X"), (3, "Z")),
                                               40, 0.003, fence_round=44, frame_round=25),
    "slots": lambda seed: slots_scenario("slots", seed),
    "frame_exact": lambda seed: frame_exact_scenario("frame_exact", seed),
    "aborts": lambda seed: aborts_scenario("aborts", seed),
}
DEFAULT_SEEDS = {"static_mixed": 11, "static_b": 12, "eight_d13": 13, "short_d3": 14,
                 "reset_part1": 15, "reset_part2": 16, "mixed_short": 17, "realloc": 19, "slots": 18,
                 "frame_exact": 22, "aborts": 23}



# Merge scenarios

def pair_patches(scenario, tiles, alloc, distance, bases, measure, p):
    for tile, basis in zip(tiles, bases):
        scenario.patch(tile, alloc + tile % 4, distance, basis, measure + tile % 4, p,
                       measure_send=measure + tile % 4 - SEND_LEAD)


def merge_noiseless_scenario(name, seed):
    """Merges whose outcomes the prepared states fix: ZZ of two Z patches and XX of two X
    patches give 0, at d = 3 and 5, on every kind of edge."""
    scenario = Scenario(name, "A", seed)
    pair_patches(scenario, (0, 1, 4, 5), 10, 3, "ZZZZ", 70, 0.0)
    pair_patches(scenario, (2, 6, 3, 7), 10, 5, "XXXX", 70, 0.0)
    scenario.merge(0, 1, 25, 3)
    scenario.merge(5, 4, 25, 4)
    scenario.merge(2, 6, 25, 5)
    scenario.merge(7, 3, 40, 6)
    scenario.merge(1, 0, 40, 3)
    scenario.merge(6, 2, 50, 7)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 11, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    scenario.notes.append("every merge outcome is 0: both tiles hold the +1 eigenstate")
    return scenario, run_rounds


def merge_edges_scenario(name, seed, distance, mixed=False):
    """Tile 1 merged on its west, east and south edges and tile 5 on its west and east
    edges (its north edge is tile 1's south one), ZZ and XX, one after the other."""
    scenario = Scenario(name, "A", seed)
    d = distance
    gap = 2 * d + 6
    start = 20
    plan = ((0, 1), (1, 2), (1, 5), (4, 5), (5, 6))
    tiles = (0, 1, 2, 4, 5, 6)
    measure = start + gap * len(plan) + 12
    for tile in tiles:
        scenario.patch(tile, 10 + tile % 4, d, "ZX"[tile % 2], measure + tile % 4, 0.003,
                       measure_send=measure + tile % 4 - SEND_LEAD)
    for count, (a, b) in enumerate(plan):
        scenario.merge(b if count % 2 else a, a if count % 2 else b, start + gap * count,
                       d + count % 2)
    if mixed:
        other = 3 if d != 3 else 5
        scenario.patch(3, 12, other, "Z", measure, 0.003, measure_send=measure - SEND_LEAD)
        scenario.patch(7, 13, other, "X", measure + 1, 0.003,
                       measure_send=measure + 1 - SEND_LEAD)
        scenario.merge(3, 7, start + 5, other)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 13, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


def merge_pair_scenario(name, seed, distance=5, bases="ZZ", tiles=(0, 1), start=30, length=None,
                        measure_after=20, p=0.003, extra=None):
    scenario = Scenario(name, "A", seed)
    length = distance if length is None else length
    end = start + length
    for tile, basis in zip(tiles, bases):
        measure = end + measure_after + tile % 4
        scenario.patch(tile, 10 + tile % 4, distance, basis, measure, p,
                       measure_send=max(measure - SEND_LEAD, end - MERGE_LEAD + 1))
    scenario.merge(tiles[0], tiles[1], start, length)
    if extra is not None:
        extra(scenario, start, end)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    fence = scenario.command(run_rounds - 3, OP_FENCE, tile_a=tiles[0], tile_b=tiles[1],
                             round=run_rounds - 3)
    del fence
    scenario.frames_and_fences(start - 6, run_rounds - 6, 7, list(tiles), list(tiles))
    return scenario, run_rounds


def back_to_back_scenario(name, seed, distance, partners, period, first, p):
    """Tile 1 merged back to back with its neighbours in turn, each merge d rounds long."""
    scenario = Scenario(name, "A", seed)
    count = len(partners)
    measure = first + period * count + 10
    for tile in sorted({1, *partners}):
        scenario.patch(tile, 10 + tile % 4, distance, "ZX"[tile % 2], measure + tile % 4, p,
                       measure_send=measure + tile % 4 - SEND_LEAD)
    for index, partner in enumerate(partners):
        scenario.merge(1, partner, first + period * index, period - 1)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(first, run_rounds - 6, 9, [0, 1, 2, 5], [0, 1, 2, 5])
    return scenario, run_rounds


def r7_scenario(name, seed):
    """Four ZZ merges split at E and four XX merges start at E + 1."""
    scenario = Scenario(name, "A", seed)
    d = 5
    for tile in range(NUM_TILES):
        scenario.patch(tile, 10 + tile % 4, d, "ZX"[tile % 2], 80 + tile % 4, 0.003,
                       measure_send=80 + tile % 4 - SEND_LEAD)
    for tile in (0, 2, 4, 6):
        scenario.merge(tile, tile + 1, 30, d)
    for tile in range(4):
        scenario.merge(tile, tile + 4, 36, d)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 10, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


def seam_abort_scenario(name, seed):
    """A hard deadline of one round while both tile windows that commit E = 37 are built
    (last layer 44): they are aborted, and with them the seam window, whose deadline counts
    from the same last layer. The merge outcome is untrusted and the pending split completes
    with a byproduct of 0."""
    d = 7
    scenario, run_rounds = merge_pair_scenario(name, seed, distance=d, start=30, p=0.002)
    scenario.deadline_pulse(45, 47)
    return scenario, run_rounds


def tile_abort_scenario(name, seed):
    """Tile 0's window 35..44, which commits rounds 35 to 39 of a merge from S = 40, is
    aborted by a hard deadline of one round; tile 1 has no window ending near round 44.
    The measurement error on tile 0's facing stabilizer at S - 1 would have been a
    crossing of that window. Both tiles' frames turn untrusted."""
    scenario = Scenario(name, "A", seed)
    d = 5
    start = 40
    end = start + d
    for tile, alloc_round in ((0, 10), (1, 12)):
        scenario.patch(tile, alloc_round, d, "X", end + 24 + tile, 0.002,
                       measure_send=end + 24 + tile - SEND_LEAD)
    scenario.merge(0, 1, start, d)
    plant(scenario, 0, start - 1, "M", (1, d, 1))
    scenario.deadline_pulse(45, 47)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(start - 6, run_rounds - 6, 5, [0, 1], [0, 1])
    return scenario, run_rounds


def backlog_scenario(name, seed, rounds):
    """Eight tiles at d = 13, four overlapping merges at any time, for the whole run."""
    scenario = Scenario(name, "A", seed)
    d = 13
    measure = rounds - 4
    for tile in range(NUM_TILES):
        scenario.patch(tile, 10 + tile % 4, d, "ZX"[tile % 2], measure + tile % 4 - 8, 0.001,
                       measure_send=measure + tile % 4 - 8 - SEND_LEAD)
    period = 2 * d + 2
    start = 30
    cycle = 0
    while start + period + 2 < measure - 20:
        pairs = ((0, 1), (2, 3), (4, 5), (6, 7)) if cycle % 2 == 0 else \
            ((0, 4), (1, 5), (2, 6), (3, 7))
        for a, b in pairs:
            scenario.merge(a, b, start, period - 1)
        start += period
        cycle += 1
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 37, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


def plant(scenario, tile, round_number, kind, where):
    scenario.planted.append(Planted(tile, round_number, kind, where))


MERGE_SCENARIOS = {
    "merge_noiseless": lambda seed: merge_noiseless_scenario("merge_noiseless", seed),
    "merge_edges_d3": lambda seed: merge_edges_scenario("merge_edges_d3", seed, 3, True),
    "merge_edges_d5": lambda seed: merge_edges_scenario("merge_edges_d5", seed, 5, True),
    "merge_edges_d13": lambda seed: merge_edges_scenario("merge_edges_d13", seed, 13),
    # Round S - 2 is requested when the current round reaches S, so its replay is outstanding
    # as the merge starts
    "merge_replay": lambda seed: merge_pair_scenario(
        "merge_replay", seed, extra=lambda s, start, end: s.corrupted.extend(
            [(0, start - 2), (0, start - 1), (1, start)])),
    "merge_erased_first": lambda seed: merge_pair_scenario(
        "merge_erased_first", seed, extra=lambda s, start, end: s.dropped.append((0, start))),
    "split_at_d": lambda seed: merge_pair_scenario(
        "split_at_d", seed, p=0.0, extra=lambda s, start, end: plant(
            s, 0, end - 1, "X", (2, 4))),
    "merge_back_to_back": lambda seed: back_to_back_scenario(
        "merge_back_to_back", seed, 5, (0, 2, 5), 6, 30, 0.003),
    "chain_commit_seam": lambda seed: merge_pair_scenario(
        "chain_commit_seam", seed, distance=5, length=15, p=0.0,
        extra=lambda s, start, end: (plant(s, 0, start + 4, "X", (1, 4)),
                                     plant(s, 0, start + 5, "M", (0, 1, 1)))),
    "review_r2": lambda seed: merge_pair_scenario(
        "review_r2", seed, distance=13, p=0.001, extra=lambda s, start, end: plant(
            s, 0, end, "SE", (12,))),
    "review_r3": lambda seed: merge_pair_scenario(
        "review_r3", seed, p=0.0, extra=lambda s, start, end: plant(s, 0, start - 1, "X",
                                                                    (2, 4))),
    "review_r4": lambda seed: merge_pair_scenario(
        "review_r4", seed, p=0.0, extra=lambda s, start, end: plant(s, 1, end, "M",
                                                                    (1, 0, 1))),
    "review_r5": lambda seed: merge_pair_scenario("review_r5", seed, measure_after=2),
    "review_r7": lambda seed: r7_scenario("review_r7", seed),
    "review_r10": lambda seed: merge_pair_scenario("review_r10", seed, distance=13, start=40,
                                                   length=20, p=0.001),
    "review_r11": lambda seed: back_to_back_scenario("review_r11", seed, 13, (0, 5, 0, 2), 14,
                                                     40, 0.001),
    "merge_east_edge": lambda seed: back_to_back_scenario(
        "merge_east_edge", seed, 5, (0, 2), 8, 30, 0.003),
    "split_chain": lambda seed: back_to_back_scenario("split_chain", seed, 13, (2, 0, 2), 14,
                                                      40, 0.001),
    "seam_abort_pending": lambda seed: seam_abort_scenario("seam_abort_pending", seed),
    "backlog_short": lambda seed: backlog_scenario("backlog_short", seed, 300),
}
SLOW_SCENARIOS = {
    "backlog": lambda seed: backlog_scenario("backlog", seed, 2000),
}
SCENARIOS.update(MERGE_SCENARIOS)
DEFAULT_SEEDS.update({name: 40 + index for index, name in enumerate(
    sorted(MERGE_SCENARIOS) + sorted(SLOW_SCENARIOS))})

# Aborts inside a merge and an erased allocation round, seeded apart so that the seeds above
# stay as they were
ABORT_SCENARIOS = {
    "tile_abort_in_merge": lambda seed: tile_abort_scenario("tile_abort_in_merge", seed),
    "erased_alloc_merge": lambda seed: merge_pair_scenario(
        "erased_alloc_merge", seed, bases="XZ", p=0.002,
        extra=lambda s, start, end: s.dropped.append((0, 10))),
}
SCENARIOS.update(ABORT_SCENARIOS)
DEFAULT_SEEDS.update({"tile_abort_in_merge": 70, "erased_alloc_merge": 71})


def alloc_behind_wait_scenario(name, seed):
    """Tile 0 runs a whole second patch while the final window of its first patch still
    decodes, so the ALLOC of its third patch makes the raw-event port wait, and tile 5's ALLOC
    waits behind it while tile 5's first two windows are decoded.

    A hard deadline of one round at round 36 aborts tile 0's window 10..35 in the decoder,
    whose node-table sweep holds back the final window 23..40, and a noise rate of 1.3 % makes
    that window slow, so the port waits from about round 44 to 54. Tile 5's first window
    commits an X-graph cut parity of 1, which the FRAME replies show if the late ALLOC clears
    it. The patches of tile 0 after the first have d = 13, so that their windows, held until
    the first readout outcome, stay within the hard deadline."""
    scenario = Scenario(name, "A", seed)
    chain = ((10, 13, "Z", 40, 0.013), (41, 13, "X", 42, 0.004), (43, 13, "Z", 80, 0.004))
    for alloc_round, distance, basis, measure_round, p in chain:
        scenario.patch(0, alloc_round, distance, basis, measure_round, p,
                       alloc_send=alloc_round - 8, measure_send=measure_round - 8)
    scenario.patch(5, 44, 3, "X", 80, 0.02, alloc_send=36, measure_send=70)
    scenario.deadline_pulse(36, 37)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 3, [5, 0], [0, 5])
    return scenario, run_rounds


SCENARIOS["alloc_behind_wait"] = lambda seed: alloc_behind_wait_scenario("alloc_behind_wait", seed)
DEFAULT_SEEDS["alloc_behind_wait"] = 60


def park_end_scenario(name, seed):
    """Rounds 12 to 17 of tile 1, a d = 3 patch from A = 12, never sent, so that its first
    window 12..17 is built only when round 17 is erased at its replay deadline, and the
    allocation event only when round 18 is built after it. A hard deadline of one round at
    round 18 aborts that window, and its end comes before the allocation event, so the frame
    unit parks it until the allocation takes effect. Every later window of the tile commits,
    and tile 0 runs throughout."""
    scenario = Scenario(name, "A", seed)
    scenario.patch(0, 10, 7, "Z", 70, 0.003, measure_send=50)
    scenario.patch(1, 12, 3, "X", 71, 0.004, measure_send=51)
    drop_rounds(1, 12, 18)(scenario)
    scenario.check_faults = True
    scenario.deadline_pulse(18, 19)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 5, [0, 1], [0, 1])
    return scenario, run_rounds


SCENARIOS["park_end"] = lambda seed: park_end_scenario("park_end", seed)
DEFAULT_SEEDS["park_end"] = 61


def merge_no_split_scenario(name, seed, p=0.002):
    """Merges whose SPLIT is never sent. Tile 1 merged with tile 2 to E = 35, then with tile 0
    at 36 while tile 2 merges with tile 3, which closes the first merge; the same pair at E + 1
    rejected with and without a SPLIT before it; tiles 5 and 6 merged to E = 34 and read out
    after it with no SPLIT. No tile is merged on its south edge, where a split of the other
    type gives a wrong outcome (review M15)."""
    scenario = Scenario(name, "A", seed)
    d = 3
    measure = 62
    for tile in (0, 1, 2, 3):
        scenario.patch(tile, 10 + tile, d, "ZX"[tile % 2], measure + tile, p,
                       measure_send=measure + tile - SEND_LEAD)
    for tile in (5, 6):
        scenario.patch(tile, 10 + tile % 4, d, "ZX"[tile % 2], 35 + tile, p,
                       measure_send=35 + tile - SEND_LEAD)

    def merge(tile_a, tile_b, length, start, expect=ERR_NONE):
        return scenario.command(start - MERGE_LEAD, OP_MERGE, expect=expect, tile_a=tile_a,
                                tile_b=tile_b, basis=BASIS_VALUES["Z"], length=length,
                                round=start)

    def split(tile_a, tile_b, end, expect=ERR_NONE, send=None):
        send = end - MERGE_LEAD if send is None else send
        return scenario.command(send, OP_SPLIT, expect=expect, tile_a=tile_a, tile_b=tile_b,
                                basis=BASIS_VALUES["X"], round=end)

    merge(1, 2, 5, 30)
    merge(5, 6, 4, 30)
    merge(6, 5, 3, 35, ERR_TILE_BUSY)
    merge(2, 1, 3, 36, ERR_TILE_BUSY)
    merge(0, 1, 3, 36)
    merge(2, 3, 4, 36)
    split(1, 2, 35, ERR_NOT_MERGED, send=29)
    split(1, 0, 39)
    merge(1, 0, 3, 40, ERR_TILE_BUSY)
    scenario.last_round = max(scenario.last_round, 40)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 7, [0, 1, 2, 3, 5, 6], [0, 1, 2, 3, 5, 6])
    scenario.notes.append("merges 1-2, 5-6 and 2-3 end without a SPLIT")
    return scenario, run_rounds


SCENARIOS["merge_no_split"] = lambda seed: merge_no_split_scenario("merge_no_split", seed)
DEFAULT_SEEDS["merge_no_split"] = 130


def seam_late_owner_scenario(name, seed):
    """Four ZZ merges of 26 rounds at d = 13 end at E = 56, each with two seam windows that
    become ready together, and four XX merges of d rounds start at E + 1 on the north tiles'
    south edges. Every tile is read out in the round after the XX merges split, so the first
    tile window after E is the final one, 15 rounds without a buffer, and it commits while the
    eight seam windows still queue on the two seam decoders. XX merges then sample their tiles'
    frames before the ZZ byproducts and closure parities fold, and the merge unit adds the
    change to their outcomes. The ZZ merges of tiles 0 and 1 and of tiles 4 and 5 get no
    SPLIT: the XX MERGE of tiles 0 and 4 closes both, and waits for their folds as after a
    SPLIT. The MEASUREs follow the XX SPLITs, which they would otherwise close. The default seed
    is one at which late folds change XX outcomes on the owner's side and on the partner's, one
    of them from a ZZ merge without a SPLIT."""
    scenario = Scenario(name, "A", seed)
    d = 13
    first = 30
    second = first + 2 * d + 1
    measure = second + d + 1
    for tile in range(NUM_TILES):
        scenario.patch(tile, 10 + tile % 4, d, "ZX"[tile % 2], measure, 0.002,
                       measure_send=measure - MERGE_LEAD)
    for tile in (0, 4):
        scenario.command(first - MERGE_LEAD, OP_MERGE, tile_a=tile, tile_b=tile + 1,
                         basis=BASIS_VALUES["Z"], length=2 * d, round=first)
    for tile in (2, 6):
        scenario.merge(tile, tile + 1, first, 2 * d)
    for tile in range(4):
        scenario.merge(tile, tile + 4, second, d)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 10, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    scenario.notes.append("merges 0-1 and 4-5 end without a SPLIT")
    return scenario, run_rounds


SCENARIOS["seam_late_owner"] = lambda seed: seam_late_owner_scenario("seam_late_owner", seed)
DEFAULT_SEEDS["seam_late_owner"] = 140

# A Z error on the east column of tile 0, next to both a seam edge and a south boundary edge
# of its X graph, in a ZZ merge of two X patches at d = 3
SCENARIOS["seam_tie_d3"] = lambda seed: merge_pair_scenario(
    "seam_tie_d3", seed, distance=3, bases="XX", p=0.0,
    extra=lambda s, start, end: plant(s, 0, start + 1, "Z", (1, 2)))
DEFAULT_SEEDS["seam_tie_d3"] = 150


# Recovery scenarios

ROUND_CYCLES = 480
RAW_RING = 0
DETECTOR_RING = 1
RING_LSB = 10
SLOT_LSB = 4
SLOT_MASK = 0x3F
CNT_WINDOW_RESTART = 15
CNT_WINDOW_DONE = 10
CNT_WINDOW_LATE = 11
SOFT_DEADLINE_MASK = 0xFF


def bank_address(ring, round_number, word):
    """Bank address {ring, slot, word} of a word of a tile-round's row."""
    return ring << RING_LSB | (round_number & SLOT_MASK) << SLOT_LSB | word


def upset_raw_word(scenario, tile, round_number, bits):
    """Upset payload word 2 of a raw row right after the link receiver writes it: the builder
    reads the payload once, as soon as the slot is Valid, and nothing else reads it but the
    scrubber."""
    address = bank_address(RAW_RING, round_number, 2)
    scenario.upsets.append((f"bank:{tile}:{address}:{bits:x}:{round_number * ROUND_CYCLES}:write",
                            f"raw row of tile {tile} round {round_number}, word 2, after the "
                            f"link receiver writes it and before the builder reads it"))


def upset_detector_header(scenario, tile, round_number, bits):
    """Upset the detector row header of a round right after the builder writes it: every
    window that holds the round reads the header of each of its layers first."""
    address = bank_address(DETECTOR_RING, round_number, 0)
    scenario.upsets.append((f"bank:{tile}:{address}:{bits:x}:{round_number * ROUND_CYCLES}:write",
                            f"detector row header of tile {tile} round {round_number}, after "
                            f"the builder writes it and before the engine reads it"))


def recovery_static_scenario(name, variant, seed, p=0.003, erasure=0.0, extra=None):
    """Four static patches at d = 3 to 7 for about 75 rounds, FRAME and FENCE throughout, and
    the fault log checked at the end."""
    scenario = Scenario(name, variant, seed)
    for tile, (distance, basis) in enumerate(((3, "Z"), (5, "X"), (7, "Z"), (5, "X"))):
        scenario.patch(tile, 10 + tile, distance, basis, 70 + tile, p, measure_send=50)
        if erasure:
            key = (tile, 10 + tile)
            scenario.noise[key] = scenario.noise[key] + (erasure,)
    scenario.check_faults = True
    if extra is not None:
        extra(scenario)

    # A window that holds a round erased at its replay deadline of 6 rounds is late at d below 7
    if scenario.dropped or scenario.corrupted_all or scenario.upset_erased:
        scenario.expect_hold = True
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 7, list(range(NUM_TILES)), [0, 1, 2, 3])
    return scenario, run_rounds


def hard_abort_scenario(name, variant, seed):
    """One window of tile 1 ends at round 40 and is aborted by a hard deadline of one round
    from round 41 to 42; every window before and after it commits, and FRAME and FENCE run
    throughout."""
    scenario = Scenario(name, variant, seed)
    for tile, (distance, basis) in enumerate(((7, "Z"), (5, "X"))):
        scenario.patch(tile, 10 + tile, distance, basis, 70 + tile, 0.003, measure_send=50)
    scenario.check_faults = True
    scenario.deadline_pulse(41, 43)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 5, [0, 1, 2], [0, 1])
    return scenario, run_rounds


def recovery_merge_scenario(name, seed, extra=None, p=0.004, start=30, bases="ZZ"):
    """Tiles 0 and 1 at d = 5 merged from S = 30 (or start) to E = S + 5, with the fault log
    checked."""
    def more(scenario, start, end):
        scenario.check_faults = True
        if extra is not None:
            extra(scenario, start, end)
        if scenario.dropped:
            scenario.expect_hold = True
    return merge_pair_scenario(name, seed, bases=bases, p=p, start=start, extra=more)


def soft_late(scenario):
    """SOFT_DEADLINE of one round from round 20 to 40: windows turn late and hold rises, and
    it falls once the deadline is back at its default."""
    scenario.csr(20, CSR_DEADLINES, 1)
    scenario.csr(40, CSR_DEADLINES, 0)
    scenario.expect_hold = True
    scenario.counters_min[CNT_WINDOW_LATE] = 1


def raw_double(scenario):
    upset_raw_word(scenario, 1, 32, 0x6)
    scenario.upset_erased.append((1, 32))
    scenario.faults.append((2, 1, 32))


def detector_double(scenario):
    # A restart pays a table sweep of 4,096 cycles, so the window may turn late
    scenario.expect_hold = True
    upset_detector_header(scenario, 2, 32, 0x6)
    scenario.counters[CNT_WINDOW_RESTART] = 1
    scenario.faults.append((3, 2, "any"))


def node_double(scenario):
    scenario.expect_hold = True
    scenario.upsets.append((f"node:4:0:6:{30 * ROUND_CYCLES}:first",
                            "Z-graph node table of tile 2: the first word that the "
                            "engine writes from round 30 on, placed again after each write "
                            "until a read has seen it"))
    scenario.counters[CNT_WINDOW_RESTART] = 1
    scenario.faults.append((4, 2, "any"))


def recovery_eight_scenario(name, variant, seed, rounds):
    """Eight tiles at d = 13 for the whole run; variant A merges four pairs at a time."""
    if variant == "A":
        return backlog_scenario(name, seed, rounds)
    scenario = Scenario(name, variant, seed)
    measure = rounds - 4
    for tile in range(NUM_TILES):
        scenario.patch(tile, 10 + tile % 4, 13, "ZX"[tile % 2], measure + tile % 4 - 8, 0.001,
                       measure_send=measure + tile % 4 - 8 - SEND_LEAD)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 37, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


RECOVERY_SCENARIOS = {}
for _variant in "AB":
    _v = _variant.lower()
    RECOVERY_SCENARIOS.update({
        f"replay_erased_{_v}": lambda seed, v=_variant, n=f"replay_erased_{_v}":
            recovery_static_scenario(n, v, seed, extra=lambda s: (
                s.corrupted.append((0, 25)), s.corrupted_all.extend([(1, 30), (2, 41)]))),
        f"missing_erased_{_v}": lambda seed, v=_variant, n=f"missing_erased_{_v}":
            recovery_static_scenario(n, v, seed, extra=lambda s: s.dropped.extend(
                [(0, 30), (1, 31), (1, 32), (3, 45)])),
        f"herald_{_v}": lambda seed, v=_variant, n=f"herald_{_v}":
            recovery_static_scenario(n, v, seed, p=0.002, erasure=0.01),
        f"readout_erased_{_v}": lambda seed, v=_variant, n=f"readout_erased_{_v}":
            recovery_static_scenario(n, v, seed, extra=lambda s: s.dropped.append((1, 71))),
        f"soft_late_{_v}": lambda seed, v=_variant, n=f"soft_late_{_v}":
            recovery_static_scenario(n, v, seed, extra=soft_late),
        f"hard_abort_{_v}": lambda seed, v=_variant, n=f"hard_abort_{_v}":
            hard_abort_scenario(n, v, seed),
        f"upset_base_{_v}": lambda seed, v=_variant, n=f"upset_base_{_v}":
            recovery_static_scenario(n, v, seed),
        f"raw_double_{_v}": lambda seed, v=_variant, n=f"raw_double_{_v}":
            recovery_static_scenario(n, v, seed, extra=raw_double),
        f"detector_double_{_v}": lambda seed, v=_variant, n=f"detector_double_{_v}":
            recovery_static_scenario(n, v, seed, extra=detector_double),
        f"node_double_{_v}": lambda seed, v=_variant, n=f"node_double_{_v}":
            recovery_static_scenario(n, v, seed, extra=node_double),
        f"recovery_short_{_v}": lambda seed, v=_variant, n=f"recovery_short_{_v}":
            recovery_eight_scenario(n, v, seed, 200),
    })
def seam_traffic(scenario, start, end):
    """X errors on both tiles' qubits at the seam and a seam measurement error, so that tile
    windows write crossings into the seam store and the seam decoders have defects to match."""
    plant(scenario, 0, start + 2, "X", (1, 4))
    plant(scenario, 1, start + 3, "X", (2, 0))
    plant(scenario, 0, start + 1, "SM", (2,))


def seam_double(scenario, start, end):
    """A double-bit upset in the first seam store word that a crossing writes from round S
    on: the seam window that reads it is aborted."""
    seam_traffic(scenario, start, end)
    scenario.upsets.append((f"seam_store:0:0:6:{start * ROUND_CYCLES}:first",
                            "seam store: the first word that a crossing writes from round S "
                            "on, placed again after each write until a read has seen it"))
    scenario.seam_aborts.append((0, start, start))


RECOVERY_SCENARIOS.update({
    "upset_merge": lambda seed: recovery_merge_scenario("upset_merge", seed,
                                                        extra=seam_traffic),
    "split_erased": lambda seed: recovery_merge_scenario(
        "split_erased", seed, extra=lambda s, start, end: s.dropped.append((0, end))),
})
SCENARIOS.update(RECOVERY_SCENARIOS)
DEFAULT_SEEDS.update({name: 80 + index for index, name in enumerate(sorted(RECOVERY_SCENARIOS))})

# Seeded apart so that the seeds above stay as they were
RECOVERY_SCENARIOS["seam_double"] = lambda seed: recovery_merge_scenario("seam_double", seed,
                                                                         extra=seam_double)
SCENARIOS["seam_double"] = RECOVERY_SCENARIOS["seam_double"]
DEFAULT_SEEDS["seam_double"] = 110

# Restarts of windows that hold a merge: merge_edges_d5 at its own seed, so the model's results
# are those of that scenario, whose first merge joins tiles 0 and 1 from S = 20 to E = 25 (ZZ,
# owner tile 0)
RESTART_SEED = DEFAULT_SEEDS["merge_edges_d5"]
FAULT_RING_UNCORRECTABLE = 3
FAULT_ENGINE_UNCORRECTABLE = 4
UPSET_BITS_3_17 = 1 << 3 | 1 << 17


def restart_split_scenario(name, seed):
    """Double-bit upsets in detector row headers of merged rounds: tile 1 round 22 and the
    seam owner tile 0 round E. The model's window plan gives the first window that reads each:
    tile 1 layers 16 to 25 and tile 0 layers 20 to 30, both holding S and E, and the owner's
    also the rounds after the split. That window restarts, and the rebuild writes the header
    again, which ends the upset, so each tile restarts one window and logs one record with
    the window's first round. The owner's rebuilt rows carry the seam detectors and the seam
    readouts at E in word 15, which its seam window reads later."""
    scenario, run_rounds = merge_edges_scenario(name, seed, 5, True)
    scenario.check_faults = True
    scenario.expect_hold = True
    upset_detector_header(scenario, 1, 22, UPSET_BITS_3_17)
    upset_detector_header(scenario, 0, 25, UPSET_BITS_3_17)
    scenario.counters[CNT_WINDOW_RESTART] = 2
    scenario.faults += [(FAULT_RING_UNCORRECTABLE, 1, 16), (FAULT_RING_UNCORRECTABLE, 0, 20)]
    return scenario, run_rounds


def restart_peel_scenario(name, seed):
    """Double-bit upset in entry 1 of tile 1's Z-graph peeling queue, placed at its first
    write from round 25 on: the first child of a root, which the first search pass of tile 1
    from then on with a tree of two or more nodes writes and its pop reads in the same pass.
    Entry 0 is not used, since the root's fields stay in registers. An X error planted on a
    bulk qubit of tile 1 in round 22 gives such a tree to the window of layers 16 to 25 in
    the model's plan, which holds S and E. The peeling queue is touched only while a window
    peels, so the restart comes during peeling."""
    scenario, run_rounds = merge_edges_scenario(name, seed, 5, True)
    plant(scenario, 1, 22, "X", (2, 2))
    scenario.check_faults = True
    scenario.expect_hold = True
    scenario.upsets.append((f"peel:2:1:6:{25 * ROUND_CYCLES}:write",
                            "Z-graph peeling queue of tile 1: entry 1, after its first write "
                            "from round 25 on"))
    scenario.counters[CNT_WINDOW_RESTART] = 1
    scenario.faults.append((FAULT_ENGINE_UNCORRECTABLE, 1, 16))
    return scenario, run_rounds


RECOVERY_SCENARIOS["restart_split"] = lambda seed: restart_split_scenario("restart_split", seed)
RECOVERY_SCENARIOS["restart_peel"] = lambda seed: restart_peel_scenario("restart_peel", seed)
SCENARIOS["restart_split"] = RECOVERY_SCENARIOS["restart_split"]
SCENARIOS["restart_peel"] = RECOVERY_SCENARIOS["restart_peel"]
DEFAULT_SEEDS["restart_split"] = RESTART_SEED
DEFAULT_SEEDS["restart_peel"] = RESTART_SEED

RECOVERY_SLOW = {
    "recovery_a": lambda seed: recovery_eight_scenario("recovery_a", "A", seed, 2000),
    "recovery_b": lambda seed: recovery_eight_scenario("recovery_b", "B", seed, 2000),
}
SLOW_SCENARIOS.update(RECOVERY_SLOW)
DEFAULT_SEEDS.update({"recovery_a": 120, "recovery_b": 121})


# Erased allocation rounds

def drop_rounds(tile, first, stop, frames=12):
    """Drop the packets of a tile from round first to stop - 1, and send a FRAME of the tile
    in each of the rounds from first + 1 on, while its allocation takes effect."""
    def extra(scenario, *_):
        scenario.dropped.extend((tile, r) for r in range(first, stop))
        for send_round in range(first + 1, first + 1 + frames):
            scenario.command(send_round, OP_FRAME, tile_a=tile, round=send_round)
    return extra


def alloc_erased_merge(scenario, start, end):
    """Every round of tile 1, an X patch east of the seam, from A = 11 to S - 1 dropped: the
    allocation event goes out erased when the builder builds S, and the merge outcome takes
    the tile's Z offset as 0 plus its committed bottom flips."""
    drop_rounds(1, 11, start, frames=start - 11 + 12)(scenario)


ALLOC_ERASED_SCENARIOS = {
    "alloc_erased_a": lambda seed: recovery_static_scenario(
        "alloc_erased_a", "A", seed, extra=drop_rounds(1, 11, 13)),
    "alloc_erased_b": lambda seed: recovery_static_scenario(
        "alloc_erased_b", "B", seed, extra=drop_rounds(1, 11, 13)),
    "alloc_erased_long": lambda seed: recovery_static_scenario(
        "alloc_erased_long", "A", seed, extra=drop_rounds(2, 12, 16)),
    "alloc_erased_merge": lambda seed: recovery_merge_scenario(
        "alloc_erased_merge", seed, extra=alloc_erased_merge, start=20, bases="ZX"),
}
SCENARIOS.update(ALLOC_ERASED_SCENARIOS)
DEFAULT_SEEDS.update({name: 150 + index
                      for index, name in enumerate(sorted(ALLOC_ERASED_SCENARIOS))})


# Link receiver live range across a patch change

CNT_PKT_STRAY = 2
CNT_PKT_LATE = 4


def live_change_scenario(name, seed, lost):
    """Tiles 0 and 1 read out at M and allocated again at M + 1 with another distance and
    basis, while tile 2 runs throughout. lost(scenario, tile, M) damages packet M, so that
    the new patch's first packets arrive before the builder has built M; they must be
    accepted, so no packet counts as stray or late."""
    scenario = Scenario(name, "A", seed)
    chains = {
        0: ((10, 5, "Z", 40), (41, 3, "X", 70)),
        1: ((11, 3, "X", 30), (31, 5, "Z", 71)),
        2: ((12, 7, "Z", 72),),
    }
    for tile, chain in chains.items():
        for alloc_round, distance, basis, measure_round in chain:
            scenario.patch(tile, alloc_round, distance, basis, measure_round, 0.003,
                           alloc_send=alloc_round - 8, measure_send=measure_round - 8)
    lost(scenario, 0, 40)
    lost(scenario, 1, 30)
    scenario.check_faults = True
    scenario.expect_hold = True
    scenario.counters[CNT_PKT_STRAY] = 0
    scenario.counters[CNT_PKT_LATE] = 0
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 5, [0, 1, 2], [0, 1, 2])
    return scenario, run_rounds


def lose_corrupted(scenario, tile, round_number):
    """Tile 0's readout recovered by a replay, tile 1's erased with every replay corrupted."""
    if tile == 0:
        scenario.corrupted.append((tile, round_number))
    else:
        scenario.corrupted_all.append((tile, round_number))


LIVE_CHANGE_SCENARIOS = {
    "live_change_drop": lambda seed: live_change_scenario(
        "live_change_drop", seed, lambda s, tile, r: s.dropped.append((tile, r))),
    "live_change_corrupt": lambda seed: live_change_scenario(
        "live_change_corrupt", seed, lose_corrupted),
}
SCENARIOS.update(LIVE_CHANGE_SCENARIOS)
DEFAULT_SEEDS.update({"live_change_drop": 160, "live_change_corrupt": 161})


# One tile never delays another

def wait_others_scenario(name, seed):
    """The tile 0 chain of alloc_behind_wait with its first patch at a noise rate of 1.6 %, so
    that the final window 23..40 decodes for longer and the third ALLOC would make the
    raw-event port wait from about round 44 for several rounds, beside tiles that need the
    port in that time: tiles 2 and 3 merged from S = 45 to E = 48 and tiles 6 and 7 from
    S = 49 to E = 52 (d = 3), whose reaction times the bench checks against the requirement,
    tile 5 allocated at 44, tile 1 with a two-round patch from 44 and a new patch from 47,
    and tile 4 read out at 47 and allocated again at 48. These tiles start at 38 or later,
    after the deadline pulse that aborts tile 0's first window; each of their windows has
    the default hard deadline of 8 rounds, and the model expects none aborted."""
    scenario = Scenario(name, "A", seed)
    chain = ((10, 13, "Z", 40, 0.016), (41, 13, "X", 42, 0.004), (43, 13, "Z", 80, 0.004))
    for alloc_round, distance, basis, measure_round, p in chain:
        scenario.patch(0, alloc_round, distance, basis, measure_round, p,
                       alloc_send=alloc_round - 8, measure_send=measure_round - 8)
    scenario.patch(5, 44, 3, "X", 80, 0.01, alloc_send=36, measure_send=70)
    scenario.patch(1, 44, 3, "Z", 46, 0.003, alloc_send=36, measure_send=37)
    scenario.patch(1, 47, 3, "X", 80, 0.003, alloc_send=38, measure_send=70)
    for tile in (2, 3, 6, 7):
        scenario.patch(tile, 38, 3, "Z", 80, 0.003, measure_send=70)
    scenario.merge(2, 3, 45, 3)
    scenario.merge(6, 7, 49, 3)
    scenario.patch(4, 38, 3, "X", 47, 0.003, measure_send=39)
    scenario.patch(4, 48, 3, "Z", 80, 0.003, alloc_send=40, measure_send=70)
    scenario.deadline_pulse(36, 37)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 3, [5, 0, 2, 4, 7], [0, 5, 3, 6])
    return scenario, run_rounds


SCENARIOS["wait_others"] = lambda seed: wait_others_scenario("wait_others", seed)
DEFAULT_SEEDS["wait_others"] = DEFAULT_SEEDS["alloc_behind_wait"]


# Late flag of a patch not yet started

def late_unstarted_scenario(name, seed):
    """A two-round patch of tile 5 from A = 28 to M = 30 whose packet A is dropped, with
    SOFT_DEADLINE at one round from round 20 to 40: its one window, last layer 30, is late
    from round 31, while round A waits for its erasure at 34, and hold must be high from
    then on. Tile 0 runs beside it at d = 3."""
    scenario = Scenario(name, "A", seed)
    scenario.patch(0, 10, 3, "Z", 60, 0.003, measure_send=40)
    scenario.patch(5, 28, 3, "X", 30, 0.003, alloc_send=19, measure_send=21)
    scenario.dropped.append((5, 28))
    scenario.check_faults = True
    soft_late(scenario)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 7, [0, 5], [0, 5])
    return scenario, run_rounds


SCENARIOS["late_unstarted"] = lambda seed: late_unstarted_scenario("late_unstarted", seed)
DEFAULT_SEEDS["late_unstarted"] = 180


# Seam window deadlines

def seam_soft_scenario(name, seed):
    """The merges of seam_late_owner, whose eight ZZ seam windows still queue on the two seam
    decoders after the tile windows that commit their last rounds, with SOFT_DEADLINE at one
    round from round 60 to 74. The bench checks hold against every seam window too: late one
    round after the last layer of the later tile window that commits its last round, which
    is earlier than the newest tile window queued meanwhile, until its commit record."""
    scenario, run_rounds = seam_late_owner_scenario(name, seed)
    scenario.csr(60, CSR_DEADLINES, 1)
    scenario.csr(74, CSR_DEADLINES, 0)
    scenario.expect_hold = True
    scenario.counters_min[CNT_WINDOW_LATE] = 1
    scenario.check_faults = True
    return scenario, run_rounds


SCENARIOS["seam_soft"] = lambda seed: seam_soft_scenario("seam_soft", seed)
DEFAULT_SEEDS["seam_soft"] = DEFAULT_SEEDS["seam_late_owner"]


# Rebuild limits

def upset_now(scenario, tile, address, bits, cycle, why):
    scenario.upsets.append((f"bank:{tile}:{address}:{bits:x}:{cycle}:now", why))


def rebuild_limit(kind):
    """Tile 2 (d = 7) restarts its window 19..32 for a double-bit upset in the detector row
    header of round 32, and the rebuild meets a second double-bit upset placed at round 31.5,
    after the builder has read the raw row and before the window is decoded: the raw header
    of round 28 (erased from the rebuild on), or payload word 2 of round 18, the row before
    the window (round 18 is erased and logged, and round 19 becomes the reference with its
    detectors erased). The window is decoded again, not aborted."""
    def extra(scenario):
        scenario.expect_hold = True
        upset_detector_header(scenario, 2, 32, 0x6)
        cycle = 31 * ROUND_CYCLES + ROUND_CYCLES // 2
        if kind == REBUILD_HEADER:
            upset_now(scenario, 2, bank_address(RAW_RING, 28, 0), 0x6, cycle,
                      "raw header of tile 2 round 28, after the builder has built the round")
            scenario.rebuilds.append(Rebuild(2, 19, REBUILD_HEADER, 28))
        else:
            upset_now(scenario, 2, bank_address(RAW_RING, 18, 2), 0x6, cycle,
                      "raw payload word 2 of tile 2 round 18, after the builder has built "
                      "the round")
            scenario.rebuilds.append(Rebuild(2, 19, REBUILD_BEFORE, 18))
        scenario.counters[CNT_WINDOW_RESTART] = 1
    return extra


REBUILD_SCENARIOS = {
    "rebuild_header": lambda seed: recovery_static_scenario(
        "rebuild_header", "A", seed, extra=rebuild_limit(REBUILD_HEADER)),
    "rebuild_before": lambda seed: recovery_static_scenario(
        "rebuild_before", "A", seed, extra=rebuild_limit(REBUILD_BEFORE)),
}
SCENARIOS.update(REBUILD_SCENARIOS)
DEFAULT_SEEDS.update({"rebuild_header": 200, "rebuild_before": 201})


def rebuild_readout(scenario):
    """Tile 2 (d = 7, M = 72) restarts its final window 61..72 for a double-bit upset in the
    detector row header of round 70, which no earlier window holds, and the rebuild meets a
    second one in the raw header of round M, flipped after the link receiver writes it. The
    rebuild erases M and sends the readout event again with its erased flag, which replaces
    the first one before the outcome is formed: the outcome is 0 and untrusted, and
    FAULT_READOUT_ERASED is logged with the tile and M. The results are the same if the
    first build reads the lost header and erases M itself, so the replacement is shown only
    by the frame unit's cover point."""
    scenario.expect_hold = True
    upset_detector_header(scenario, 2, 70, 0x6)
    raw_header = f"bank:2:{bank_address(RAW_RING, 72, 0)}:6:{71 * ROUND_CYCLES}:write"
    scenario.upsets.append((raw_header, "raw header of tile 2 round 72 = M, after the "
                            "link receiver writes it"))
    scenario.rebuilds.append(Rebuild(2, 61, REBUILD_HEADER, 72))
    scenario.counters[CNT_WINDOW_RESTART] = 1


SCENARIOS["rebuild_readout"] = lambda seed: recovery_static_scenario(
    "rebuild_readout", "A", seed, extra=rebuild_readout)
DEFAULT_SEEDS["rebuild_readout"] = 202


def rebuild_pair(scenario):
    """The window 19..32 of tile 2 in rebuild_header, with the raw header and the detector
    header of round 28 both given double-bit upsets at round 31.5, after window 12..25 has
    decoded and before window 19..32 is decoded. The first decode reads the detector header
    and restarts. The rebuild reads the raw header lost and then the detector header, lost
    too, so round 28 takes the tag of round 27 with the erased flag. Both upsets must be read
    twice, by the first decode and by the rebuild, and the rebuild's write of the row ends
    them. Results as in rebuild_header, whose seed this scenario takes."""
    scenario.expect_hold = True
    cycle = 31 * ROUND_CYCLES + ROUND_CYCLES // 2
    upset_now(scenario, 2, bank_address(DETECTOR_RING, 28, 0), 0x6, cycle,
              "detector row header of tile 2 round 28, before window 19..32 is decoded")
    upset_now(scenario, 2, bank_address(RAW_RING, 28, 0), 0x6, cycle,
              "raw header of tile 2 round 28, after the builder has built the round")
    scenario.rebuilds.append(Rebuild(2, 19, REBUILD_PAIR, 28))
    scenario.counters[CNT_WINDOW_RESTART] = 1


def rebuild_pair_readout(scenario):
    """The final window 61..72 of tile 2 in rebuild_readout, restarted for a double-bit
    upset in the detector row header of round M = 72, placed after the builder writes it,
    with the raw header of M upset after the link receiver writes it. The rebuild reads the
    raw header lost and then the detector header, lost too, so M takes the tag of round 71:
    erased, READOUT set and the X graph, whose TOP flag round 71 carries, absent. The
    readout event is sent again erased, the outcome is 0 and untrusted, and
    FAULT_READOUT_ERASED is logged with the tile and M. Results as in rebuild_readout,
    whose seed this scenario takes."""
    scenario.expect_hold = True
    upset_detector_header(scenario, 2, 72, 0x6)
    raw_header = f"bank:2:{bank_address(RAW_RING, 72, 0)}:6:{71 * ROUND_CYCLES}:write"
    scenario.upsets.append((raw_header, "raw header of tile 2 round 72 = M, after the "
                            "link receiver writes it"))
    scenario.rebuilds.append(Rebuild(2, 61, REBUILD_PAIR, 72))
    scenario.counters[CNT_WINDOW_RESTART] = 1


SCENARIOS["rebuild_pair"] = lambda seed: recovery_static_scenario(
    "rebuild_pair", "A", seed, extra=rebuild_pair)
SCENARIOS["rebuild_pair_readout"] = lambda seed: recovery_static_scenario(
    "rebuild_pair_readout", "A", seed, extra=rebuild_pair_readout)
DEFAULT_SEEDS["rebuild_pair"] = DEFAULT_SEEDS["rebuild_header"]
DEFAULT_SEEDS["rebuild_pair_readout"] = DEFAULT_SEEDS["rebuild_readout"]


def seam_rebuild(scenario, start, end):
    """A double-bit upset in the detector row header of tile 1 round 30 = S, placed at round
    38.5: the tile windows 21..30 and 26..35 of the model's plan have read it by then, and the
    seam window 30..35, which reads the headers of both tiles' rows, waits for the tile
    windows 30..40 and 31..40 to commit. Its rows are rebuilt and it is decoded again, so
    every result and record is as without the upset."""
    upset_now(scenario, 1, bank_address(DETECTOR_RING, start, 0), UPSET_BITS_3_17,
              38 * ROUND_CYCLES + ROUND_CYCLES // 2,
              "detector row header of tile 1 round S, after its tile windows have read it")
    scenario.faults.append((FAULT_RING_UNCORRECTABLE, 1, start))


RECOVERY_SCENARIOS["seam_rebuild"] = lambda seed: recovery_merge_scenario(
    "seam_rebuild", seed, extra=seam_rebuild)
SCENARIOS["seam_rebuild"] = RECOVERY_SCENARIOS["seam_rebuild"]
DEFAULT_SEEDS["seam_rebuild"] = 210


def seam_pair(scenario, start, end):
    """The upset of seam_rebuild with the raw header of tile 1 round S upset at the same
    time: the seam window's rebuild of tile 1 reads that header lost and then the detector
    header, lost too. Round S - 1 has no merge and the raw header of S + 1 shows a merged
    round, so S is erased in tile 1's rows with phase FIRST and the seam fields of S + 1,
    and the seam window is decoded again with it. Tile 1 is the seam partner, so no seam
    event is sent again."""
    cycle = 38 * ROUND_CYCLES + ROUND_CYCLES // 2
    upset_now(scenario, 1, bank_address(DETECTOR_RING, start, 0), UPSET_BITS_3_17, cycle,
              "detector row header of tile 1 round S, after its tile windows have read it")
    upset_now(scenario, 1, bank_address(RAW_RING, start, 0), UPSET_BITS_3_17, cycle,
              "raw header of tile 1 round S, long after the builder has built it")
    scenario.rebuilds.append(Rebuild(1, start, REBUILD_PAIR, start, seam=True))
    scenario.counters[CNT_WINDOW_RESTART] = 1


def seam_pair_owner(scenario, start, end):
    """The upsets of seam_pair on tile 0, the seam owner, with a measurement error planted
    on seam stabilizer 2 in round S so that the seam product at S is 1. The rebuild erases
    S in tile 0's rows and sends the seam-start event again erased, so the frame unit takes
    a seam product of 0 into the merge outcome."""
    plant(scenario, 0, start, "SM", (2,))
    cycle = 38 * ROUND_CYCLES + ROUND_CYCLES // 2
    upset_now(scenario, 0, bank_address(DETECTOR_RING, start, 0), UPSET_BITS_3_17, cycle,
              "detector row header of tile 0 round S, after its tile windows have read it")
    upset_now(scenario, 0, bank_address(RAW_RING, start, 0), UPSET_BITS_3_17, cycle,
              "raw header of tile 0 round S, long after the builder has built it")
    scenario.rebuilds.append(Rebuild(0, start, REBUILD_PAIR, start, seam=True))
    scenario.counters[CNT_WINDOW_RESTART] = 1


RECOVERY_SCENARIOS["seam_pair_owner"] = lambda seed: recovery_merge_scenario(
    "seam_pair_owner", seed, extra=seam_pair_owner)
SCENARIOS["seam_pair_owner"] = RECOVERY_SCENARIOS["seam_pair_owner"]
DEFAULT_SEEDS["seam_pair_owner"] = DEFAULT_SEEDS["seam_rebuild"]
RECOVERY_SCENARIOS["seam_pair"] = lambda seed: recovery_merge_scenario(
    "seam_pair", seed, extra=seam_pair)
SCENARIOS["seam_pair"] = RECOVERY_SCENARIOS["seam_pair"]
DEFAULT_SEEDS["seam_pair"] = DEFAULT_SEEDS["seam_rebuild"]


def rebuild_alloc_pair(scenario, start, end):
    """Tile 1 (d = 5, X, A = 11), east of a ZZ merge from S = 30 whose outcome takes the
    tile's Z-graph offset, loses the raw and detector headers of A at round 19.5, before
    its first window 11..20 is decoded. The first decode reads the detector header of A,
    its first layer, and restarts. The rebuild reads both headers lost, writes A erased with
    only the Z graph absent, which the raw header of A + 1 names by its BOTTOM flag, and
    then moves the Z graph's reference to A + 1, absent there, with BOTTOM at A + 2. The
    allocation event is sent again with the products of A + 1. A measurement error planted
    on a Z stabilizer in round A makes the products of A and A + 1 differ, so an offset
    that kept the products of A would flip the merge outcome."""
    plant(scenario, 1, 11, "M", (GRAPH_Z, 1, 1))
    scenario.expect_hold = True
    cycle = 19 * ROUND_CYCLES + ROUND_CYCLES // 2
    upset_now(scenario, 1, bank_address(DETECTOR_RING, 11, 0), 0x6, cycle,
              "detector row header of tile 1 round A = 11, before window 11..20 is decoded")
    upset_now(scenario, 1, bank_address(RAW_RING, 11, 0), 0x6, cycle,
              "raw header of tile 1 round A = 11, long after the builder has built it")
    scenario.rebuilds.append(Rebuild(1, 11, REBUILD_PAIR, 11))
    scenario.counters[CNT_WINDOW_RESTART] = 1


SCENARIOS["rebuild_alloc_pair"] = lambda seed: recovery_merge_scenario(
    "rebuild_alloc_pair", seed, extra=rebuild_alloc_pair, bases="ZX")
DEFAULT_SEEDS["rebuild_alloc_pair"] = 211


def rebuild_alloc_erased(scenario):
    """Tile 2 (d = 7, Z, A = 12) loses the packets of rounds 12 to 24, so its first window
    12..25 holds one round that arrives, 25, whose products the allocation event carries.
    Payload word 2 of round 25 is upset right after the builder's first read of it, and the
    detector row header of round 25 right after the builder writes it, which the first
    decode reads and restarts on. The rebuild reads the payload word lost and erases 25, so
    every round of the window is erased and the allocation event is sent again erased:
    FAULT_ALLOC_ERASED with the tile and A, and the frame and the readout outcome
    untrusted.

    The first decode waits for the erasure of round 24 at 30. With the default hard
    deadline of 14 rounds, windows 12..25 and 19..32 were aborted even without the upsets,
    so HARD_DEADLINE is 32 rounds from round 5 on, and every window commits as the model
    expects."""
    scenario.csr(5, CSR_DEADLINES, 32 << HARD_DEADLINE_LSB)
    scenario.dropped.extend((2, r) for r in range(12, 25))
    address = bank_address(RAW_RING, 25, 2)
    scenario.upsets.append((f"bank:2:{address}:6:{29 * ROUND_CYCLES + ROUND_CYCLES // 2}:read",
                            "raw payload word 2 of tile 2 round 25, after the builder's first "
                            "read of it, which waits for the erasure of round 24 at 30"))
    upset_detector_header(scenario, 2, 25, 0x6)
    scenario.rebuilds.append(Rebuild(2, 12, REBUILD_PAYLOAD, 25))
    scenario.counters[CNT_WINDOW_RESTART] = 1


SCENARIOS["rebuild_alloc_erased"] = lambda seed: recovery_static_scenario(
    "rebuild_alloc_erased", "A", seed, extra=rebuild_alloc_erased)
DEFAULT_SEEDS["rebuild_alloc_erased"] = 212
# Replay queue and engine queue faults

CNT_REPLAY_REQUEST = 5
CNT_REPLAY_DROP = 6
REPLAY_QUEUE_DEPTH = 16


def replay_full(scenario):
    """Rounds 30 to 33 of tiles 0 to 2 dropped while the bench holds the replay port from
    the start to round 40 (+replay_block_until_round=40). Each round is requested at r + 2 and
    r + 4, so 24 requests meet a queue of 16 that nothing drains: 16 are queued and 8 dropped,
    and every round is erased at r + 6. Tile 3 keeps the round timer anchored."""
    rounds = range(30, 34)
    for tile in range(3):
        scenario.dropped.extend((tile, round_number) for round_number in rounds)
    requests = 2 * 3 * len(rounds)
    scenario.counters[CNT_REPLAY_REQUEST] = REPLAY_QUEUE_DEPTH
    scenario.counters[CNT_REPLAY_DROP] = requests - REPLAY_QUEUE_DEPTH


def queue_double(scenario):
    """A double-bit upset in the Z-graph work list of tile 2: the first word that the engine
    writes from round 30 on, placed again after each write until a read has seen it. The
    window stops, restarts and is decoded again, and the fault log names the tile."""
    scenario.expect_hold = True
    scenario.upsets.append((f"queue:4:0:6:{30 * ROUND_CYCLES}:first",
                            "Z-graph work list of tile 2: the first word that the engine "
                            "writes from round 30 on, placed again after each write until a "
                            "read has seen it"))
    scenario.counters[CNT_WINDOW_RESTART] = 1
    scenario.faults.append((FAULT_ENGINE_UNCORRECTABLE, 2, "any"))


QUEUE_SCENARIOS = {
    "replay_full_a": lambda seed: recovery_static_scenario(
        "replay_full_a", "A", seed, extra=replay_full),
    "queue_double_a": lambda seed: recovery_static_scenario(
        "queue_double_a", "A", seed, extra=queue_double),
}
SCENARIOS.update(QUEUE_SCENARIOS)
DEFAULT_SEEDS.update({"replay_full_a": 220, "queue_double_a": 221})


# Window restarts on every builder lane

RESTART_PAIRS = ((0, 1), (2, 3), (4, 5), (6, 7))


def restart_all_scenario(name, variant, seed):
    """Eight tiles at d = 3 and 5, each with a double-bit upset in one detector row header,
    placed after the builder writes it, so that every lane rebuilds the rows of one window.
    In variant A the pairs merge one after the other, and the upsets fall on a merged round
    and on the split round, the owner's in one pair and the partner's in the next; in
    variant B the upsets fall on static rounds 24 to 38."""
    scenario = Scenario(name, variant, seed)
    scenario.check_faults = True
    scenario.expect_hold = True
    for index, pair in enumerate(RESTART_PAIRS):
        distance = 3 if index % 2 == 0 else 5
        for tile in pair:
            scenario.patch(tile, 10 + tile % 4, distance, "ZX"[tile % 2], 58 + tile % 4, 0.003,
                           measure_send=58 + tile % 4 - SEND_LEAD)
        start = 24 + 3 * index
        if variant == "A":
            scenario.merge(pair[0], pair[1], start, distance)
            merged, split = start + 1, start + distance
            rounds = (merged, split) if index % 2 == 0 else (split, merged)
        else:
            rounds = (start, start + 2)
        for tile, round_number in zip(pair, rounds):
            upset_detector_header(scenario, tile, round_number, UPSET_BITS_3_17)
            scenario.faults.append((FAULT_RING_UNCORRECTABLE, tile, "any"))
    scenario.counters[CNT_WINDOW_RESTART] = NUM_TILES
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 5, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


RESTART_ALL_SCENARIOS = {
    "restart_all_a": lambda seed: restart_all_scenario("restart_all_a", "A", seed),
    "restart_all_b": lambda seed: restart_all_scenario("restart_all_b", "B", seed),
}
SCENARIOS.update(RESTART_ALL_SCENARIOS)
DEFAULT_SEEDS.update({"restart_all_a": 222, "restart_all_b": 223})


def static_eight_scenario(name, variant, seed):
    """Eight static patches at d = 3, 5 and 7 for about 60 rounds, one erased round on each of
    tiles 4 to 7, FRAME and FENCE throughout, and the fault log checked at the end."""
    scenario = Scenario(name, variant, seed)
    scenario.check_faults = True
    scenario.expect_hold = True
    for tile in range(NUM_TILES):
        distance = (3, 5, 7)[tile % 3]
        scenario.patch(tile, 10 + tile % 4, distance, "ZX"[tile % 2], 56 + tile % 4, 0.004,
                       measure_send=56 + tile % 4 - SEND_LEAD)
    scenario.dropped.extend((tile, 26 + 3 * (tile - 4)) for tile in range(4, NUM_TILES))
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(15, run_rounds - 6, 5, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


SCENARIOS["eight_static_b"] = lambda seed: static_eight_scenario("eight_static_b", "B", seed)
DEFAULT_SEEDS["eight_static_b"] = 224


def window_plan(scenario, run_rounds):
    """Window plan of every tile from the reference model, before any rebuild is added."""
    model = TopModel(scenario.variant, run_rounds, scenario.ordered(), scenario.noise,
                     seed=scenario.seed)
    return {tile: model.windows(tile) for tile in range(NUM_TILES)}


def rebuild_lanes_scenario(name, variant, seed):
    """The eight static patches of eight_static_b without erased rounds. The second window of
    every tile restarts for a double-bit upset in the detector row header of its last layer,
    and its rebuild meets a second double-bit upset placed half a round before that layer is
    built: the raw header of the window's second round on even tiles (erased from the rebuild
    on), and payload word 2 of the round before the window on odd tiles (erased and logged,
    and the window's first round becomes the reference)."""
    scenario = Scenario(name, variant, seed)
    scenario.check_faults = True
    scenario.expect_hold = True
    for tile in range(NUM_TILES):
        distance = (3, 5, 7)[tile % 3]
        scenario.patch(tile, 10 + tile % 4, distance, "ZX"[tile % 2], 56 + tile % 4, 0.004,
                       measure_send=56 + tile % 4 - SEND_LEAD)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    plan = window_plan(scenario, run_rounds)
    for tile in range(NUM_TILES):
        start, layers = plan[tile][1][0], plan[tile][1][1]
        last = start + layers - 1
        upset_detector_header(scenario, tile, last, UPSET_BITS_3_17)
        cycle = (last - 1) * ROUND_CYCLES + ROUND_CYCLES // 2
        if tile % 2 == 0:
            upset_now(scenario, tile, bank_address(RAW_RING, start + 1, 0), 0x6, cycle,
                      f"raw header of tile {tile} round {start + 1}, after the builder has "
                      f"built the round")
            scenario.rebuilds.append(Rebuild(tile, start, REBUILD_HEADER, start + 1))
        else:
            upset_now(scenario, tile, bank_address(RAW_RING, start - 1, 2), 0x6, cycle,
                      f"raw payload word 2 of tile {tile} round {start - 1}, after the "
                      f"builder has built the round")
            scenario.rebuilds.append(Rebuild(tile, start, REBUILD_BEFORE, start - 1))
    scenario.counters[CNT_WINDOW_RESTART] = NUM_TILES
    scenario.frames_and_fences(15, run_rounds - 6, 5, list(range(NUM_TILES)),
                               list(range(NUM_TILES)))
    return scenario, run_rounds


REBUILD_LANES_SCENARIOS = {
    "rebuild_lanes_a": lambda seed: rebuild_lanes_scenario("rebuild_lanes_a", "A", seed),
    "rebuild_lanes_b": lambda seed: rebuild_lanes_scenario("rebuild_lanes_b", "B", seed),
}
SCENARIOS.update(REBUILD_LANES_SCENARIOS)
DEFAULT_SEEDS.update({"rebuild_lanes_a": 225, "rebuild_lanes_b": 226})



# Fault records of the frame unit that meet at the fault register

def split_erased_pair_scenario(name, seed):
    """ZZ merges of tiles 0 and 1 and of tiles 2 and 3 (d = 5) split in the same round
    E = 35, whose packets of E on both owners are never sent, so both split rounds are erased
    at E + 6 = 41. Tile 5 is allocated at A = 33 and merged with tile 6 from S = 36, and its
    rounds 33 to 35 are dropped, so its allocation event goes out erased when round 36 is
    built after the erasure of 35 at 41. The three fault records reach the frame unit within
    a few cycles of each other. Tile 7 runs a static patch beside them."""
    scenario = Scenario(name, "A", seed)
    d = 5
    start = 30
    end = start + d
    for tile, basis in ((0, "Z"), (1, "Z"), (2, "X"), (3, "Z")):
        measure = end + 20 + tile
        scenario.patch(tile, 10 + tile, d, basis, measure, 0.003,
                       measure_send=measure - SEND_LEAD)
    scenario.merge(0, 1, start, d)
    scenario.merge(2, 3, start, d)
    scenario.dropped += [(0, end), (2, end)]
    late_start = end + 1
    scenario.patch(6, 12, d, "X", late_start + d + 20, 0.003,
                   measure_send=late_start + d + 20 - SEND_LEAD)
    scenario.patch(5, late_start - 3, d, "Z", late_start + d + 21, 0.003,
                   measure_send=late_start + d + 21 - SEND_LEAD)
    drop_rounds(5, late_start - 3, late_start, frames=8)(scenario)
    scenario.merge(5, 6, late_start, d)
    scenario.patch(7, 10, 3, "Z", 60, 0.003, measure_send=40)
    scenario.check_faults = True
    scenario.expect_hold = True
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 5, [0, 1, 2, 3, 5, 6, 7],
                               [0, 2, 5, 6, 7])
    return scenario, run_rounds


SCENARIOS["split_erased_pair"] = lambda seed: split_erased_pair_scenario("split_erased_pair",
                                                                         seed)
DEFAULT_SEEDS["split_erased_pair"] = 220



def later_split_lost_scenario(name, seed):
    """Tile 0's first patch (d = 5) is merged with tile 1 from S = 30 to E = 35 and read out
    at M = 37, and its next patch (d = 3) from A = 38 is merged with tile 4 from S = 40 to
    E = 43. Tile 1's rounds 36 to 40, the buffer of its window 31..40 that commits E, are
    dropped, so the seam window of the first merge, and with it the readout outcome at 37,
    waits until round 40 is erased at 46. Tile 0's raw row of round 43 takes a double-bit
    upset after the link receiver writes it, so the builder erases the new patch's split
    round as it builds it, at about round 43, while the first patch still waits: the lost
    mark must fall on the new patch and on tile 4, not on the first patch."""
    scenario = Scenario(name, "A", seed)
    first_end = 35
    measure = first_end + 2
    alloc = measure + 1
    start = alloc + 2
    end = start + 3
    scenario.patch(0, 10, 5, "Z", measure, 0.003, measure_send=first_end - MERGE_LEAD + 1)
    scenario.patch(1, 11, 5, "Z", 70, 0.003, measure_send=60)
    scenario.patch(4, 12, 3, "X", 71, 0.003, measure_send=61)

    # Leave the first merge without a SPLIT, which would fill tile 0's command queue; the
    # MEASURE closes it
    scenario.command(first_end - 5 - MERGE_LEAD, OP_MERGE, tile_a=0, tile_b=1,
                     basis=BASIS_VALUES["Z"], length=5, round=first_end - 5)
    scenario.patch(0, alloc, 3, "Z", 72, 0.003, alloc_send=first_end - MERGE_LEAD + 2,
                   measure_send=62)
    scenario.merge(0, 4, start, 3, send=start - 6)
    scenario.dropped.extend((1, r) for r in range(first_end + 1, first_end + 6))
    upset_raw_word(scenario, 0, end, 0x6)
    scenario.upset_erased.append((0, end))
    scenario.faults.append((FAULT_LOG_UNCORRECTABLE, 0, end))
    scenario.check_faults = True
    scenario.expect_hold = True
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(20, run_rounds - 6, 3, [0, 1, 4], [0, 1, 4])
    return scenario, run_rounds


SCENARIOS["later_split_lost"] = lambda seed: later_split_lost_scenario("later_split_lost", seed)
DEFAULT_SEEDS["later_split_lost"] = 221



def kept_range_tail_scenario(name, seed):
    """Tile 0 (d = 3) is merged with tile 1 from S = 30 to E = 33, read out at M = 37 and
    allocated again at 38, and its new patch is merged with tile 4 from S = 40. Its packet of
    M is dropped, so its final window 34..37, which holds E + 1, waits for the erasure of M at
    43 and is aborted at its hard deadline of 5 rounds at 42, long after the merge's outcome
    and fold. The frame unit finds the window in the merge's kept range and marks tile 1, while
    tile 0's new patch, tile 4 and their merge stay trusted. Every other window decodes well
    within the 5 rounds."""
    scenario = Scenario(name, "A", seed)
    d = 3
    start = 30
    end = start + d
    measure = end + 4
    hard_deadline = 5
    scenario.patch(0, 10, d, "Z", measure, 0.003, measure_send=end - MERGE_LEAD + 1)
    scenario.patch(1, 11, d, "Z", 70, 0.003, measure_send=60)
    scenario.patch(4, 12, d, "X", 71, 0.003, measure_send=61)
    scenario.patch(5, 13, 5, "X", 72, 0.003, measure_send=62)
    scenario.merge(0, 1, start, d)
    scenario.patch(0, measure + 1, d, "Z", 73, 0.003, alloc_send=end - MERGE_LEAD + 2,
                   measure_send=63)

    # Leave the new merge without a SPLIT, which would fill tile 0's command queue; the
    # MEASURE closes it
    scenario.command(measure + 3 - 6, OP_MERGE, tile_a=0, tile_b=4, basis=BASIS_VALUES["X"],
                     length=d, round=measure + 3)
    scenario.last_round = max(scenario.last_round, measure + 3 + d)
    scenario.dropped.append((0, measure))

    # Write the deadline without the model's hard deadline, which it cannot time; the scenario
    # names the one window that misses it
    scenario.csrs.append((1, CSR_DEADLINES, hard_deadline << HARD_DEADLINE_LSB))
    scenario.window_aborts.append((0, end + 1, measure + hard_deadline))
    scenario.check_faults = True
    scenario.expect_hold = True
    run_rounds = scenario.last_round + DRAIN_ROUNDS

    # Read no frame of tile 1, whose mark lands between its windows only as the block times it
    scenario.frames_and_fences(20, run_rounds - 6, 3, [0, 4, 5], [0, 1, 4, 5])
    return scenario, run_rounds


SCENARIOS["kept_range_tail"] = lambda seed: kept_range_tail_scenario("kept_range_tail", seed)
DEFAULT_SEEDS["kept_range_tail"] = 222



CSR_LINK_TIMING = 0x01C


def park_backlog_scenario(name, seed):
    """Tile 0 (d = 3) is merged with tile 1 from S = 20 to E = 23 and read out at M = 25, and
    tile 1 never sends round 26, the last layer of its window 20..26 that commits E. With
    REPLAY_DEADLINE at 48 rounds that round is erased only at 74, so the merge's seam window,
    and with it tile 0's readout outcome at 25, waits until then. Meanwhile tile 0 runs ten
    d = 3 patches from 27 to 79, each read out four rounds after its ALLOC, so 16 ALLOC and
    readout events park behind that outcome, while tiles 2, 3, 6 and 7 run d = 13 patches
    beside them. The default hard deadline follows REPLAY_DEADLINE + 2, so no window is
    aborted."""
    scenario = Scenario(name, "A", seed)
    d = 3
    start = 20
    end = start + d
    measure = end + 2
    replay_deadline = 48
    scenario.csr(1, CSR_LINK_TIMING, 2 | 2 << 4 | replay_deadline << 8 | 2 << 16)
    scenario.patch(0, 10, d, "Z", measure, 0.003, measure_send=end - MERGE_LEAD + 1)
    scenario.patch(1, 11, d, "Z", 100, 0.003, measure_send=90)
    scenario.merge(0, 1, start, d)
    scenario.dropped.append((1, end + 3))
    for count, alloc in enumerate(range(measure + 2, measure + 52, 6)):
        scenario.patch(0, alloc, d, "XZ"[count % 2], alloc + 4, 0.003, alloc_send=alloc - 6,
                       measure_send=alloc - 2)
    for tile in (2, 3, 6, 7):
        scenario.patch(tile, 12 + tile % 4, 13, "ZX"[tile % 2], 96 + tile % 4, 0.001,
                       measure_send=86)
    scenario.check_faults = True
    scenario.expect_hold = True
    run_rounds = scenario.last_round + DRAIN_ROUNDS

    # Read no frame of tile 0 while its patches wait behind the first one's outcome
    scenario.frames_and_fences(20, run_rounds - 6, 4, [1, 2, 3, 6, 7], [0, 1, 2, 3, 6, 7])
    return scenario, run_rounds


SCENARIOS["park_backlog"] = lambda seed: park_backlog_scenario("park_backlog", seed)
DEFAULT_SEEDS["park_backlog"] = 223


def park_ring_abort_scenario(name, seed):
    """The merge of park_backlog with REPLAY_DEADLINE at 60 rounds and HARD_DEADLINE at 255,
    and tile 1's round 24 dropped instead, which its windows 20..26 and 24..29 hold. The seam
    window of the merge waits for that round, erased only at 84, and is aborted at its ring
    limit F + 63 - AHEAD_ROUNDS = 81, which completes the pending split untrusted, so tile 0's
    readout outcome at 25 is formed untrusted then. Tile 1's window 20..26 holds raw slots
    from round 19 on and is aborted when round 83 needs slot 19. Meanwhile tile 0 runs nine
    d = 3 patches from 27 to 79, whose 18 ALLOC and readout events park behind that outcome,
    while tiles 2, 3, 6 and 7 run d = 13 patches beside them."""
    scenario = Scenario(name, "A", seed)
    d = 3
    start = 20
    end = start + d
    measure = end + 2
    replay_deadline = 60
    scenario.csr(1, CSR_LINK_TIMING, 2 | 2 << 4 | replay_deadline << 8 | 2 << 16)
    scenario.csr(1, CSR_DEADLINES, 255 << HARD_DEADLINE_LSB)
    scenario.patch(0, 10, d, "Z", measure, 0.003, measure_send=end - MERGE_LEAD + 1)
    scenario.patch(1, 11, d, "Z", 100, 0.003, measure_send=90)
    scenario.merge(0, 1, start, d)
    scenario.dropped.append((1, end + 1))
    for count, alloc in enumerate(range(measure + 2, measure + 52, 6)):
        scenario.patch(0, alloc, d, "XZ"[count % 2], alloc + 4, 0.003, alloc_send=alloc - 6,
                       measure_send=alloc - 2)
    for tile in (2, 3, 6, 7):
        scenario.patch(tile, 12 + tile % 4, 13, "ZX"[tile % 2], 96 + tile % 4, 0.001,
                       measure_send=86)
    ring_limit = start + 63 - 2
    scenario.seam_aborts.append((0, start, start))
    scenario.window_aborts.append((1, start, start - 1 + 64))
    scenario.notes.append(f"the seam window of the merge is aborted at its ring limit "
                          f"{ring_limit}")
    scenario.check_faults = True
    scenario.expect_hold = True
    run_rounds = scenario.last_round + DRAIN_ROUNDS

    # Read no frame of tile 0 while its patches wait behind the first one's outcome
    scenario.frames_and_fences(20, run_rounds - 6, 4, [1, 2, 3, 6, 7], [0, 1, 2, 3, 6, 7])
    return scenario, run_rounds


SCENARIOS["park_ring_abort"] = lambda seed: park_ring_abort_scenario("park_ring_abort", seed)
DEFAULT_SEEDS["park_ring_abort"] = 224


# Concurrent long merges at d = 3

CSR_ROUND_PERIOD = 0x010
LONG_MERGE_PAIRS = ((0, 1), (2, 6), (4, 5), (3, 7))


def long_merges_scenario(name, seed, pairs, p=0.0, handover=False):
    """Eight d = 3 patches from A = 6, X on tiles 0, 1, 4 and 5 and Z on the others, and a
    MERGE of 20 rounds from S = 9 for each pair, all sent in round 0 with ROUND_PERIOD at 520.
    The SPLITs at E = 29 go out in round 23 and every tile is measured at 31 from round 25.
    Each merge has six sliding seam windows, so the merges share the two seam decoders from
    round 12 to 35. The file also lists every seam window's carry rows and corrections, which
    the bench compares with the seam decoders' ports. With handover, the bench also requires
    a seam window with a nonzero carry row in that ran on the other seam decoder than the
    window before it.

    With noise, hold is allowed, because at p = 2 % a seam window can pass its soft deadline
    of 3 rounds. No window may be aborted, so the fault log must stay empty."""
    scenario = Scenario(name, "A", seed)
    scenario.next_id = 0
    d, alloc, start, length = 3, 6, 9, 20
    end = start + length
    measure = end + 2
    scenario.csr(0, CSR_ROUND_PERIOD, 520)
    bases = {tile: "X" if tile % 4 < 2 else "Z" for tile in range(NUM_TILES)}
    for tile in range(NUM_TILES):
        scenario.noise[(tile, alloc)] = (p, seed * 1000 + tile * 100)
        scenario.command(0, OP_ALLOC, tile_a=tile, basis=BASIS_VALUES[bases[tile]], distance=d,
                         round=alloc)
    for tile_a, tile_b in pairs:
        vertical = abs(tile_a - tile_b) == NUM_TILES // 2
        scenario.command(0, OP_MERGE, tile_a=tile_a, tile_b=tile_b,
                         basis=BASIS_VALUES["X" if vertical else "Z"], length=length,
                         round=start)
    for tile_a, tile_b in pairs:
        vertical = abs(tile_a - tile_b) == NUM_TILES // 2
        scenario.command(end - 6, OP_SPLIT, tile_a=tile_a, tile_b=tile_b,
                         basis=BASIS_VALUES["Z" if vertical else "X"], round=end)
    for tile in range(NUM_TILES):
        scenario.command(measure - 6, OP_MEASURE, tile_a=tile,
                         basis=BASIS_VALUES["Z" if bases[tile] == "X" else "X"], round=measure)
    scenario.last_round = measure
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(12, measure, 6, list(range(NUM_TILES)), list(range(NUM_TILES)))
    scenario.check_faults = True
    scenario.expect_hold = p > 0
    scenario.seam_detail = True
    scenario.seam_handover = handover
    return scenario, run_rounds


LONG_MERGE_SCENARIOS = {
    "long_merges_three": lambda seed: long_merges_scenario(
        "long_merges_three", seed, LONG_MERGE_PAIRS[:3]),
    "long_merges_four": lambda seed: long_merges_scenario(
        "long_merges_four", seed, LONG_MERGE_PAIRS),
    "long_merges_noise": lambda seed: long_merges_scenario(
        "long_merges_noise", seed, LONG_MERGE_PAIRS, p=0.02, handover=True),
}
SCENARIOS.update(LONG_MERGE_SCENARIOS)
DEFAULT_SEEDS.update({"long_merges_three": 290, "long_merges_four": 291,
                      "long_merges_noise": 307})
# Windows behind an undecided window

def window_deadlines(scenario, soft, hard, replay_deadline=6):
    """DEADLINES from round 0 on, whose late and abort rounds the model's deadline plan
    gives for every window; the bench checks hold against them for the whole run."""
    scenario.csrs.append((0, CSR_DEADLINES, soft | hard << HARD_DEADLINE_LSB))
    if replay_deadline != 6:
        scenario.csrs.append((0, CSR_LINK_TIMING, 2 | 2 << 4 | replay_deadline << 8 | 2 << 16))
    scenario.window_deadlines = (soft, hard, replay_deadline)
    scenario.expect_hold = True
    scenario.check_faults = True


def undecided_hold_scenario(name, seed):
    """Tiles 0 and 1 at d = 3 from A = 6 in variant B, both read out at M = 34 by MEASUREs
    sent at 28, with HARD_DEADLINE 6 and SOFT at its default of 3. Tile 0's rounds 17 and
    20 are dropped and erased at 23 and 26, so its window 12..17 is late from 20 and aborted
    at 23, 15..20 late from 23 and aborted at 26, and 18..23 late from 26 until it commits.
    Hold is high from 20 until then. Tile 1 keeps the round timer anchored."""
    scenario = Scenario(name, "B", seed)
    scenario.patch(0, 6, 3, "Z", 34, 0.003, alloc_send=0, measure_send=28)
    scenario.patch(1, 6, 3, "X", 34, 0.003, alloc_send=0, measure_send=28)
    scenario.dropped += [(0, 17), (0, 20)]
    window_deadlines(scenario, 0, 6)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(8, run_rounds - 4, 3, [0, 1, 0], [1])
    return scenario, run_rounds


def undecided_abort_scenario(name, seed):
    """Tile 0 at d = 3 from A = 6 to M = 30 in variant B, whose packets from round 8 on are
    all dropped, with SOFT 1 and HARD 2. Window 6..11 is aborted at 13, long before its
    rounds are erased from 14 to 17, and each later window at L + 2, so a FRAME of tile 0
    from 14 on reads through round 8 or later and untrusted. Tile 2 from A = 6 to M = 34
    keeps the round timer anchored, its windows committing in the round after their last
    layer."""
    scenario = Scenario(name, "B", seed)
    scenario.patch(0, 6, 3, "Z", 30, 0.003, alloc_send=0, measure_send=24)
    scenario.patch(2, 6, 3, "X", 34, 0.003, alloc_send=0, measure_send=28)
    scenario.dropped += [(0, r) for r in range(8, 31)]
    window_deadlines(scenario, 1, 2)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(14, run_rounds - 4, 3, [0, 2, 0], [2])
    return scenario, run_rounds


def undecided_seam_scenario(name, seed):
    """Tiles 0 and 1 at d = 3 from A = 6, merged ZZ from S = 20 to E = 29 in variant A, with
    SOFT 1, HARD 5 and REPLAY_DEADLINE 12. Tile 1's round 25 is dropped and erased at 37, so
    its windows 21..26, 24..29 and 27..32 are aborted at 31, 34 and 37, before the merge's
    seam windows can read that round. Seam window 20..25, whose deadlines count from L = 29,
    is aborted at 34, while seam window 23..28 (L = 32) has been late since 33 and is
    aborted at 37 with the final seam window 26..29. Hold must stay high from 30 until tile
    1's window 30..35, late from 36, commits at 37."""
    scenario = Scenario(name, "A", seed)
    scenario.patch(0, 6, 3, "Z", 44, 0.003, alloc_send=0, measure_send=34)
    scenario.patch(1, 6, 3, "Z", 45, 0.003, alloc_send=0, measure_send=35)
    scenario.merge(0, 1, 20, 9)
    scenario.dropped.append((1, 25))
    window_deadlines(scenario, 1, 5, replay_deadline=12)
    run_rounds = scenario.last_round + DRAIN_ROUNDS
    scenario.frames_and_fences(10, run_rounds - 4, 3, [0, 1], [0, 1])
    return scenario, run_rounds


SCENARIOS["undecided_hold"] = lambda seed: undecided_hold_scenario("undecided_hold", seed)
SCENARIOS["undecided_abort"] = lambda seed: undecided_abort_scenario("undecided_abort", seed)
SCENARIOS["undecided_seam"] = lambda seed: undecided_seam_scenario("undecided_seam", seed)
DEFAULT_SEEDS.update({"undecided_hold": 231, "undecided_abort": 232, "undecided_seam": 233})


# Window deadlines behind a readout, a span end and an unqueued tile window

CSR_CMD_LEAD = 0x018
REPLAY_DEADLINE_LSB = 8
AHEAD_ROUNDS_LSB = 16
FIELD_MASK = 0xFF
AHEAD_ROUNDS_MASK = 0xF
LINK_TIMING_RESET = 0x00020622


def deadline_registers(scenario, deadlines, link_timing=None, cmd_lead=None):
    """Register writes of round 0 in the order LINK_TIMING, DEADLINES, CMD_LEAD and
    ROUND_PERIOD 520, so that the stream of one round every 480 cycles anchors every round.
    The model's deadline plan then gives every window's late and abort rounds, and the bench
    checks hold in every cycle, the fault log and the window counters against it."""
    if link_timing is not None:
        scenario.csrs.append((0, CSR_LINK_TIMING, link_timing))
    scenario.csrs.append((0, CSR_DEADLINES, deadlines))
    if cmd_lead is not None:
        scenario.csrs.append((0, CSR_CMD_LEAD, cmd_lead))
    scenario.csrs.append((0, CSR_ROUND_PERIOD, 520))
    timing = LINK_TIMING_RESET if link_timing is None else link_timing
    replay_deadline = timing >> REPLAY_DEADLINE_LSB & FIELD_MASK
    ahead_rounds = timing >> AHEAD_ROUNDS_LSB & AHEAD_ROUNDS_MASK
    scenario.window_deadlines = (deadlines & SOFT_DEADLINE_MASK,
                                 deadlines >> HARD_DEADLINE_LSB & HARD_DEADLINE_MASK,
                                 replay_deadline, ahead_rounds)
    scenario.count_windows = True
    scenario.expect_hold = True
    scenario.check_faults = True


def timed(scenario, send_round, opcode, tile, round_number, basis, distance=0, p=0.003):
    """ALLOC or MEASURE of one tile sent in a given round; an ALLOC gets its noise."""
    if opcode == OP_ALLOC:
        seed = scenario.seed * 1000 + tile * 100 + len(scenario.noise)
        scenario.noise[(tile, round_number)] = (p, seed)
        scenario.command(send_round, opcode, tile_a=tile, basis=BASIS_VALUES[basis],
                         distance=distance, round=round_number)
        return
    scenario.command(send_round, opcode, tile_a=tile, basis=BASIS_VALUES[basis],
                     round=round_number)
    scenario.last_round = max(scenario.last_round, round_number)


def queued_measure_scenario(name, seed):
    """Variant B with SOFT 1 and HARD 2. Tile 0 runs a d = 3 patch from 6 to 12 and a second
    one from 13 to 15, whose MEASURE is queued at 9 while the first patch's readout round is
    still ahead. Its rounds 13, 14 and 15 are dropped and erased at 19, 20 and 21, so its one
    window 13..15 is final with L = 15: late from 16, when hold must be high, and aborted at
    17. Tile 1 (d = 3 in X from 6 to 30) keeps the round timer anchored."""
    scenario = Scenario(name, "B", seed)
    deadline_registers(scenario, 0x00000201)
    timed(scenario, 0, OP_ALLOC, 0, 6, "Z", 3)
    timed(scenario, 0, OP_ALLOC, 1, 6, "X", 3)
    timed(scenario, 0, OP_MEASURE, 0, 12, "Z")
    timed(scenario, 7, OP_ALLOC, 0, 13, "Z", 3)
    timed(scenario, 9, OP_MEASURE, 0, 15, "Z")
    timed(scenario, 23, OP_MEASURE, 1, 30, "X")
    scenario.dropped += [(0, 13), (0, 14), (0, 15)]
    return scenario, scenario.last_round + DRAIN_ROUNDS


def queued_measure_d5_scenario(name, seed):
    """Variant B at the reset deadlines. Tile 0 runs a d = 5 patch from 22 to 28 and a second
    one from 29 to 30, whose MEASURE is accepted at 24, and round 29 is dropped and erased at
    35. Window 29..30 is final with L = 30, so it is late from 35, the boundary of the
    erasure, until it commits in that round. Tile 1 (d = 5 in X from 6 to 44) keeps the round
    timer anchored."""
    scenario = Scenario(name, "B", seed)
    deadline_registers(scenario, 0x00000000)
    timed(scenario, 0, OP_ALLOC, 1, 6, "X", 5)
    timed(scenario, 12, OP_ALLOC, 0, 22, "Z", 5)
    timed(scenario, 14, OP_MEASURE, 0, 28, "Z")
    timed(scenario, 16, OP_ALLOC, 0, 29, "Z", 5)
    timed(scenario, 24, OP_MEASURE, 0, 30, "Z")
    timed(scenario, 30, OP_MEASURE, 1, 44, "X")
    scenario.dropped.append((0, 29))
    return scenario, scenario.last_round + DRAIN_ROUNDS


def span_end_late_scenario(name, seed):
    """Variant A with REPLAY_DEADLINE 12, HARD 10 and SOFT at its default of d. Tile 0 runs a
    d = 5 patch from 6 to 20 and a d = 3 patch from 21 to 46, merged ZZ with tile 1 (d = 3
    from 6 to 50) from 40 to 43, and the SPLIT is queued at 17. Tile 0's round 20 is dropped
    and erased at 32. Window 11..20, final in its patch, is late from 25 and aborted at 30,
    and window 21..26 of the next patch is late from 29 until it commits in 32, so hold must
    stay high from 25 to then."""
    scenario = Scenario(name, "A", seed)
    deadline_registers(scenario, 0x00000A00, link_timing=0x00020C22, cmd_lead=4)
    timed(scenario, 0, OP_ALLOC, 0, 6, "Z", 5)
    timed(scenario, 0, OP_ALLOC, 1, 6, "Z", 3)
    timed(scenario, 14, OP_MEASURE, 0, 20, "Z")
    timed(scenario, 15, OP_ALLOC, 0, 21, "Z", 3)
    scenario.command(16, OP_MERGE, tile_a=0, tile_b=1, basis=BASIS_VALUES["Z"], length=3,
                     round=40)
    scenario.command(17, OP_SPLIT, tile_a=0, tile_b=1, basis=BASIS_VALUES["X"], round=43)
    timed(scenario, 40, OP_MEASURE, 0, 46, "Z")
    timed(scenario, 44, OP_MEASURE, 1, 50, "Z")
    scenario.dropped.append((0, 20))
    return scenario, scenario.last_round + DRAIN_ROUNDS


def seam_unqueued_late_scenario(name, seed):
    """Variant A with REPLAY_DEADLINE 59, AHEAD_ROUNDS 4 and HARD 100, beyond the ring
    occupancy rule, so the seam window meets its ring limit. Tiles 2, 6 and 5 run d = 3
    patches in Z from 10, and tiles 6 and 2 are merged XX from 14 to 17. Tile 6 is read out
    in X at 19, tile 2 at 84 and tile 5 at 88. Tile 6's round 15 is dropped and erased at 74,
    so tile 6 queues its window 13..19 only then. The seam window 14..17 has L = 20, from
    tile 2's window 13..20, so it is late from 23, and it is aborted at its ring limit 73.
    WINDOW_LATE counts it with tile 6's windows 10..15 and 13..19."""
    scenario = Scenario(name, "A", seed)
    deadline_registers(scenario, 0x00006400, link_timing=0x00043B22, cmd_lead=4)
    for tile in (2, 6, 5):
        timed(scenario, 0, OP_ALLOC, tile, 10, "Z", 3)
    scenario.command(0, OP_MERGE, tile_a=6, tile_b=2, basis=BASIS_VALUES["X"], length=3,
                     round=14)
    scenario.command(0, OP_SPLIT, tile_a=6, tile_b=2, basis=BASIS_VALUES["Z"], round=17)
    timed(scenario, 0, OP_MEASURE, 6, 19, "X")
    timed(scenario, 84 - MEASURE_NOTICE, OP_MEASURE, 2, 84, "Z")
    timed(scenario, 88 - MEASURE_NOTICE, OP_MEASURE, 5, 88, "Z")
    scenario.dropped.append((6, 15))
    return scenario, scenario.last_round + DRAIN_ROUNDS


def seam_owner_wait_scenario(name, seed):
    """Variant A with REPLAY_DEADLINE 15, SOFT 1 and HARD 2. Tiles 0 and 1 run d = 3 patches
    in X from 6 and 7, merged ZZ from S = 12 to E = 24 and read out at 40. Tile 0's round 11
    is dropped and erased at 26, so the owner's builder reaches S only then, while its tile
    windows are aborted at their hard deadlines (6..11 at 13 up to 18..23 at 25). The seam
    window 12..17 takes L = 21 from tile 1's window 16..21, so it is late from 22 and aborted
    at 23, and the seam window 15..20 takes L = 24 from tile 1's window 19..24, so it is late
    from 25 and aborted at 26. Hold must be high in rounds 22 and 25 and low in 26 and 27."""
    scenario = Scenario(name, "A", seed)
    deadline_registers(scenario, 0x00000201, link_timing=0x00020F22, cmd_lead=4)
    timed(scenario, 0, OP_ALLOC, 0, 6, "X", 3)
    timed(scenario, 0, OP_ALLOC, 1, 7, "X", 3)
    scenario.command(0, OP_MERGE, tile_a=0, tile_b=1, basis=BASIS_VALUES["Z"], length=12,
                     round=12)

    # Send the MEASUREs behind the SPLIT, which a MEASURE after E would find closed
    split_send = 24 - MERGE_LEAD
    scenario.command(split_send, OP_SPLIT, tile_a=0, tile_b=1, basis=BASIS_VALUES["X"],
                     round=24)
    timed(scenario, split_send, OP_MEASURE, 0, 40, "X")
    timed(scenario, split_send, OP_MEASURE, 1, 40, "X")
    scenario.dropped.append((0, 11))
    return scenario, scenario.last_round + DRAIN_ROUNDS


WINDOW_DEADLINE_SCENARIOS = {
    "queued_measure_b": lambda seed: queued_measure_scenario("queued_measure_b", seed),
    "queued_measure_d5": lambda seed: queued_measure_d5_scenario("queued_measure_d5", seed),
    "span_end_late": lambda seed: span_end_late_scenario("span_end_late", seed),
    "seam_unqueued_late": lambda seed: seam_unqueued_late_scenario("seam_unqueued_late",
                                                                   seed),
    "seam_owner_wait": lambda seed: seam_owner_wait_scenario("seam_owner_wait", seed),
}
SCENARIOS.update(WINDOW_DEADLINE_SCENARIOS)
DEFAULT_SEEDS.update({"queued_measure_b": 310, "queued_measure_d5": 311, "span_end_late": 312,
                      "seam_unqueued_late": 313, "seam_owner_wait": 314})


# Patches whose first rounds are all lost

LOST_START_ALLOC = 6


def lost_start_scenario(name, seed, distance, lost):
    """Two noiseless patches in variant B from A = 6 at the default deadlines, tile 0 in Z read
    out at 40 and tile 1 in X at 44. Tile 0's packets of rounds 6 to 6 + lost - 1 are never
    sent, so each is erased at its replay deadline, and the allocation event goes out only
    when round 6 + lost is built after the erasure of the round before it. Those rounds only
    move the Z graph's reference, so the deadline plan has every window commit once its last
    layer is built, before its hard deadline, with no fault and both readout outcomes
    trusted. Tile 1 keeps the round timer anchored."""
    scenario = Scenario(name, "B", seed)
    alloc = LOST_START_ALLOC
    scenario.patch(0, alloc, distance, "Z", 40, 0.0, alloc_send=0)
    scenario.patch(1, alloc, distance, "X", 44, 0.0, alloc_send=0)
    scenario.dropped.extend((0, r) for r in range(alloc, alloc + lost))
    window_deadlines(scenario, 0, 0)
    scenario.notes.append(f"tile 0 loses rounds {alloc} to {alloc + lost - 1}; the allocation "
                          f"event goes out at round {alloc + lost - 1 + REPLAY_DEADLINE}")
    for send_round in range(alloc + 1, 40, 2):
        scenario.command(send_round, OP_FRAME, tile_a=send_round % 4 // 2, round=send_round)

    # Read both frames exactly once their readout outcomes are out
    fence = scenario.command(45, OP_FENCE, tile_a=0, tile_b=1, round=45)
    scenario.exact_frame(45, 0, after=fence)
    scenario.exact_frame(45, 1, after=fence)
    return scenario, scenario.last_round + DRAIN_ROUNDS


LOST_START_SCENARIOS = {
    "lost_start_d3": lambda seed: lost_start_scenario("lost_start_d3", seed, 3, 11),
    "lost_start_d5": lambda seed: lost_start_scenario("lost_start_d5", seed, 5, 17),
    "lost_start_d5_long": lambda seed: lost_start_scenario("lost_start_d5_long", seed, 5, 19),
}
SCENARIOS.update(LOST_START_SCENARIOS)
DEFAULT_SEEDS.update({"lost_start_d3": 300, "lost_start_d5": 301, "lost_start_d5_long": 302})


# Patches that start while their tile's previous readout outcome waits

def timed_patch(scenario, tile, alloc_round, p):
    """Noise of a patch whose ALLOC and MEASURE the scenario sends itself."""
    scenario.noise[(tile, alloc_round)] = (p, scenario.seed * 1000 + tile * 100 +
                                           len(scenario.noise))


def held_merge_start_scenario(name, seed):
    """Noiseless patches in variant A at the default deadlines: tiles 0 and 1 (d = 13, X)
    from A = 6, merged ZZ from S = 8 to E = 21, tile 0 read out in Z at 22 and allocated
    again at 23 (d = 3, Z), merged XX with tile 4 (d = 3, Z, from 6) from S = 24 to E = 29
    and read out in X at 44. Tile 1's packet of round 34 is dropped and erased at 40, so the
    first merge's seam window 8..21 (L = 34) and with it tile 0's readout outcome at 22 and
    its second ALLOC come only after 40. Tile 0's windows 23..28, which holds the second
    merge start, and 26..32 must commit without that ALLOC, so that the seam window 24..29
    (L = 32) commits before its hard deadline at 40. No fault, every outcome trusted.

    The SPLIT of tiles 0 and 4 goes out at 23, one round before the block's round 24 at
    which it may be taken: at 24 the block's round may already be 25, past the command lead.
    Its queue verdict holds only for a builder at most one round behind, which every packet
    of tile 0 arriving on time ensures."""
    scenario = Scenario(name, "A", seed)
    x, z = BASIS_VALUES["X"], BASIS_VALUES["Z"]

    # Send the first merge, then tile 0's readout, new patch and second merge
    scenario.command(0, OP_ALLOC, tile_a=0, basis=x, distance=13, round=6)
    scenario.command(0, OP_ALLOC, tile_a=1, basis=x, distance=13, round=6)
    scenario.command(0, OP_ALLOC, tile_a=4, basis=z, distance=3, round=6)
    scenario.command(0, OP_MERGE, tile_a=0, tile_b=1, basis=z, length=13, round=8)
    scenario.command(15, OP_SPLIT, tile_a=0, tile_b=1, basis=x, round=21)
    scenario.command(16, OP_MEASURE, tile_a=0, basis=z, round=22)
    scenario.command(17, OP_ALLOC, tile_a=0, basis=z, distance=3, round=23)
    scenario.command(18, OP_MERGE, tile_a=0, tile_b=4, basis=x, length=5, round=24)
    scenario.command(23, OP_SPLIT, tile_a=0, tile_b=4, basis=z, round=29)
    scenario.command(38, OP_MEASURE, tile_a=0, basis=x, round=44)
    scenario.command(38, OP_MEASURE, tile_a=4, basis=z, round=48)
    scenario.command(38, OP_MEASURE, tile_a=1, basis=x, round=60)

    # Lose the round that the first merge's seam window waits for
    for tile, alloc_round in ((0, 6), (1, 6), (4, 6), (0, 23)):
        timed_patch(scenario, tile, alloc_round, 0.0)
    scenario.last_round = 60
    scenario.dropped.append((1, 34))
    scenario.builder_lag = (0, 1)
    window_deadlines(scenario, 0, 0)
    return scenario, scenario.last_round + DRAIN_ROUNDS


def held_final_window_scenario(name, seed):
    """Noiseless patches in variant A at the default deadlines: tiles 0 and 1 (d = 7, X) from
    A = 6, merged ZZ from S = 10 to E = 17, tile 0 read out in Z at 18, allocated again at 19
    (d = 3, Z) and read out in Z at 20, tile 1 read out at 40. Tile 1's packet of round 24 is
    dropped and erased at 30, so the merge's seam window (L = 24), tile 0's first readout
    outcome and its second ALLOC come only then. The second patch's one window 19..20 ends
    the patch and must commit before its hard deadline at 28 without that ALLOC."""
    scenario = Scenario(name, "A", seed)
    x, z = BASIS_VALUES["X"], BASIS_VALUES["Z"]

    # Send the merge, then tile 0's readout and its two-round patch
    scenario.command(0, OP_ALLOC, tile_a=0, basis=x, distance=7, round=6)
    scenario.command(0, OP_ALLOC, tile_a=1, basis=x, distance=7, round=6)
    scenario.command(3, OP_MERGE, tile_a=0, tile_b=1, basis=z, length=7, round=10)
    scenario.command(10, OP_SPLIT, tile_a=0, tile_b=1, basis=x, round=17)
    scenario.command(11, OP_MEASURE, tile_a=0, basis=z, round=18)
    scenario.command(12, OP_ALLOC, tile_a=0, basis=z, distance=3, round=19)
    scenario.command(14, OP_MEASURE, tile_a=0, basis=z, round=20)
    scenario.command(30, OP_MEASURE, tile_a=1, basis=x, round=40)

    # Lose the round that the merge's seam window waits for
    for tile, alloc_round in ((0, 6), (1, 6), (0, 19)):
        timed_patch(scenario, tile, alloc_round, 0.0)
    scenario.last_round = 40
    scenario.dropped.append((1, 24))
    window_deadlines(scenario, 0, 0)
    return scenario, scenario.last_round + DRAIN_ROUNDS


SCENARIOS["held_merge_start"] = lambda seed: held_merge_start_scenario("held_merge_start", seed)
SCENARIOS["held_final_window"] = lambda seed: held_final_window_scenario("held_final_window",
                                                                         seed)
DEFAULT_SEEDS.update({"held_merge_start": 310, "held_final_window": 311})


# Checks and output

def check_verdicts(scenario, model):
    problems = []
    for sent in model.sent:
        expect = scenario.expected[sent.command.id]
        if sent.verdict != expect:
            problems.append(f"{sent.command.text()} sent at {sent.send_round}: model gives "
                            f"{ERROR_NAMES[sent.verdict]}, scenario expects {ERROR_NAMES[expect]}")
    if len(model.sent) > MAX_COMMANDS and scenario.name not in SLOW_SCENARIOS:
        problems.append(f"{len(model.sent)} commands, more than {MAX_COMMANDS} distinct ids")
    words = model.result_words()
    if len(set(words)) != len(words):
        problems.append("two expected result words are equal")
    return problems


def pulse_problems(scenario, model):
    """Windows whose deadline round lies within a round of a deadline pulse's ends, where
    the block's timing decides whether they are aborted."""
    problems = []
    if not scenario.deadline_pulses:
        return problems
    layers = [(f"tile {tile} window at {start}", start + layers - 1)
              for tile in range(NUM_TILES) for start, layers, _, _ in model.windows(tile)]
    layers += [(f"seam window of {key[0]} at {start}", layer)
               for (key, start), layer in model.surgery.seam_deadline_layer.items()]
    for first, stop in scenario.deadline_pulses:
        for name, layer in layers:
            if layer + 1 in (first - 2, first - 1, stop, stop + 1):
                problems.append(f"{name}: last layer {layer} too close to the deadline pulse "
                                f"{first}..{stop}")
    return problems


# Rounds between a FENCE that waits for a readout and the next ALLOC of its tile
REUSE_MARGIN = 25


def exact_frame_words(scenario, model):
    """Exact FRAME reply of every FRAME that the scenario marks, and the problems found."""
    words = []
    problems = []
    position = {sent.command.id: index for index, sent in enumerate(model.sent)}
    for command, after in scenario.exact_frames:
        tile = command.tile_a
        patches = [r for r in model.patch_results if r.patch.tile == tile]
        state = FrameState(0, 0, 0, 0, 0)
        if after is not None:
            fence_at = position[after.id]
            fence_round = model.sent[fence_at].send_round
            measured = [r for r in patches
                        if position[measure_id(model, r.patch)] < fence_at]
            if measured:
                state = max(measured, key=lambda r: r.patch.measure_round).frames[-1]
            later = [r for r in patches if r not in measured]
            if any(r.patch.alloc_round < fence_round + REUSE_MARGIN for r in later):
                problems.append(f"FRAME id {command.id}: tile {tile} is allocated again too "
                                f"soon after its FENCE")
            if patches and tile not in after.tiles():
                problems.append(f"FRAME id {command.id}: its FENCE does not name tile {tile}")
        elif patches:
            problems.append(f"FRAME id {command.id}: tile {tile} has a patch and no FENCE")
        info = state.x << 19 | state.z << 18 | state.untrusted << 17 | state.live << 16
        words.append(result_word(RES_FRAME, command.id, tile, 0, info, state.through))
    return words, problems


def measure_id(model, patch):
    for sent in model.sent:
        command = sent.command
        if (command.opcode == OP_MEASURE and sent.verdict == ERR_NONE
                and command.tile_a == patch.tile and command.round == patch.measure_round):
            return command.id
    raise ValueError(f"no MEASURE for the patch of tile {patch.tile} at {patch.alloc_round}")


def bits_value(bits):
    return sum(int(bit) << k for k, bit in enumerate(bits))


def seam_detail_lines(scenario, model):
    """Carry rows in and out and the committed corrections of every seam window that commits,
    by owner and first round; a carry row is a number whose bit k is seam or chain node k."""
    lines = []
    for merge in model.merges:
        for record in model.surgery.merge_results[merge.key].seam_records:
            if record.aborted:
                continue
            carry = [bits_value(record.carry_in[GRAPH_Z]), bits_value(record.carry_in[GRAPH_X]),
                     bits_value(record.carry_out[GRAPH_Z]),
                     bits_value(record.carry_out[GRAPH_X])]
            lines.append(f"seam_carry {record.tile} {record.first_round} "
                         f"{' '.join(str(value) for value in carry)}")
            for graph, node, edge in record.corrections:
                lines.append(f"seam_correction {record.tile} {record.first_round} {graph} "
                             f"{node} {edge}")
    if getattr(scenario, "seam_handover", False):
        lines.append("seam_handover")
    return lines


def write_scenario(path, scenario, model, run_rounds, frame_words):
    lines = [f"# Top-level scenario {scenario.name}, seed {scenario.seed}, written by "
             f"gen_top_vectors.py from the reference model",
             f"variant {scenario.variant}",
             f"rounds {run_rounds}"]
    lines += [f"# {note}" for note in scenario.notes]
    if scenario.expect_hold:
        lines.append("expect_hold 1")
    if scenario.expect_aborts:
        lines.append(f"expect_aborts {model.aborted_windows()}")
    for first, stop in scenario.deadline_pulses:
        lines.append(f"# HARD_DEADLINE is 1 round from round {first} to {stop - 1}")
    if model.surgery is not None:
        for (tile, alloc), records in sorted(model.surgery.commits.items()):
            for record in records:
                if record.aborted:
                    lines.append(f"# tile {tile} window at {record.first_round} is aborted")
    for send_round, address, data in scenario.csrs:
        lines.append(f"csr {send_round} {address:03x} {data:08x}")
    for tile, round_number in scenario.corrupted:
        lines.append(f"corrupt {tile} {round_number}")
    for tile, round_number in scenario.dropped:
        lines.append(f"drop {tile} {round_number}")
    for tile, round_number in scenario.corrupted_all:
        lines.append(f"corrupt_all {tile} {round_number}")
    for tile, round_number in scenario.upset_erased:
        lines.append(f"erase {tile} {round_number}")
    for rebuild in scenario.rebuilds:
        lines.append(f"# rebuild of tile {rebuild.tile} window {rebuild.window} erases round "
                     f"{rebuild.round}")
        lines.append(f"erase {rebuild.tile} {rebuild.round}")
    for text, why in scenario.upsets:
        lines.append(f"# {why}")
        lines.append(f"upset {text}")
    if scenario.check_faults:
        lines.append("check_faults")
        for kind, tile, round_number in sorted(model.faults()) + scenario.faults:
            lines.append(f"fault {kind} {tile} {round_number}")
    if scenario.check_faults:
        lines.append(f"counter 12 {model.aborted_windows() + model.aborted_seam_windows()}")
    if scenario.count_windows:
        committed = sum(len(model.commits(tile)) for tile in range(NUM_TILES))
        lines.append(f"counter {CNT_WINDOW_DONE} {committed + len(model.seam_records())}")
        lines.append(f"counter {CNT_WINDOW_LATE} {model.deadline_plan.late_windows()}")
    for index, value in sorted(scenario.counters.items()):
        lines.append(f"counter {index} {value}")
    for index, value in sorted(scenario.counters_min.items()):
        lines.append(f"counter_min {index} {value}")
    if model.surgery is not None:
        for merge in model.merges:
            result = model.surgery.merge_results[merge.key]
            lines.append(f"# merge {merge.owner}-{merge.partner} S {merge.start} E {merge.end}: "
                         f"raw {result.raw_product} cut {result.outcome_cut} facing "
                         f"{result.facing} frame terms {result.frame_terms} outcome "
                         f"{result.value} untrusted {result.untrusted} byproduct "
                         f"{result.byproduct} truth {result.truth}"
                         f"{' seam aborted' if result.seam_aborted else ''}")
            lines.append(f"merge {merge.command_id} {merge.owner} {merge.partner} "
                         f"{int(merge.vertical)} {merge.start} {merge.end}")
            z = 0 if merge.vertical else result.byproduct
            x = result.byproduct if merge.vertical else 0
            lines.append(f"byproduct {merge.owner} {merge.end} {z} {x}")
            for record in result.seam_records:
                if record.aborted:
                    lines.append(f"# seam window of {merge.owner} at {record.first_round} "
                                 f"is aborted")
        for record in model.seam_records():
            lines.append(f"seam {record.tile} {record.first_round} {record.commit_layers} "
                         f"{int(record.final)} {record.outcome_cut} {record.byproduct}")
        for (key, first), layer in sorted(model.surgery.seam_deadline_layer.items()):
            owner = [m.owner for m in model.merges if m.key == key][0]
            lines.append(f"seam_deadline {owner} {first} {layer}")
        if getattr(scenario, "seam_detail", False):
            lines += seam_detail_lines(scenario, model)
    if model.deadline_plan is not None:
        for (kind, tile, first), verdict in sorted(model.deadline_plan.windows.items()):
            lines.append(f"deadline {kind} {tile} {first} {verdict.late_round} "
                         f"{verdict.hard_round} {verdict.end} {int(verdict.aborted)}")
    for result in model.patch_results:
        patch = result.patch
        lines.append(f"# patch tile {patch.tile} d {patch.distance} alloc {patch.alloc_basis} "
                     f"at {patch.alloc_round} measure {patch.measure_basis} at "
                     f"{patch.measure_round} p {patch.p} seed {patch.seed}: raw parity "
                     f"{result.raw_parity} outcome {result.value}")

    # Windows, commits and frame states per tile
    for tile in range(NUM_TILES):
        for start, layers, commit_layers, final in model.windows(tile):
            lines.append(f"window {tile} {start} {layers} {commit_layers} {int(final)}")
        for commit in model.commits(tile):
            fields = " ".join(str(value) for value in commit.fields())
            lines.append(f"commit {tile} {fields}")
        for state in model.frame_states(tile):
            lines.append(f"frame {tile} {state.through} {state.live} {state.untrusted} "
                         f"{state.z} {state.x}")

    # Commands and the words they must produce
    for sent in model.sent:
        verdict = ERROR_NAMES[sent.verdict] if sent.verdict else "accepted"
        lines.append(f"# {sent.command.text()}: {verdict}")
        after = scenario.after.get(sent.command.id)
        if after is None:
            lines.append(f"cmd {sent.send_round} {sent.command.word:016x}")
        else:
            lines.append(f"cmd_after {sent.send_round} {after} {sent.command.word:016x}")
        if sent.waits_for:
            waits = " ".join(f"{word:016x}" for word in sent.waits_for)
            lines.append(f"# fence {sent.command.id} follows {waits}")
    for word in model.result_words():
        lines.append(f"result {word:016x}")
    for word in frame_words:
        lines.append(f"frame_exact {word:016x}")

    # Packets by round and tile
    for tile, round_number, packet in model.packets():
        beats = " ".join(f"{beat:032x}" for beat in packet_beats(packet))
        lines.append(f"pkt {tile} {round_number} {beats}")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    return len(lines)


def generate(name, folder, seed=None):
    began = time.time()
    seed = DEFAULT_SEEDS[name] if seed is None else seed
    scenario, run_rounds = {**SCENARIOS, **SLOW_SCENARIOS}[name](seed)
    model = TopModel(scenario.variant, run_rounds, scenario.ordered(), scenario.noise,
                     hard_deadline=scenario.hard_deadline, seed=seed,
                     planted=scenario.planted, dropped=scenario.dropped,
                     deadline_pulses=scenario.deadline_pulses,
                     erased=scenario.corrupted_all + scenario.upset_erased,
                     seam_aborts=scenario.seam_aborts, rebuilds=scenario.rebuilds,
                     read_erased=scenario.upset_erased,
                     window_aborts=scenario.window_aborts,
                     deadlines=scenario.window_deadlines, builder_lag=scenario.builder_lag)
    problems = check_verdicts(scenario, model)
    codes = {sent.verdict for sent in model.sent} - {ERR_NONE}
    if name.startswith("static"):
        missing = REACHABLE[scenario.variant] - codes
        problems += [f"no command gives {ERROR_NAMES[code]}" for code in sorted(missing)]
    frame_words, frame_problems = exact_frame_words(scenario, model)
    problems += frame_problems + pulse_problems(scenario, model)
    if problems:
        for problem in problems:
            print(f"gen_top_vectors: {name}: {problem}", file=sys.stderr)
        return None
    path = os.path.join(folder, f"{name}.txt")
    count = write_scenario(path, scenario, model, run_rounds, frame_words)
    windows = sum(len(result.windows) for result in model.patch_results)
    print(f"gen_top_vectors: {name}: variant {scenario.variant}, {len(model.patch_results)} "
          f"patches, {windows} windows, {len(model.sent)} commands, "
          f"{len(model.result_words())} results, {len(model.packets())} packets, "
          f"{count} lines, {os.path.getsize(path)} bytes in {time.time() - began:.2f} s",
          flush=True)
    return path


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description="Write top-level scenario files.")
    parser.add_argument("--scenario", action="append",
                        choices=sorted(SCENARIOS) + sorted(SLOW_SCENARIOS) + ["all"],
                        required=True,
                        help="scenario name, repeatable, or all (every scenario but the slow "
                             "backlog)")
    parser.add_argument("--seed", type=int, default=None, help="seed instead of the default")
    parser.add_argument("--out", required=True, help="folder for NAME.txt")
    return parser.parse_args(argv)


def main(argv=None):
    arguments = parse_arguments(argv)
    names = sorted(SCENARIOS) if "all" in arguments.scenario else arguments.scenario
    os.makedirs(arguments.out, exist_ok=True)
    failed = 0
    for name in names:
        if generate(name, arguments.out, arguments.seed) is None:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
