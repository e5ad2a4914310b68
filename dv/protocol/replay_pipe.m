-- Link receiver, raw log and builder pipeline

-- Scaled sizes
--
-- One tile, ROUNDS rounds, one rule firing per clock cycle. A round lasts
-- ROUND_PERIOD cycles and the front end's stream stays aligned with
-- the timer, starting its rounds at phase zero (drift, jitter and the
-- anchor are covered by the message model). The
-- link is an adversary: any round already sent may arrive, good or with a
-- bad CRC, as a first transmission or a replay, at most COPIES times.
-- A packet takes two cycles: the header reserves the slot, the payload
-- writes the raw row and ends with the CRC. A raw row and a detector row
-- are one word each in one single-port bank; the link has priority over
-- the builder, the builder over the engine. Windows have a commit region
-- of one round and a buffer of one round; window k uses the raw row of
-- round k - 1 and the detector rows of rounds k and k + 1.

const
  ROUNDS: 7;
  RING: 5;
  ROUND_PERIOD: 6;
  REPLAY_DEADLINE: 3;
  LATE_ROUNDS: 3;
  AHEAD_ROUNDS: 1;
  HARD_DEADLINE: 4;
  COPIES: 2;
  LINK_PER_ROUND: 2;
  CUR_MAX: ROUNDS - 1 + REPLAY_DEADLINE;
  WINDOWS: ROUNDS - 1;

type
  round_t: 0..ROUNDS - 1;
  data_t: -1..ROUNDS - 1;
  count_t: 0..ROUNDS;
  slot_t: 0..RING - 1;
  cur_t: 0..CUR_MAX;
  phase_t: 0..ROUND_PERIOD - 1;
  window_t: 0..WINDOWS;
  copies_t: 0..COPIES;
  link_count_t: 0..LINK_PER_ROUND;

  slot_state_t: enum { SLOT_EMPTY, SLOT_FILLING, SLOT_VALID, SLOT_ERASED };
  link_stage_t: enum { LINK_IDLE, LINK_PAYLOAD, LINK_DISCARD };
  build_stage_t: enum { BUILD_WAIT, BUILD_READ, BUILD_SUBSTITUTE, BUILD_DETECTOR, BUILD_DONE };
  engine_stage_t: enum { ENGINE_IDLE, ENGINE_READ_FIRST, ENGINE_READ_SECOND, ENGINE_COMMIT };
  input_t: enum { IN_NONE, IN_GOOD, IN_BAD_CRC };

  raw_word_t: record
    -- data of this round, -1 for the reset value
    data: data_t;
    junk: boolean;
  end;

  detector_word_t: record
    round: round_t;
    data: data_t;
    previous: data_t;
  end;

var
  -- timer
  cur: cur_t;
  phase: phase_t;
  link_count: link_count_t;
  fe_next: count_t;

  -- link receiver
  link_stage: link_stage_t;
  link_round: round_t;
  link_crc_good: boolean;
  valid_bitmap: array [slot_t] of slot_state_t;
  release_base: count_t;

  -- bank
  raw_log: array [slot_t] of raw_word_t;
  detector_ring: array [slot_t] of detector_word_t;

  -- builder
  build_round: count_t;
  build_stage: build_stage_t;
  last_good: data_t;
  build_previous: data_t;

  -- window scheduler and engine
  oldest_window: window_t;
  engine_stage: engine_stage_t;

  -- model only
  copies: array [round_t] of copies_t;
  received: array [round_t] of boolean;
  erased: array [round_t] of boolean;
  slot_owner: array [slot_t] of data_t;

-- Round whose measurement stands in for a round
function expected_data(round: round_t): data_t;
var data: data_t;
begin
  data := -1;
  for k: round_t do
    if k <= round & received[k] then data := k; end;
  end;
  return data;
end;

function expected_previous(round: round_t): data_t;
begin
  if round = 0 then return -1; else return expected_data(round - 1); end;
end;

-- Test whether a round's slot still belongs to an older round
function slot_held_by_older(round: round_t): boolean;
begin
  return round - RING >= release_base;
end;

-- Release rounds below the oldest window still open
procedure release_to(window: window_t);
var base: count_t;
begin
  if window = 0 then base := 0; else base := window - 1; end;
  while release_base < base do
    valid_bitmap[release_base % RING] := SLOT_EMPTY;
    slot_owner[release_base % RING] := -1;
    if release_base + LATE_ROUNDS + 1 < cur then copies[release_base] := 0; end;
    release_base := release_base + 1;
  end;
end;

-- Abort the oldest window of the tile
procedure abort_oldest();
begin
  if oldest_window = WINDOWS then error "abort with no window left"; end;
  if build_round < oldest_window then
    error "abort releases rounds the builder has not built";
  end;
  oldest_window := oldest_window + 1;
  engine_stage := ENGINE_IDLE;
  release_to(oldest_window);
end;

-- Free a round's slot before writing it
procedure claim_slot(round: round_t);
begin
  while slot_held_by_older(round) do
    cover "slot reuse aborts the oldest window" true;
    abort_oldest();
  end;
  slot_owner[round % RING] := round;
end;

-- Erase every round past its deadline
procedure erase_due();
begin
  for round: round_t do
    if round + REPLAY_DEADLINE <= cur & round >= release_base then
      if slot_held_by_older(round) then
        claim_slot(round);
        valid_bitmap[round % RING] := SLOT_EMPTY;
      end;
      if valid_bitmap[round % RING] = SLOT_EMPTY then
        if received[round] then error "erasing a received round"; end;
        valid_bitmap[round % RING] := SLOT_ERASED;
        slot_owner[round % RING] := round;
        erased[round] := true;
      end;
    end;
  end;
end;

startstate "reset"
begin
  cur := 0;
  phase := 0;
  link_count := 0;
  fe_next := 0;
  link_stage := LINK_IDLE;
  undefine link_round;
  undefine link_crc_good;
  release_base := 0;
  build_round := 0;
  build_stage := BUILD_WAIT;
  last_good := -1;
  build_previous := -1;
  oldest_window := 0;
  engine_stage := ENGINE_IDLE;
  for slot: slot_t do
    valid_bitmap[slot] := SLOT_EMPTY;
    raw_log[slot].data := -1;
    raw_log[slot].junk := true;
    undefine detector_ring[slot];
    slot_owner[slot] := -1;
  end;
  for round: round_t do
    copies[round] := 0;
    received[round] := false;
    erased[round] := false;
  end;
end;

-- One clock cycle
ruleset input: input_t; in_round: round_t do
  rule "clock"
    (input = IN_NONE -> in_round = 0)
    & (input != IN_NONE -> (link_stage = LINK_IDLE & in_round < fe_next
                            & in_round + LATE_ROUNDS + 1 >= cur
                            & link_count < LINK_PER_ROUND
                            & copies[in_round] < COPIES))
    & !(oldest_window = WINDOWS & cur = CUR_MAX)
  ==>
  var bank_busy: boolean;
  var slot: slot_t;
  var tick: boolean;
  begin
    bank_busy := false;

    -- Front end starts its next round with the timer's
    if phase = 0 & fe_next < ROUNDS & fe_next <= cur then fe_next := fe_next + 1; end;

    -- Finish the packet in the payload stage
    if link_stage = LINK_PAYLOAD then
      slot := link_round % RING;
      if valid_bitmap[slot] != SLOT_FILLING | slot_owner[slot] != link_round then
        error "payload for a slot that is not reserved for its round";
      end;
      bank_busy := true;
      if link_crc_good then
        raw_log[slot].data := link_round;
        raw_log[slot].junk := false;
        valid_bitmap[slot] := SLOT_VALID;
        if received[link_round] then error "round received twice"; end;
        if erased[link_round] then error "round erased and received"; end;
        received[link_round] := true;
        if link_round + REPLAY_DEADLINE <= cur then
          cover "packet finishing after its deadline is kept" true;
        end;
      else
        raw_log[slot].junk := true;
        if link_round + REPLAY_DEADLINE <= cur then
          cover "bad packet finishing after its deadline erases" true;
          valid_bitmap[slot] := SLOT_ERASED;
          erased[link_round] := true;
        else
          valid_bitmap[slot] := SLOT_EMPTY;
        end;
      end;
      link_stage := LINK_IDLE;
      undefine link_round;
      undefine link_crc_good;
    elsif link_stage = LINK_DISCARD then
      link_stage := LINK_IDLE;
      undefine link_round;
      undefine link_crc_good;
    end;

    -- Check a new header
    if input != IN_NONE then
      copies[in_round] := copies[in_round] + 1;
      link_count := link_count + 1;
      link_stage := LINK_DISCARD;
      if in_round + LATE_ROUNDS < cur | in_round > cur + AHEAD_ROUNDS then
        cover "packet outside the window dropped" true;
      elsif in_round < release_base then
        cover "copy of a released round dropped" true;
      else
        if slot_held_by_older(in_round) then claim_slot(in_round); end;
        slot := in_round % RING;
        switch valid_bitmap[slot]
        case SLOT_VALID:
          cover "duplicate dropped" true;
        case SLOT_ERASED:
          cover "late copy after erasure dropped" true;
        case SLOT_FILLING:
          error "header for a slot being filled";
        case SLOT_EMPTY:
          valid_bitmap[slot] := SLOT_FILLING;
          slot_owner[slot] := in_round;
          link_stage := LINK_PAYLOAD;
          link_round := in_round;
          link_crc_good := input = IN_GOOD;
        end;
      end;
    end;

    -- Advance the timer
    tick := phase = ROUND_PERIOD - 1 & cur < CUR_MAX & (cur < fe_next | fe_next = ROUNDS);
    if phase = ROUND_PERIOD - 1 then phase := 0; else phase := phase + 1; end;
    if phase = 0 then link_count := 0; end;
    if tick then
      cur := cur + 1;
      erase_due();
    end;

    -- Abort the oldest window at its hard deadline
    if oldest_window < WINDOWS & oldest_window + 1 + HARD_DEADLINE <= cur then
      cover "hard deadline aborts a window" true;
      abort_oldest();
    end;

    -- Build one step
    if build_round < ROUNDS then
      slot := build_round % RING;
      switch build_stage
      case BUILD_WAIT:
        if slot_owner[slot] = build_round & valid_bitmap[slot] = SLOT_VALID then
          build_stage := BUILD_READ;
        elsif slot_owner[slot] = build_round & valid_bitmap[slot] = SLOT_ERASED then
          build_stage := BUILD_SUBSTITUTE;
        end;
      case BUILD_READ:
        if !bank_busy then
          bank_busy := true;
          if raw_log[slot].junk | raw_log[slot].data != build_round
             | slot_owner[slot] != build_round then
            error "builder reads a raw row that is not its round's";
          end;
          build_previous := last_good;
          last_good := build_round;
          build_stage := BUILD_DETECTOR;
        else
          cover "link write stalls a builder read" true;
        end;
      case BUILD_SUBSTITUTE:
        if !bank_busy then
          bank_busy := true;
          if valid_bitmap[slot] != SLOT_ERASED | slot_owner[slot] != build_round then
            error "substitute written into a slot of another round";
          end;
          raw_log[slot].data := last_good;
          raw_log[slot].junk := false;
          build_previous := last_good;
          build_stage := BUILD_DETECTOR;
        else
          cover "link write stalls a substitute write" true;
        end;
      case BUILD_DETECTOR:
        if !bank_busy then
          bank_busy := true;
          if build_round - RING >= release_base then
            error "detector row overwrites a row still needed";
          end;
          detector_ring[slot].round := build_round;
          detector_ring[slot].data := last_good;
          detector_ring[slot].previous := build_previous;
          build_round := build_round + 1;
          build_stage := BUILD_WAIT;
        end;
      end;
    end;

    -- Decode the oldest window once its last layer is built
    if oldest_window < WINDOWS then
      switch engine_stage
      case ENGINE_IDLE:
        if build_round >= oldest_window + 2 then engine_stage := ENGINE_READ_FIRST; end;
      case ENGINE_READ_FIRST, ENGINE_READ_SECOND:
        if !bank_busy then
          bank_busy := true;
          if engine_stage = ENGINE_READ_FIRST then
            slot := oldest_window % RING;
            if detector_ring[slot].round != oldest_window
               | detector_ring[slot].data != expected_data(oldest_window)
               | detector_ring[slot].previous != expected_previous(oldest_window) then
              error "engine reads a wrong detector row";
            end;
            engine_stage := ENGINE_READ_SECOND;
          else
            slot := (oldest_window + 1) % RING;
            if detector_ring[slot].round != oldest_window + 1
               | detector_ring[slot].data != expected_data(oldest_window + 1)
               | detector_ring[slot].previous != expected_previous(oldest_window + 1) then
              error "engine reads a wrong detector row";
            end;
            engine_stage := ENGINE_COMMIT;
          end;
        else
          cover "engine read stalled" true;
        end;
      case ENGINE_COMMIT:
        oldest_window := oldest_window + 1;
        engine_stage := ENGINE_IDLE;
        release_to(oldest_window);
      end;
    end;
  end;
end;

-- Stay in the final state
rule "stream finished"
  oldest_window = WINDOWS & cur = CUR_MAX
==>
begin
end;

invariant "never received and erased"
  forall round: round_t do !(received[round] & erased[round]) end;

invariant "a round past its deadline is resolved or finishing its packet"
  forall round: round_t do
    round + REPLAY_DEADLINE <= cur & round >= release_base
      -> (received[round] | erased[round]
          | (link_stage = LINK_PAYLOAD & link_round = round))
  end;

invariant "builder consumes only resolved rounds in order"
  forall round: round_t do
    round < build_round -> (received[round] | erased[round])
  end;

invariant "a built round's raw row holds its data or its substitute"
  forall round: round_t do
    (round >= release_base & round < build_round)
      -> (slot_owner[round % RING] = round
          & !raw_log[round % RING].junk
          & raw_log[round % RING].data = expected_data(round))
  end;

invariant "the builder never falls behind the released rounds"
  build_round >= release_base;

liveness "every window ends"
  oldest_window = WINDOWS;

liveness "every round ends received or erased"
  forall round: round_t do received[round] | erased[round] end;
