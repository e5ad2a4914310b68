# Window deadline plan

from dataclasses import dataclass

# Ring rounds and the default lead of packets over the current round
RING_ROUNDS = 64
AHEAD_ROUNDS = 2
REPLAY_DEADLINE = 6


@dataclass
class WindowDeadline:
    """Deadline verdict of one tile or seam window, in current rounds.

    last_layer is L, the round that the deadlines count from. ready is the first round in
    which the window could be decoded, and end the round in which it is aborted, or ready
    for a window that commits.
    """
    kind: str
    tile: int
    first_round: int
    last_layer: int
    late_round: int
    hard_round: int
    ready: int
    end: int
    aborted: bool

    @property
    def late(self):
        return self.end >= self.late_round


def deadline_rounds(soft, hard, distance, replay_deadline=REPLAY_DEADLINE):
    """SOFT and HARD in rounds from the DEADLINES fields, where 0 selects the default."""
    soft_rounds = soft if soft else distance
    hard_rounds = hard if hard else max(2 * distance, replay_deadline + 2)
    return soft_rounds, hard_rounds


class DeadlinePlan:
    """Late and abort rounds of every tile and seam window from the deadline rules.

    A tile-round is present in the round after its own, when its packet has arrived, or at
    its replay deadline when it never arrives. The builder takes a tile's rounds in order,
    and a tile's windows end in order. A window is ready once every round through its last
    layer is built and the window before it has ended, and end is that round, the earliest
    in which it can commit. The decode time is not bounded, so the bench checks only that a
    window that the plan does not abort commits before the current round reaches L + HARD.
    A window is aborted when the current round reaches L + HARD before it is ready, also
    when it becomes ready in that very round.

    A seam window is ready once both tiles have ended the windows that commit its rounds,
    both tiles have built its last layer and the seam window before it has ended. Its L is
    the later of those tile windows' last layers, and it is also aborted at its ring limit,
    its first round + 63 - AHEAD_ROUNDS.

    patches lists (tile, alloc round, measure round, distance, windows), windows as
    (start, layers, commit layers, final); seams lists (owner, partner, S, distance, seam
    windows). lost lists the tile-rounds whose packets never arrive whole.
    """

    def __init__(self, patches, seams, lost, soft, hard, replay_deadline=REPLAY_DEADLINE,
                 ahead_rounds=AHEAD_ROUNDS):
        self.replay_deadline = replay_deadline
        self.ahead_rounds = ahead_rounds
        self.lost = set(lost)
        self.windows = {}
        self.built = {}
        self.built_through = {}
        self.tile_windows = {}
        for tile, alloc, measure, distance, windows in sorted(patches, key=lambda p: p[1]):
            self._plan_patch(tile, alloc, measure, distance, windows, soft, hard)
        for owner, partner, start, distance, seam_windows in seams:
            self._plan_seam(owner, partner, start, distance, seam_windows, soft, hard)

    def _present(self, tile, round_number):
        if (tile, round_number) in self.lost:
            return round_number + self.replay_deadline
        return round_number + 1

    def _plan_patch(self, tile, alloc, measure, distance, windows, soft, hard):
        soft_rounds, hard_rounds = deadline_rounds(soft, hard, distance, self.replay_deadline)

        # Build every round of the patch in order, after the rounds of the tile's patch before
        built = self.built_through.get(tile, 0)
        for round_number in range(alloc, measure + 1):
            built = max(built, self._present(tile, round_number))
            self.built[(tile, round_number)] = built
        self.built_through[tile] = built

        # End the windows in order
        previous = self.tile_windows.get(tile, [])
        last_end = previous[-1].end if previous else 0
        for start, layers, commit, final in windows:
            last_layer = start + layers - 1
            ready = max(self.built[(tile, last_layer)], last_end)
            hard_round = last_layer + hard_rounds
            aborted = ready >= hard_round
            end = hard_round if aborted else ready
            verdict = WindowDeadline("tile", tile, start, last_layer, last_layer + soft_rounds,
                                     hard_round, ready, end, aborted)
            verdict.commit_last = start + commit - 1
            self.windows[("tile", tile, start)] = verdict
            self.tile_windows.setdefault(tile, []).append(verdict)
            last_end = end

    def _committing(self, tile, round_number):
        for verdict in self.tile_windows[tile]:
            if verdict.first_round <= round_number <= verdict.commit_last:
                return verdict
        raise ValueError(f"no window of tile {tile} commits round {round_number}")

    def _plan_seam(self, owner, partner, start, distance, seam_windows, soft, hard):
        soft_rounds, hard_rounds = deadline_rounds(soft, hard, distance, self.replay_deadline)
        last_end = 0
        for first, layers, commit, final in seam_windows:
            last = first + layers - 1
            tiles = [self._committing(tile, last) for tile in (owner, partner)]
            last_layer = max(verdict.last_layer for verdict in tiles)
            ready = max([verdict.end for verdict in tiles] +
                        [self.built[(tile, last)] for tile in (owner, partner)] + [last_end])
            hard_round = min(last_layer + hard_rounds,
                             first + RING_ROUNDS - 1 - self.ahead_rounds)
            aborted = ready >= hard_round
            end = hard_round if aborted else ready
            self.windows[("seam", owner, first)] = WindowDeadline(
                "seam", owner, first, last_layer, last_layer + soft_rounds, hard_round, ready,
                end, aborted)
            last_end = end

    def tile_aborts(self):
        """Tile windows aborted at their hard deadline as (tile, first round, round)."""
        return [(v.tile, v.first_round, v.end) for v in self.windows.values()
                if v.kind == "tile" and v.aborted]

    def seam_aborts(self, starts):
        """Seam windows aborted at their hard deadline as (owner, S, first round, round);
        starts maps (owner, first round) to the merge start S."""
        return [(v.tile, starts[(v.tile, v.first_round)], v.first_round, v.end)
                for v in self.windows.values() if v.kind == "seam" and v.aborted]

    def late_windows(self):
        """WINDOW_LATE at the end of the run, once per window that is still open when the
        current round reaches its L + SOFT. Each window is taken to end in its end round,
        after that round's boundary, so one that ends in its late round counts. Whether a
        window aborted at that very boundary counts is open, and such a plan is refused."""
        for verdict in self.windows.values():
            if verdict.aborted and verdict.end == verdict.late_round:
                raise ValueError(f"{verdict.kind} window {verdict.first_round} of tile "
                                 f"{verdict.tile} is aborted in its late round")
        return sum(verdict.late for verdict in self.windows.values())

    def hold_rounds(self):
        """Rounds in which at least one window is surely late for the whole round after its
        boundary: the window turned late at or before that round and ends after it."""
        rounds = set()
        for verdict in self.windows.values():
            rounds.update(range(verdict.late_round, verdict.end))
        return sorted(rounds)
