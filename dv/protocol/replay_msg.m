-- Link replay and erasure messages

-- Scaled sizes
--
-- Two tiles over ROUNDS rounds. Tile 1 is allocated from round 1, so the
-- front end's packet for tile 1 round 0 is a stray. Reset values scaled:
-- REPLAY_DEADLINE 6 to 3, RETRY_ROUNDS 2 to 1 (requests at r+1 and r+2,
-- erasure at r+3, so one retry remains), AHEAD_ROUNDS 2 to 1, LATE_ROUNDS
-- equal to REPLAY_DEADLINE. The ring has AHEAD_ROUNDS + REPLAY_DEADLINE
-- slots, the smallest size at which a reuse can meet a slot still held.
-- Window commits are abstracted as an in-order release of resolved rounds
-- at any time. The phase counter is abstracted: the timer ticks at most
-- one round ahead of the front end plus the drift, and a slip of the drift
-- is allowed only after SLIP_GAP free ticks without an anchor. After
-- COAST_TICKS ticks without an anchor the timer coasts and any good first
-- transmission of a live tile realigns it: a newer r + 1 moves cur forward
-- even from outside the window, and an older one holds the timer (the
-- phase restarts at the packet and the next cur - (r + 1) period ends do
-- not tick), which here sets the drift as an anchor does but keeps cur.
--
-- State that no rule reads again is reset or left undefined, so that states
-- which differ only there are one: the history of a released round, the
-- good-first mark of a received round, all but the CRC of a corrupted packet,
-- and the drift and free ticks once the front end has idled to its end.

const
  TILES: 2;
  ROUNDS: 5;
  RING: 4;
  MISS_ROUNDS: 1;
  RETRY_ROUNDS: 1;
  REPLAY_DEADLINE: 3;
  LATE_ROUNDS: 3;
  AHEAD_ROUNDS: 1;
  QUEUE_DEPTH: 1;
  NET_SLOTS: 3;
  MAX_FAULTS: 2;
  SLIP_GAP: 3;
  MAX_DRIFT: 1;
  COAST_TICKS: 2;
  CUR_MAX: ROUNDS - 1 + REPLAY_DEADLINE;
  FE_MAX: CUR_MAX + MAX_DRIFT + 1;

type
  tile_t: 0..TILES - 1;
  round_t: 0..ROUNDS - 1;
  base_t: 0..ROUNDS;
  slot_t: 0..RING - 1;
  cur_t: 0..CUR_MAX;
  fe_t: 0..FE_MAX;
  drift_t: -FE_MAX..MAX_DRIFT;
  gap_t: 0..SLIP_GAP;
  coast_t: 0..COAST_TICKS;
  fault_count_t: 0..MAX_FAULTS;
  net_index_t: scalarset(NET_SLOTS);
  queue_count_t: 0..QUEUE_DEPTH;
  queue_index_t: 0..QUEUE_DEPTH - 1;

  slot_state_t: enum { SLOT_EMPTY, SLOT_VALID, SLOT_ERASED };
  fault_t: enum { SEND_GOOD, SEND_CORRUPT, SEND_LOST, SEND_DUPLICATE, SEND_DELAYED };

  packet_t: record
    tile: tile_t;
    round: round_t;
    replay: boolean;
    crc_good: boolean;
    -- good first transmission bound to arrive within the period
    on_time: boolean;
  end;

  slot_entry_t: record
    state: slot_state_t;
    -- model only: the round that owns the slot
    owner: round_t;
  end;

  request_t: record
    tile: tile_t;
    round: round_t;
  end;

var
  -- current-round timer
  cur: cur_t;
  timer_anchored: boolean;
  timer_drift: drift_t;
  free_ticks: gap_t;
  coast_ticks: coast_t;

  -- front end
  fe_next: fe_t;
  faults: fault_count_t;

  -- channels
  net: array [net_index_t] of packet_t;
  replay_queue: array [queue_index_t] of request_t;
  replay_count: queue_count_t;

  -- link receiver tables
  ring: array [tile_t] of array [slot_t] of slot_entry_t;
  release_base: array [tile_t] of base_t;

  -- model only: outcome per tile-round
  received: array [tile_t] of array [round_t] of boolean;
  erased: array [tile_t] of array [round_t] of boolean;
  good_first: array [tile_t] of array [round_t] of boolean;

function live(tile: tile_t; round: round_t): boolean;
begin
  return tile = 0 | round >= 1;
end;

function net_used(): 0..NET_SLOTS;
var count: 0..NET_SLOTS;
begin
  count := 0;
  for i: net_index_t do
    if !isundefined(net[i].crc_good) then count := count + 1; end;
  end;
  return count;
end;

-- Put a packet on the link
procedure net_put(tile: tile_t; round: round_t; replay: boolean;
                  crc_good: boolean; on_time: boolean);
var placed: boolean;
begin
  placed := false;
  for i: net_index_t do
    if !placed & isundefined(net[i].crc_good) then
      -- Only the CRC of a corrupted packet is ever read, so the rest stays
      -- undefined and corrupted packets in flight are alike
      net[i].crc_good := crc_good;
      if crc_good then
        net[i].tile := tile;
        net[i].round := round;
        net[i].replay := replay;
        net[i].on_time := on_time;
      end;
      placed := true;
    end;
  end;
  if !placed then error "link capacity of the model exceeded"; end;
end;

-- Send one packet with a fault
procedure send(tile: tile_t; round: round_t; replay: boolean; fault: fault_t);
begin
  if fault != SEND_GOOD then faults := faults + 1; end;
  switch fault
  case SEND_GOOD:
    net_put(tile, round, replay, true, !replay);
  case SEND_CORRUPT:
    net_put(tile, round, replay, false, false);
  case SEND_LOST:
  case SEND_DUPLICATE:
    net_put(tile, round, replay, true, !replay);
    net_put(tile, round, replay, true, false);
  case SEND_DELAYED:
    net_put(tile, round, replay, true, false);
  end;
end;

-- Test that every on-time first transmission has arrived
function on_time_delivered(): boolean;
begin
  for i: net_index_t do
    if !isundefined(net[i].tile) then
      if net[i].on_time & net[i].round < fe_next then return false; end;
    end;
  end;
  return true;
end;

function fault_cost(fault: fault_t): 0..1;
begin
  if fault = SEND_GOOD then return 0; else return 1; end;
end;

function packets_of(fault: fault_t): 0..2;
begin
  switch fault
  case SEND_LOST: return 0;
  case SEND_DUPLICATE: return 2;
  else return 1;
  end;
end;

-- Release the oldest round of a tile and forget its history
-- The history of a released round is never read again, since a copy of it is
-- dropped as late and the deadline skips it. Resetting it merges states that
-- differ only in how an old round was resolved.
procedure release_oldest(tile: tile_t);
var round: round_t;
begin
  round := release_base[tile];
  if live(tile, round) & !(received[tile][round] | erased[tile][round]) then
    error "round released while unresolved";
  end;
  undefine ring[tile][round % RING];
  ring[tile][round % RING].state := SLOT_EMPTY;
  received[tile][round] := false;
  erased[tile][round] := false;
  good_first[tile][round] := false;
  release_base[tile] := release_base[tile] + 1;
end;

-- Abort the oldest windows of a tile up to a round
procedure abort_through(tile: tile_t; round: round_t);
begin
  while release_base[tile] <= round do
    if live(tile, release_base[tile])
       & ring[tile][release_base[tile] % RING].state = SLOT_EMPTY then
      error "abort releases a round that is neither received nor erased";
    end;
    cover "slot reuse aborts the oldest window" true;
    release_oldest(tile);
  end;
end;

-- Test whether a round is neither received nor erased
function unresolved(tile: tile_t; round: round_t): boolean;
begin
  if round < release_base[tile] then return false; end;
  if round - RING >= release_base[tile] then return true; end;
  return ring[tile][round % RING].state = SLOT_EMPTY;
end;

-- Queue a replay request
procedure request(tile: tile_t; round: round_t);
begin
  if replay_count = QUEUE_DEPTH then
    cover "full replay queue drops a request" true;
  else
    replay_queue[replay_count].tile := tile;
    replay_queue[replay_count].round := round;
    replay_count := replay_count + 1;
  end;
end;

-- Request and erase after a change of cur
procedure timer_changed();
var age: 0..CUR_MAX;
begin
  timer_anchored := false;
  for tile: tile_t do
    for round: round_t do
      if live(tile, round) & round <= cur & unresolved(tile, round) then
        age := cur - round;
        if age >= REPLAY_DEADLINE then
          if good_first[tile][round] then
            error "good first transmission erased";
          end;
          if round - RING >= release_base[tile] then
            abort_through(tile, round - RING);
          end;
          ring[tile][round % RING].state := SLOT_ERASED;
          ring[tile][round % RING].owner := round;
          if received[tile][round] then error "round received and erased"; end;
          erased[tile][round] := true;
        elsif age >= MISS_ROUNDS & (age - MISS_ROUNDS) % RETRY_ROUNDS = 0 then
          request(tile, round);
        end;
      end;
    end;
  end;
end;

-- Realign the drift to an anchor
-- Once the front end has idled to its end, nothing reads the drift or the free
-- ticks, so both stay at zero and states that differ only there merge.
procedure set_drift(drift: drift_t);
begin
  if fe_next < FE_MAX then
    timer_drift := drift;
  end;
  free_ticks := 0;
end;

-- Receive one packet
procedure receive(packet: packet_t);
var slot: slot_t;
var round: round_t;
var tile: tile_t;
var in_step: boolean;
var coasting: boolean;
begin
  -- Drop on a bad CRC or a tile that is not live
  if !packet.crc_good then return; end;
  tile := packet.tile;
  round := packet.round;
  if !live(tile, round) then return; end;

  -- Anchor the timer once per value of cur, from the window or while coasting
  in_step := round + LATE_ROUNDS >= cur & round <= cur + AHEAD_ROUNDS
             & round >= release_base[tile];
  coasting := coast_ticks = COAST_TICKS;
  if !packet.replay & (in_step | coasting) then
    if round + 1 > cur | (round + 1 = cur & !timer_anchored) then
      set_drift(round + 1 - fe_next);
      coast_ticks := 0;
      if ring[tile][round % RING].state != SLOT_EMPTY
         & ring[tile][round % RING].owner = round then
        cover "duplicate first transmission anchors the timer" true;
      end;
      if !in_step then
        cover "coasting timer jumps to a packet beyond the window" true;
      end;
      if round + 1 > cur then
        cover "anchor pulls the timer forward" true;
        cur := round + 1;
        timer_changed();
      end;
      timer_anchored := true;
    elsif round + 1 < cur & coasting then
      cover "older first transmission holds the coasting timer" true;
      set_drift(round + 1 - fe_next);
    end;
  end;

  -- Drop outside the window
  if round + LATE_ROUNDS < cur | round > cur + AHEAD_ROUNDS then
    if packet.on_time then
      error "good first transmission dropped by the window";
    end;
    return;
  end;

  -- Drop a round already released
  if round < release_base[tile] then
    cover "late copy of a released round dropped" true;
    return;
  end;

  -- Abort the oldest window rather than overwrite its slot
  if round - RING >= release_base[tile] then
    abort_through(tile, round - RING);
  end;

  slot := round % RING;
  switch ring[tile][slot].state
  case SLOT_VALID:
    if ring[tile][slot].owner != round then error "valid slot owned by another round"; end;
    cover "duplicate dropped" true;
  case SLOT_ERASED:
    if ring[tile][slot].owner != round then error "erased slot owned by another round"; end;
    cover "late copy after erasure dropped" true;
  case SLOT_EMPTY:
    if received[tile][round] then error "round received twice"; end;
    if erased[tile][round] then error "round erased and then received"; end;
    ring[tile][slot].state := SLOT_VALID;
    ring[tile][slot].owner := round;
    received[tile][round] := true;
    good_first[tile][round] := false;
    if packet.replay then cover "replayed packet fills a round" true; end;

  end;
end;

startstate "reset"
begin
  cur := 0;
  timer_anchored := false;
  timer_drift := 0;
  free_ticks := 0;
  coast_ticks := 0;
  fe_next := 0;
  faults := 0;
  undefine net;
  undefine replay_queue;
  replay_count := 0;
  for tile: tile_t do
    release_base[tile] := 0;
    for slot: slot_t do
      undefine ring[tile][slot];
      ring[tile][slot].state := SLOT_EMPTY;
    end;
    for round: round_t do
      received[tile][round] := false;
      erased[tile][round] := false;
      good_first[tile][round] := false;
    end;
  end;
end;

-- Front end sends one round of both tiles
ruleset fault0: fault_t; fault1: fault_t do
  rule "front end sends a round"
    fe_next < ROUNDS
    & cur - timer_drift >= fe_next
    & on_time_delivered()
    & faults + fault_cost(fault0) + fault_cost(fault1) <= MAX_FAULTS
    & net_used() + packets_of(fault0) + packets_of(fault1) <= NET_SLOTS
  ==>
  begin
    send(0, fe_next, false, fault0);
    send(1, fe_next, false, fault1);
    good_first[0][fe_next] := fault0 = SEND_GOOD | fault0 = SEND_DUPLICATE;
    good_first[1][fe_next] := live(1, fe_next) & (fault1 = SEND_GOOD | fault1 = SEND_DUPLICATE);
    fe_next := fe_next + 1;
  end;
end;

-- Front end time passes after the last round
rule "front end idles"
  fe_next >= ROUNDS & fe_next < FE_MAX & cur - timer_drift >= fe_next
  & on_time_delivered()
==>
begin
  fe_next := fe_next + 1;
  if fe_next = FE_MAX then
    timer_drift := 0;
    free_ticks := 0;
  end;
end;

-- Phase counter reaches the round period; past the front end's last round it
-- runs freely, since a hold by an old copy may wait longer than the model's horizon
rule "timer ticks"
  cur < CUR_MAX & (cur < fe_next + timer_drift | fe_next = FE_MAX)
==>
begin
  cur := cur + 1;
  if free_ticks < SLIP_GAP & fe_next < FE_MAX then free_ticks := free_ticks + 1; end;
  if coast_ticks < COAST_TICKS then coast_ticks := coast_ticks + 1; end;
  timer_changed();
end;

-- Drift slips the phase by one round
ruleset up: boolean do
  rule "drift slips"
    free_ticks = SLIP_GAP
    & (up -> timer_drift < MAX_DRIFT) & (!up -> timer_drift > -MAX_DRIFT)
  ==>
  begin
    cover "drift slips" true;
    if up then timer_drift := timer_drift + 1;
    else timer_drift := timer_drift - 1; end;
    free_ticks := 0;
  end;
end;

-- Deliver a packet in any order
ruleset i: net_index_t do
  rule "link delivers a packet"
    !isundefined(net[i].crc_good)
  ==>
  var packet: packet_t;
  begin
    packet := net[i];
    undefine net[i];
    receive(packet);
  end;
end;

-- Front end serves the oldest replay request
ruleset fault: fault_t do
  rule "front end replays"
    replay_count > 0
    & fault != SEND_DELAYED
    & (replay_queue[0].round >= fe_next -> fault = SEND_GOOD)
    & faults + fault_cost(fault) <= MAX_FAULTS
    & net_used() + packets_of(fault) <= NET_SLOTS
  ==>
  var entry: request_t;
  begin
    entry := replay_queue[0];
    if !live(entry.tile, entry.round) then error "request for a tile that is not live"; end;
    for k: queue_index_t do
      if k + 1 < replay_count then replay_queue[k] := replay_queue[k + 1]; end;
    end;
    replay_count := replay_count - 1;
    undefine replay_queue[replay_count];

    -- Ignore a request for a round not yet sent
    if entry.round >= fe_next then
      cover "request for a round not yet sent ignored" true;
    else
      send(entry.tile, entry.round, true, fault);
    end;
  end;
end;

-- Lose a replay request
rule "replay request lost"
  replay_count > 0 & faults < MAX_FAULTS
==>
begin
  faults := faults + 1;
  for k: queue_index_t do
    if k + 1 < replay_count then replay_queue[k] := replay_queue[k + 1]; end;
  end;
  replay_count := replay_count - 1;
  undefine replay_queue[replay_count];
end;

-- Commit releases the oldest resolved round
ruleset tile: tile_t do
  rule "window commit releases a round"
    release_base[tile] < ROUNDS
    & ring[tile][release_base[tile] % RING].state != SLOT_EMPTY
  ==>
  begin
    release_oldest(tile);
  end;
end;

-- Release an unallocated round
ruleset tile: tile_t do
  rule "skip a round that is not live"
    release_base[tile] < ROUNDS
    & !live(tile, release_base[tile])
  ==>
  begin
    release_oldest(tile);
  end;
end;

-- Stay in the final state
rule "stream finished"
  forall tile: tile_t do release_base[tile] = ROUNDS end
  & cur = CUR_MAX & net_used() = 0 & replay_count = 0
==>
begin
end;

invariant "received at most once and never also erased"
  forall tile: tile_t do forall round: round_t do
    !(received[tile][round] & erased[tile][round])
  end end;

invariant "no live round unresolved past its deadline"
  forall tile: tile_t do forall round: round_t do
    (live(tile, round) & round >= release_base[tile] & cur >= round + REPLAY_DEADLINE)
      -> (received[tile][round] | erased[tile][round])
  end end;

invariant "a resolved slot belongs to a round in the window of the ring"
  forall tile: tile_t do forall slot: slot_t do
    ring[tile][slot].state != SLOT_EMPTY
      -> (ring[tile][slot].owner % RING = slot
          & ring[tile][slot].owner >= release_base[tile]
          & ring[tile][slot].owner < release_base[tile] + RING)
  end end;

liveness "every live tile-round ends received or erased"
  forall tile: tile_t do forall round: round_t do
    !live(tile, round) | round < release_base[tile] | received[tile][round] | erased[tile][round]
  end end;

cover "round erased" exists tile: tile_t do exists round: round_t do erased[tile][round] end end;
