-- Current-round timer under clock drift

-- Scaled sizes
--
-- One tile, always live, unbounded stream. Rounds are kept relative to the
-- front end's next round, so the state stays finite over any run length.
-- A slip moves the chip's phase by a whole round. It is allowed only after
-- SLIP_GAP free ticks without an anchor, which stands for the 50,000 rounds
-- that 20 ppm needs; repeated slips make the drift unbounded over time.
-- The front end's emission stands for a packet's nominal arrival, and a
-- packet arrives before the next nominal arrival (jitter under one period).
-- ANCHOR_ENABLE false gives the free-running timer, and SLOW_SLIPS false
-- keeps to a fast chip clock; that variant is expected to fail.
-- MAX_LOSS_RUN at SLIP_GAP or above gives a gap long enough to slip, after
-- which the timer coasts and realigns when the stream resumes.
--
-- The timer coasts after COAST_TICKS ticks without an anchor. A coasting
-- timer takes any first transmission: a newer r + 1 moves cur forward, and
-- an older one holds the timer. A hold restarts the phase at the packet and
-- skips the next cur - (r + 1) period ends, so in this abstraction it sets
-- the drift as an anchor does but keeps cur.

const
  ANCHOR_ENABLE: true;
  SLOW_SLIPS: true;
  REPLAY_DEADLINE: 6;
  LATE_ROUNDS: 6;
  AHEAD_ROUNDS: 2;
  SLIP_GAP: 3;
  MAX_DRIFT: 9;
  MAX_OFFSET: 10;
  MAX_LOSS_RUN: 1;
  COAST_TICKS: 2;

type
  offset_t: -MAX_OFFSET..MAX_OFFSET;
  drift_t: -MAX_DRIFT..MAX_DRIFT;
  gap_t: 0..SLIP_GAP;
  loss_t: 0..MAX_LOSS_RUN;
  coast_t: 0..COAST_TICKS;

var
  -- cur minus the front end's next round
  timer_offset: offset_t;
  timer_drift: drift_t;
  timer_anchored: boolean;
  free_ticks: gap_t;
  coast_ticks: coast_t;
  loss_run: loss_t;

  -- first transmission of round fe - 1 in flight
  in_flight: boolean;

-- Check a delivered round against the receive window
procedure deliver();
var round: offset_t;
begin
  round := -1;
  if round < timer_offset - LATE_ROUNDS then
    error "good first transmission dropped as too late";
  end;
  if round > timer_offset + AHEAD_ROUNDS then
    error "good first transmission dropped as too far ahead";
  end;
  if ANCHOR_ENABLE then
    if round + 1 > timer_offset | (round + 1 = timer_offset & !timer_anchored) then
      timer_drift := round + 1;
      timer_offset := round + 1;
      timer_anchored := true;
      free_ticks := 0;
      coast_ticks := 0;
    elsif round + 1 < timer_offset & coast_ticks = COAST_TICKS then
      timer_drift := round + 1;
      free_ticks := 0;
    end;
  end;
  in_flight := false;
end;

startstate "aligned"
begin
  timer_offset := 0;
  timer_drift := 0;
  timer_anchored := false;
  free_ticks := 0;
  coast_ticks := 0;
  loss_run := 0;
  in_flight := false;
end;

-- Emit the next round, or lose it
ruleset lost: boolean do
  rule "front end emits a round"
    timer_offset >= timer_drift & !in_flight
    & (!lost | loss_run < MAX_LOSS_RUN)
  ==>
  begin
    in_flight := !lost;
    if lost then loss_run := loss_run + 1; else loss_run := 0; end;
    timer_offset := timer_offset - 1;
  end;
end;

-- Advance the timer at the end of its phase
rule "timer ticks"
  timer_offset < timer_drift
==>
begin
  timer_offset := timer_offset + 1;
  timer_anchored := false;
  if free_ticks < SLIP_GAP then free_ticks := free_ticks + 1; end;
  if coast_ticks < COAST_TICKS then coast_ticks := coast_ticks + 1; end;
  if in_flight & timer_offset >= -1 + REPLAY_DEADLINE then
    error "good first transmission erased";
  end;
end;

-- Deliver a packet in flight
rule "deliver first transmission"
  in_flight
==>
begin
  deliver();
end;

-- Slip one round of phase after a long free-running stretch
ruleset up: boolean do
  rule "drift slips one round"
    free_ticks = SLIP_GAP
    & (SLOW_SLIPS | up)
    & (up -> timer_drift < MAX_DRIFT) & (!up -> timer_drift > -MAX_DRIFT)
  ==>
  begin
    if up then timer_drift := timer_drift + 1;
    else timer_drift := timer_drift - 1; end;
    free_ticks := 0;
  end;
end;

invariant "timer stays within one round of the stream when anchored"
  (ANCHOR_ENABLE & MAX_LOSS_RUN < SLIP_GAP)
    -> (timer_offset >= -2 & timer_offset <= 1);

-- Only the slips of the last gap remain: the timer realigns after each gap
invariant "timer realigns when the stream resumes"
  ANCHOR_ENABLE
    -> (timer_drift <= MAX_LOSS_RUN / SLIP_GAP + 1
        & timer_drift >= -(MAX_LOSS_RUN / SLIP_GAP + 1));
