Architecture specification
==========================

Pescara-QEC decodes the syndrome stream of up to eight rotated surface-code
patches, one tile each, and keeps the Pauli frame of every patch. It runs on
one clock (``clk_i``, 480 MHz) with one active-low asynchronous reset
(``rst_ni``, released through ``psc_reset_sync``). A syndrome round lasts 480
cycles. Figures in this chapter are for distance 13 unless stated otherwise.
The lattice, the detector graphs and every decoding tie-break are fixed in the
chapter "Lattice and decoding rules", and this chapter refers to it rather than
repeating it.

Variants
--------

One RTL source builds both variants. You choose the variant with top-level
parameters.

.. list-table::
   :header-rows: 1

   * - parameter
     - variant A, orchestrator
     - variant B, memory
     - effect
   * - ``SURGERY_EN``
     - 1
     - 0
     - seam decoders, seam store, MERGE and SPLIT
   * - ``GRID_ROWS`` x ``GRID_COLS``
     - 2 x 4
     - 2 x 4
     - tile grid

In variant B, generate blocks remove the seam decoders, the seam store and the
merge state, and the command controller rejects MERGE and SPLIT with
``UNSUPPORTED``. ``MAX_DISTANCE`` is a package constant of 13 that sizes every
table. The formal proofs build a small configuration of the package, which
the section "Formal proofs" describes. The run-time distance of a tile is set by its ALLOC command and is odd
between 3 and 13.

Units
-----

The block has ten units. Each unit's modules carry the prefix ``psc_``.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - link receiver
     - ``psc_link_rx``
     - CRC-32 check, round tracking per tile, replay requests, erasure at the
       deadline, the current-round timer
   * - command and layout controller
     - ``psc_cmd_ctrl``
     - command checks against the projected tile state, timed command queues,
       the layout table with its shadow records
   * - detector builder
     - ``psc_det_build``
     - detector rows from the raw log, time boundaries, layer tags, raw
       parities for outcomes
   * - window store
     - ``psc_win_store``
     - one bank per tile with the raw ring and the detector ring, the seam
       store, SECDED, arbitration, scrubber
   * - adjacency generator
     - ``psc_adj_gen``
     - the six incident edges of a node with weights and commit, cut and carry
       flags, for any distance
   * - union-find engine
     - ``psc_uf_engine``
     - growth, union and cluster state of both graphs of a window
   * - peeling unit
     - ``psc_peel``
     - corrections of one graph, commit filtering, carry row, cut parity, seam
       crossings
   * - window scheduler
     - ``psc_win_sched``
     - window planning, readiness, dispatch, deadlines, restart, commit order
   * - frame and outcome unit
     - ``psc_frame_out``
     - frames, offsets, byproducts, outcomes, FENCE and result order
   * - health and CSR unit
     - ``psc_health_csr``
     - AXI4-Lite registers, counters, fault log, hold and untrusted control

A tile decoder (``psc_tile_decoder``) groups an engine, two peeling units (one
per graph) and the adjacency generators that they use. Variant A has eight tile
decoders, one bound to each tile, and two seam decoders shared by the merges.
Variant B has the eight tile decoders only.

Syndrome data flows from the link receiver into the raw ring, through the
builder into the detector ring, and from there through the decoders to the
frame unit and the result stream. Commands take the other path, from the
command controller into the layout table that the builder, the scheduler and
the frame unit read.

.. code-block:: text

     command in                                                syndrome in
         |                                                          |
         v                                                          v
    +----------+  layout  +-----------+   rows   +-----------+  raw  +---------+
    | cmd_ctrl |--------->| det_build |<-------->| win_store |<------| link_rx |--> replay out
    +----------+          +-----------+          +-----------+  rows +---------+
      |     |              ready |    | raw        |       ^
      |     | plans              v    | parities   | rows  | seam crossings
      |     |          +-----------+  |     +--------------------+
      |     +--------->| win_sched |--|---->| tile decoders (8)  |
      |                +-----------+  |jobs | seam decoders (2)  |
      |                               v     +--------------------+
      |   commands              +-----------+          |
      +------------------------>| frame_out |<---------+ commits, cut parities,
                                +-----------+            seam results
                                      |
                                      v
                                  result out

    psc_health_csr: csr port, counters and fault records of every unit,
    hold_logical_clock_o

Build status
------------

In this release all ten units are built and connected in ``psc_top`` in both
variants. Variant A adds merges and splits: the builder writes the seam words
and seam events, tile decoders decode tile windows during merges and XOR their
crossings into the seam store, the scheduler plans windows in spans that end
at every split and runs seam windows on the two seam decoders, and the frame
unit forms merge outcomes and folds split byproducts. The top-level tests
drive patches and merges through the ports and compare every result word and
every tile and seam commit record with the reference model.

Every row of the error table is built, the rebuilds of tile and seam windows
from the raw ring included. The known-issues list names what is weak or
untested. Every budget below that no test has measured is marked as an
estimate.

Top level
---------

``psc_top`` releases ``rst_ni`` through ``psc_reset_sync`` and resets every
unit from the synchronized reset. ``STATUS.INIT_DONE`` rises once the window
store has swept its banks and every tile decoder has swept its node tables and
offers its job port. The syndrome, command and result ports stay closed until
then.

The units meet at these interfaces, each a valid and ready handshake or a
pulse:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - record
     - meaning
   * - builder
     - scheduler
     - ``built_round_t``, one pulse per built round and tile
     - round, layer tag, the start of a patch with its distance
   * - builder
     - frame unit
     - ``raw_event_t``
     - ALLOC started (stabilizer products of round A), readout parity of
       round M with its erased flag
   * - builder
     - command controller
     - promote request and round
     - move the shadow record into the active record at the start of a round
   * - scheduler
     - tile decoder t
     - ``dec_job_t``, abort, ``dec_done_t``
     - one window in flight per tile
   * - tile decoder t
     - frame unit
     - ``commit_rec_t``
     - cut parities and the committed span of a window
   * - scheduler
     - frame unit
     - ``window_end_t``
     - a window that ended without a commit record (aborted)
   * - scheduler
     - builder
     - ``rebuild_req_t``, answered by a rebuilt pulse with a failed flag
     - rebuild the detector rows of a window's rounds from the raw ring
   * - builder, scheduler
     - link receiver
     - release points
     - the newest round that each no longer reads from the raw ring
   * - command controller
     - frame unit
     - result slot, checked command
     - the slot reserved for each command and its verdict

The builder reports the last round that it has built as its release point,
and the round before its next ALLOC round while a tile is free. The scheduler
reports two rounds before the first round of the tile's oldest window that has
not ended, because a rebuild reads the raw row before a window's first round.
The link receiver takes the older of the two.

Counter events of several sources, such as the ECC events of the eight banks,
the seam store and every RAM of the tile and seam decoders, pass through
``psc_event_merge``, which counts them and hands the health unit one event per
cycle, so none is lost. Fault records come from four sources
(scheduler, builder, frame unit and, later, the seam decoders), late flags from
the scheduler, and engine times from every tile decoder's done handshake. The
decoders' correction traces are taken and dropped at the top level. They exist
so that a testbench can compare corrections.

Window store
------------

Bank map
~~~~~~~~

Each tile owns one single-port bank of 2,048 words of 39 bits (32 data bits
and 7 SECDED check bits), which is the shape of one ASAP7 2048 x 39 SRAM
macro. The bank holds two rings of 64 slots. Slot s holds round r when
r[5:0] = s. Every row takes 16 words, so the bank address is the
concatenation {ring, slot, word} and the two rings fill the bank exactly.

.. list-table::
   :header-rows: 1

   * - address bits
     - field
     - values
   * - 10
     - ring
     - 0 raw ring, 1 detector ring
   * - 9:4
     - slot
     - round[5:0]
   * - 3:0
     - word
     - word of the row, 0 to 15

A valid bitmap per tile, held in flops, says which slots of the raw ring hold a
received or substituted round. A window needs its slots from the round before
its first layer until its hard deadline, and the link may write up to
``AHEAD_ROUNDS`` beyond the current round. The interface specification, section
Window deadlines, states the resulting limit, which comes to 61 of the 64 slots
at d = 13 with the reset values. After reset, a sweep writes every word of
every bank with zero data and correct check bits, and the syndrome port accepts
no packet until that sweep has finished.

Stride of 16 words
~~~~~~~~~~~~~~~~~~

A raw row needs 13 words and a detector row needs all 16. You could pack the
raw ring more tightly, but then every requester would have to multiply the
slot by the row length to form an address, on the critical path of every
access. With one stride of 16 for both rings, the address is the
concatenation of ring, slot and word, which is pure wiring. The price is three
unused words per raw row, 192 words per bank. The layer tag of a raw row also
gets a word of its own, so the builder can write it back without reading the
word first. This matters because the macros have no write mask.

Raw rows
~~~~~~~~

Word 0 of a raw row is the row header. Its low 16 bits hold the round's layer
tag (``layer_tag_t``), which the builder writes when it first builds the
round. The link receiver never writes word 0. Words 1 to 12 hold payload bits
0 to 383 of the packet in order, so word k holds payload bits 32k - 1 down to
32k - 32. Payload bits 384 to 415 are reserved and are not stored. Words 13
to 15 are unused.

.. list-table::
   :header-rows: 1

   * - payload field (bits)
     - SYNDROME row words
     - READOUT row words
   * - Z stabilizers (0 to 83)
     - 1 to 3
     -
   * - X stabilizers (84 to 167)
     - 3 to 6
     -
   * - data-qubit erasure flags (168 to 336)
     - 6 to 11
     -
   * - seam field (337 to 350)
     - 11
     -
   * - seam erasure flags (351 to 363)
     - 11 and 12
     -
   * - data readouts (0 to 168)
     -
     - 1 to 6
   * - readout erasure flags (169 to 337)
     -
     - 6 to 11

The interface specification defines each payload field bit by bit.

Detector rows
~~~~~~~~~~~~~

The builder writes all 16 words of a detector row. Detector bits use a stride
of one byte per plaquette row, so the bit of node (row, h) is found by bit
selection from the node address with no multiply.

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0
     - header: layer tag in bits 15:0, summary in bits 31:16 (bit k is 1 when
       word k is nonzero, bit 0 is 0)
   * - 1 to 4
     - Z-graph detectors, plaquette row ``row`` in word 1 + row / 4, byte
       row mod 4, bit h of that byte
   * - 5 to 8
     - X-graph detectors, same layout
   * - 9 to 14
     - data-qubit erasure flags of the round, qubit (i, j) at bit 13i + j of
       the 192-bit field (word 9 holds bits 31:0)
   * - 15
     - seam word of a round from S to E of a merge, zero in every other row:
       in the seam owner's rows the seam-stabilizer detectors of rounds
       S + 1 to E - 1 (zero in round S) or the raw seam readouts of round E
       in bits 13:0 and the seam erasure flags of the round in bits 26:14;
       in the rows of both tiles, bit 27 is the erasure flag of the tile's
       own qubit on the seam's boundary edge (chapter "Lattice and decoding
       rules", section Seam windows)

An erased round has every detector bit zero and the erased flag of its tag
set. A tile window reads word 15 only in the split round E of a merge, where
the seam readouts close its facing detectors for the root rank of peeling.
The seam decoders read it together with the facing plaquette rows of both
tiles.

Seam store
~~~~~~~~~~

Variant A adds one seam store of 256 words of 39 bits, indexed
{merge slot, round[5:0]}. It takes one 2,048 x 39 macro, because the platform
has no smaller macro of that width and 256 words of flops are past the
synthesis limit for one array. A word holds the artificial defects of one merged
round: the measured graph's seam nodes in bits 13:0, the facing nodes of the
west or north tile in bits 19:14 and those of the east or south tile in bits
25:20. Tile peeling XORs its seam crossings into these words by a read and a
write. Everything else that a seam window needs is in the tile banks and can
be rebuilt from the raw ring. The artificial defects cannot be rebuilt.

Arbitration
~~~~~~~~~~~

Each bank grants one access per cycle, to the pending request of the highest
priority:

#. link receiver writes;
#. builder reads and writes;
#. engine reads (the tile's own decoder, or the seam decoders at the seam
   store);
#. seam traffic (seam decoder reads of tile rows, the partner decoder's read
   of the seam owner's word 15 in round E, and the reads and writes of seam
   crossings at the seam store);
#. scrubber write-backs, then scrubber reads.

The initialization sweep after reset owns the bank until it ends, and a scrub
read starts only when no write-back is queued, so a write-back is never
overtaken by the next scrub read.

The link comes first because its packets arrive at a rate that the chip does
not control. The builder comes next because every window waits on its rows.
Engine reads are on the deadline path of every window. The scrubber has no
deadline and takes the idle cycles, which the budgets show are the large
majority.

The scrubber reads one word per bank every ``SCRUB_INTERVAL`` cycles (reset
value 64) and walks the whole bank in about 131,000 cycles. It writes back a
word with a single-bit error in corrected form. If a functional write reaches
the same word between the scrub read and the write-back, the write-back is
cancelled, so stale corrected data never overwrites new data. The scrubber
leaves an uncorrectable word alone and counts it. The functional reader that
next meets the word applies the recovery rule below.

Link and current round
----------------------

The link receiver checks the CRC of each four-beat packet before it writes
anything, then writes the payload as 12 words into the tile's raw ring. When
the current round reaches r + ``MISS_ROUNDS`` and tile-round r still has no
good packet, the receiver requests a replay. It repeats the request every
``RETRY_ROUNDS`` and erases the round at r + ``REPLAY_DEADLINE``. An erased
round stays erased, and a copy that arrives later is dropped.

The current round is a timer that advances every ``ROUND_PERIOD`` cycles.
It is anchored to the stream. When the first transmission of a good packet
for round r arrives, and r + 1 is later than the current round or equal to it
while the timer has not yet been anchored in that round, the timer takes the
value r + 1 and restarts its period. A free-running timer would drift against
the front end's clock until packets fell outside the receive window and every
round was erased. The interface specification, section Link protocol, states
the anchoring rule, and the Murphi model of the link checks it.

The receiver is built from these modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``psc_link_frame``
     - beat counting and framing, the beat register, the CRC and the queue of
       packet ends
   * - ``psc_link_check``
     - round expansion, live range, kind and receive window, the slot and
       release-point lookup that reserves a slot, and the verdict at the
       packet's end
   * - ``psc_link_buffer``
     - packet buffers and the raw ring writers
   * - ``psc_round_timer``
     - the current-round timer
   * - ``psc_link_replay``
     - the request drain and the replay queue, around the two modules below
   * - ``psc_link_slots``
     - slot states, release points, erasure pulses and the abort for a round
       beyond the ring
   * - ``psc_link_scan``
     - the scan after each round tick that forms the request and erasure
       masks of every tile

The scan starts four cycles after a tick, once the packets checked before the
boundary have reserved their slots, and erases its rounds and loads its
requests two cycles later. The drain then queues one request a cycle, lowest
tile first and oldest round first, and the erased rounds are counted at one a
cycle. Both find the next bit with ``psc_link_pick``, which searches each
tile's 64 slots in groups of 8 and keeps a register of the groups that hold a
bit, so no priority chain is longer than 8.

Commands and layout
-------------------

The command controller checks each command against the projected state of its
tiles, which is the state that every accepted command will leave. The rounds
of one tile's commands must increase. A two-tile command enters the timed
queues of both tiles in the same cycle or not at all. The layout table holds
one active record and one shadow record per tile, and the builder promotes the
shadow record when it starts the round that the record names. A layout change
therefore takes effect exactly at a round boundary of the data.

The link receiver needs the live rounds of each tile before the builder
reaches them, because the packets of a new patch can arrive while the builder
still waits for the last round of the old one. The layout table therefore
gives it, for every tile, the range of the patch that the builder is in and the
ALLOC and MEASURE rounds of the queued commands, as up to two later ranges
(interface specification, section Live rounds). The receiver checks a packet's
round against every range in parallel, and the replay logic forms its request
and erasure masks from all of them.

A command whose round is not after the current round plus ``CMD_LEAD``
(reset value 4) is rejected with ``PAST_ROUND``. A tile's last accepted
command round takes part in the check only while the current round has not yet
passed it. Rounds compare modulo 2^24, so a stale round of a tile left idle for
more than 2^23 rounds (about 8.4 s) would otherwise look like a future round
and cause valid commands to be rejected.

The projected state of a tile is held in registers: live and distance, the
open merge (partner, E), the last closed merge (partner, E) and the last
command round with a flag that says whether it still takes part in the
check. The check reads the state of both named tiles in its first stage and
compares the command's round with E of each open merge in its second. A
MERGE or MEASURE whose round is after that E closes the merge, and an
accepted one writes the close into both tiles of the merge, which leaves it
as their last closed merge and E as the last command round of the partner
that the command does not name. A SPLIT closes the merge in the same way.
A MERGE of the same pair at E + 1 is rejected with ``TILE_BUSY``, found
from the merge that it closes or from the last closed merge. A sweep that
visits one tile per cycle retires the last command round once the current
round has reached it, and forgets an open or closed merge whose E lies 2^21
to 5 x 2^21 rounds behind the current round, clearing both tiles of an
open merge together. Only commands that are rejected anyway see the
difference: a merge that ended so long ago is closed by any MERGE or MEASURE
that can still be accepted, and a round E + 1 that far back is past.

The layout table sets the seam readout basis of a merge's record when the
MERGE is promoted, from the tiles' geometry (Z for vertical neighbours, X
for horizontal ones), because that is the only basis a SPLIT may name and a
merge may end without one.

Builder and layout timing
-------------------------

The builder handles each tile's rounds strictly in order. It starts round r
once the raw slot is valid or erased, reads the 12 payload words, forms the
detectors and writes the detector row and the raw header. The detector of round
r is raw(r) XOR raw(r - 1), except at these time boundaries:

.. list-table::
   :header-rows: 1

   * - event
     - measured or deterministic type
     - other type
   * - ALLOC at A in basis B
     - type B compares raw(A) with the basis value
     - no detector at A, bottom boundary at A + 1
   * - MERGE at S
     - seam stabilizers have no detector at S, outcome cut below S + 1
     - facing stabilizers continue across S
   * - SPLIT at E
     - seam stabilizers end at E - 1 with a top boundary
     - facing stabilizers written as plain detectors at E; the seam decoder
       closes them with the seam readouts
   * - MEASURE at M in basis B
     - type B closed at M with the data readouts
     - ends at M - 1 with a top boundary
   * - erased round r
     - all detector bits zero, timelike edges that touch r weigh zero
     - same

The builder keeps the last good raw row of each tile in its own state, so it
never reads raw(r - 1) back. It uses that row in place of an erased round and
writes it into the erased round's raw slot, so a later rebuild finds the same
data. For an erased ALLOC round, the deterministic type takes its basis value.

When the builder first builds a round, it writes the round's layer tag into
word 0 of the raw row. A rebuild after an uncorrectable word reads the tag back
and does not need the layout table, which may already hold later records. A
rebuild reads the raw row before the window's first round to restore the last
good row.

Each lane has a rebuild unit of its own, which takes one request of the
scheduler at a time, {first round, layers, distance, first window of a patch},
and answers it with one pulse, marked failed or not. It reads payload words 1
to 12 of the raw row before the first round and takes them as the last good
row and the last good seam field. The first window of a patch has no such row
and compares its first round with the basis value, as the first build did.
For each round of the window it then reads the raw header and the 12 payload
words and writes the detector words 1 to 15 and the detector header, with the
rules of the first build, taken from the tag instead of the layout records:

* the erased flag zeroes every detector, erasure and seam bit, and the last
  good row stays;
* an absent flag zeroes that graph's detectors, and the READOUT flag closes
  the stabilizers with the data readouts;
* the seam fields give word 15: in the seam owner's rows the seam detectors
  against the last good seam field, which restarts at S, or the seam readouts
  at E, and the seam erasure flags; in both tiles' rows the erasure flag of
  the qubit on the seam's boundary edge;
* the window's distance gives the masks.

A rebuild gives no built pulse, so the seam store claims no word again. It
never reads the layout table and changes no record. It writes the raw row
only for a round that it erases, and the raw tag only for a round whose tag
it derives again.

A raw word that reads uncorrectable during a rebuild erases the round as the
first build would: the rebuild writes the last good row into the raw slot
and the tag with the erased flag into word 0, logs ``FAULT_LOG_UNCORRECTABLE``
and builds the rest of the window from the last good row. A lost raw header
is replaced by the detector header of the same round, which the rebuild then
reads as a fourteenth word. A round that was already erased gets its fill
words again without a second record. When both headers of a round are lost,
the rebuild knows the round from its slot and takes the layout from the rounds
before and after it, as the interface specification states in section Rebuilt
windows. It derives the tag of round A when the round after it has a read
header and is not M. It derives the tag of any later round when the round
before it has a read header and no absent graph, and either that round's TOP
flag announces M and no merge is open on either side, or the round after has
a read header and is not M. Where those rounds do not fix the layout, the
rebuild stops before it writes the round, lets its reads and events drain and
answers failed, so the window is aborted instead of decoded with a guessed
layout. The builder's checker asserts that such a rebuild writes nothing more
and answers failed.
The tags and raw events of a newly erased round, and the reference that
replaces a lost row before the window, follow the same section. The rebuild
sends its events through the builder's event port and holds its next row
until they are taken.

A rebuild never writes over a newer round. A slot of round r can hold round
r + 64 once the lane has started that round, or once the link has claimed the
raw slot for it, which it does only after its release point has reached r.
The rebuild therefore stops when the lane's newest round (the round that it
builds, else the last one built) is r + 64 or later, or when the link's
release point has reached r and the link holds the slot or has erased it. It
checks this once the row's reads are back and again before it shows each
write to the bank. A stopped rebuild drops the write, lets its reads in
flight return and its events go out, and answers failed. A write that it has
shown keeps the bank port until taken, so the lane cannot write in between.
A raw-ring write is shown only in a cycle in which the bank's ready to the
builder is asserted, so the bank takes it in the cycle of its last check.
That ready is low only while the link writes the bank or the initialization
sweep runs, and it never depends on the builder's request. The link
therefore cannot claim or write the slot between the check and the write.
A tile window's rebuild never stops at a reused slot, because the scheduler
holds its release point two rounds before the window's first round until the
rebuild answers, also past a retired window, and the lane and the link wait
for that point. It can still fail at a lost header pair of unknown layout.
The builder's checker asserts that no rebuild write lands on a slot that the
lane has written for a newer round, or on a raw slot that the link may have
claimed.

The rebuild unit sits between the lane and the bank. The lane's requests go
first, so a normal build keeps its rate: the only delay is one access when a
rebuild request that a link write held back is still waiting. The rebuild
takes the cycles that the lane leaves free, and read responses return to
their requester in request order. At the bank a rebuild has the builder's
priority, so seam reads of that bank wait behind it; the tile's own decoder
runs its clear pass meanwhile. A rebuild of a 32-layer window makes
33 x 13 reads and 32 x 16 writes, about 1,000 cycles with the port free, and
it may run over several rounds while the lane is busy.

The builder also sends raw parities to the frame unit as events
{tile, round, kind, parity}:

* the product of each graph's stabilizers at the allocation round A, or at
  the first later round of the patch that is not erased;
* the product of the seam stabilizers at S;
* the seam readout parity at E, which is the readout of seam qubit 0, the
  qubit where the seam meets the logical of the split basis (the north row
  for an X readout, the west column for a Z readout);
* the parity of the logical's data readouts at M.

An event of an erased round carries the erased flag and a parity of 0, and the
frame unit treats the readout outcome of such a round as untrusted.

The allocation event always names round A. When round A is erased, the lane
holds the event and sends it with the first round of the patch that arrives
intact, whose products the bottom boundary of the other type then corrects
(chapter "Lattice and decoding rules", section Offsets). A lane that reaches
the patch's first merge start or its readout round with the event still held
sends it there with the erased flag, ahead of that round's own event.

Each tile has a builder lane of its own, so the eight tiles build in parallel.
A lane waits until the raw slot of its next round is Valid or Erased and the
link receiver's release point shows that the slot can no longer hold the round
64 earlier. It then pulses the promote request with the round and issues the
12 payload reads back to back. The layout table answers two cycles later, and
the active record then describes the round. Writes start in the cycle of the
last read response, in this order: for an erased round the 12 fill words of the
raw row, then the layer tag into word 0 of the raw row, the detector words 1 to
15 and the detector header last, whose summary bits need the words before it.
The lane pulses the built round to the scheduler in the cycle after the header
is taken. With the bank free this takes 34 cycles from the slot turning Valid
(12 reads, 4 cycles of read latency, 17 writes and the pulse), against the 40
of the reaction-time budget. An erased round adds its 12 fill writes.

The TOP flag of round M - 1 is known when that round is promoted, because the
MEASURE is then the shadow record of the tile. ``CMD_LEAD`` keeps every
command's round ahead of the rounds that the builder may already have started
(interface specification, section Command lead). A lane sets no TOP or BOTTOM
flag on a layer that is absent in that graph.

Windows and scheduling
----------------------

Tile decoder i serves only tile i. A tile window has a commit region of c
rounds followed by a buffer of d rounds and spans at most 32 layers. Normally
c = d. The scheduler plans windows so that a commit region ends exactly at
every split round E. The window that ends at E gets a full commit region of at
least d rounds where the gap to the previous split allows, and the earlier
windows take up the remainder, each with c between ceil(d / 2) and 32 - d (7
to 19 at d = 13). Split and readout rounds are known early enough for this
because of ``CMD_LEAD`` and the merge length.

A buffer never reaches past the tile's readout round M. The window whose
buffer would do so becomes the final window, commits every round through M and
has no buffer and no minimum length. The last layer of any other window has an
open top boundary.

A window is ready once the builder has built its last layer. The scheduler
dispatches it to the tile's decoder, which decodes both graphs at once. The
windows of one tile decode strictly in order, because each applies the carry
row of the one before.

Deadlines are counted from the round of the window's last layer, in rounds of
the current-round timer, so a window that never becomes ready still times out.

.. list-table::
   :header-rows: 1

   * - deadline (CSR ``DEADLINES``)
     - reset value
     - action
   * - ``SOFT_DEADLINE``
     - d rounds
     - the window is late, ``hold_logical_clock_o`` is asserted until no
       window is late
   * - ``HARD_DEADLINE``
     - the larger of 2d and ``REPLAY_DEADLINE`` + 2 rounds
     - the window is aborted

An aborted window commits nothing and clears the carry row. The tile's frame
is marked untrusted and a ``FAULT_WINDOW_ABORT`` record is logged. Its rounds
still count as committed, so every tile-round commits exactly once and in
order. If the link receiver needs a raw slot that a pending window still
holds, it aborts that tile's oldest window rather than overwrite the slot.

The scheduler keeps the windows of each tile in a queue of 32 entries, each
with its own deadline compare, because a window of a later patch with a
smaller distance can fall due before an older window. A window is added to the
queue when its last layer has been built, and at the latest in the round after
its last layer, whether or not its rounds have arrived. From then on it turns
late and is aborted at its own rounds, whatever the windows ahead of it wait
for and whichever patch they belong to. The tile decoder takes the oldest
window only once the builder has built its last layer. The ring occupancy rule
bounds the queue: the link receiver never lets the built rounds run more than
62 rounds past the oldest window's first round, under the rule the oldest
window reaches its hard deadline before the current round gets that far, and
the first rounds of one tile's windows lie at least two rounds apart.

A window whose readout round is not known stays in the plan until the builder
has built past its span or the current round has passed its last layer,
because a readout round inside its span would make it the final window. Once
the current round has passed its last layer the window is settled: the
scheduler knows the readout round of every queued MEASURE, and a MEASURE that
is still to come names a round after the current round plus ``CMD_LEAD``, so
no readout round can fall into its span any more.

The planned window has a deadline compare of its own. The first window of a
patch is planned from the accepted ALLOC command, with the round A and the
distance that it names, and not from the built round A. A window whose first
rounds wait until they are erased is therefore late and aborted at the same
rounds as any other window, although the builder has not started it. Behind
the planned patch, a tile holds one further patch and queues up to two more
accepted ALLOCs, more than the layout table's four queued commands per tile
can name.

The commit rule of the planned window takes two cycles. The first registers
the distances from the window's first round to the next split, the readout
round and the built rounds, and the second picks the case of the rule and
tests for the final window. After every change of the plan or of the next
split, the window's last layer, its deadline compare and its push therefore
wait three cycles, and a decision from the built rounds follows them two
cycles late. A window whose plan and next split hold through the boundary
that passes its last layer is pushed two cycles after that boundary. A
readout round or a split learned in the cycles just before the boundary
delays the push by up to three cycles.

The readout rounds come from the layout table, which gives the scheduler the
ALLOC and readout rounds of each tile's active patch, of its open or first
queued patch and of the patches queued behind the first queued MEASURE, the
ranges that the link receiver also takes. The scheduler matches them to the
planned and the held patch by the ALLOC round, so a readout round of the
patch that the builder is still in hides no MEASURE of a later patch. The
READOUT tag of the built round gives the same round again.

No window behind the planned one needs a compare of its own. The planned
window's last layer is not before the current round, and every window behind
it, in its own patch or a later one, ends later still, so none of them can be
late. A planned window whose last layer the current round has just passed can
be late at that boundary when ``SOFT_DEADLINE`` is one round, and its late
flag passes to its queue entry with the push, so ``hold_logical_clock_o``
does not drop in between. Each tile takes the current round through a flop of
its own, which keeps the timer's fan-out out of the deadline compares, and
raises its late flag from the compare of the same cycle, so the flop adds no
cycle to the rise of ``hold_logical_clock_o``.

The scheduler offers a job only when the tile decoder was ready in the cycle
before, and keeps it offered until it is taken. A window in flight at its hard
deadline is aborted in the decoder, which then runs its clear pass (section
Engine; a whole-table sweep of 4,096 cycles only when the touched list or the
upset notes overflowed). A window whose hard deadline passes before it is
dispatched, or that the link receiver aborts before then, is ended by the
scheduler alone, so one slow window does not make every later window pay for
a clear pass. The decoder
must still start the next window from a zero carry row, so the next job of the
tile carries the ``clear_carry`` flag of ``dec_job_t``.

The release point that the scheduler reports is A - 1 while the first window
of a patch is pending, two rounds before the first round of the oldest pending
window after that, and the builder's point when the tile has no pending
window. It never moves back.

A tile window whose decoder reports ``DEC_ROW_UNCORRECTABLE`` stays at the
head of the tile's queue. The scheduler logs ``FAULT_RING_UNCORRECTABLE`` with
the window's first round, counts a ``WINDOW_RESTART`` and, in the next cycle,
asks the tile's builder lane to rebuild the rows of every round of the window
from the raw ring. Until the rebuild answers, the tile gets no job and its
release point holds. The same job is then dispatched again without
``clear_carry``, because the decoder released nothing. The window keeps its
soft and hard deadlines. One that passes its hard deadline during the rebuild
is ended by the scheduler alone, as a window that was never dispatched, and
the tile's next job still waits for the rebuild to end. A rebuild of a tile
window fails only at a lost header pair whose layout the rounds around it do
not fix (section Builder and layout timing). A failed answer ends the window
in the same way, with ``FAULT_WINDOW_ABORT``, if it is still the oldest window
of the tile.

The tile scheduler's rebuild request waits for the tile's rebuild port, which
it shares with the seam scheduler. The port takes one request at a time and,
when both wait, alternates between them, so a request waits for at most one
rebuild of the other side. The answer goes back to the side that asked.

Merges and seam windows
-----------------------

Variant A tracks a merge in one of four merge slots from its first round S to
its split round E, and the slot is free again at E + 1. The merge also enters
a seam job queue of eight entries by round S, and stays there until its last
seam window has ended. Four merges can therefore split at E and four new ones
start at E + 1 while the old seam windows still wait. The merge after the next
one in a slot starts at E + d + 2 at the earliest, and eight entries hold
every merge only while each merge's last seam window ends before then. A final
seam window's L can be as late as E + 2d - 1, so back-to-back merges on every
slot at the largest distances can leave a new merge waiting for an entry, and
its seam deadlines then start only when an entry frees (see the known
issues).

A seam window covers the merged rounds of both seam graphs, which the seam
decoder decodes at once. It is ready when both tiles have built and committed
its rounds through its last layer, which for a merge of d rounds means through
E. Both are needed because a tile window that passes its hard deadline counts
its rounds as committed also while the builder still waits for a lost round
before them. A longer merge gets sliding seam windows with the same commit
and buffer rule. A seam decoder takes the seam-region bits from the two tiles'
detector rows and the artificial defects from the seam store. Its deadlines
count from a round L found on both tiles: on each, the tile window whose
commit region holds the seam window's last layer, and L is the later of those
two windows' last layers (interface specification, section Window deadlines).

The seam scheduler knows every seam window of a merge from the accepted MERGE,
as the tile scheduler knows the tile windows from the accepted ALLOC. It
queues S, the length and the distance of every accepted MERGE for its owner,
the lower tile of the merge, and makes the entry when the owner has built S
or the current round reaches or passes S, whichever comes first, with E as S
plus the length. The build comes first when the owner's packets lead the
current round, so that the seam windows of a leading stream are decoded as
early as before, and the current round comes first when the owner's builder
waits for a lost round. A builder leads the current round by at most
``AHEAD_ROUNDS`` + 1 rounds, so an entry is never made earlier than that
before S. The distance is that of the owner's
last accepted ALLOC, because a MERGE is accepted only on two live tiles and
after every queued command of both. The partner follows from the two tiles,
and the merge slot is that of the pair's tile of odd row plus column, as in
the command check. The deadlines of a merge's seam windows therefore run from
their own L whatever either tile's builder waits for, and only readiness and
dispatch wait for built rows. A MERGE waits in the owner's queue while it is
in the timed queue, or after the layout table has promoted it and before the
owner has built S, so at most one more than the four commands of a timed
queue wait, and the queue holds eight. Tile 7 owns no merge and has no queue.

The seam scheduler finds the tile windows by asking the tile schedulers for
the window whose commit region holds a given round. It asks one question per
cycle, in turn for two windows of each seam job queue entry, and asks again
all the time. A tile keeps the first round, commit length and last layer of
its last 32 queued windows, also after they have left the queue, and answers
two cycles later. Those 32 windows reach back past every round that a seam
window can still need before the link replaces its rows. A tile queues each of
its windows 2 cycles after the boundary that passes the window's last layer,
or up to 5 after a readout round or split learned just before that boundary,
so a tile that does not find the window has not passed that last layer more
than 5 cycles before, and the seam window is not late. The entry then keeps
the answer that it has and asks again in its next turn, 16 cycles later. The
question leaves the seam scheduler from a flop. With a ``SOFT_DEADLINE`` of 1,
a seam window can turn late at the boundary that passes the last layer of its
later tile window, and it then raises its own late flag up to 25 cycles after
that boundary. Hold stays up meanwhile, because that tile window is late from
the same boundary, unless it has committed, and then it was queued and found
before.

Each entry tracks the deadlines of two windows of its merge: the current
window and the front window, which is the first window after the current one
that is not yet known to be late. L does not decrease from one seam window of
a merge to the next, so every window between the two is late, and the entry
keeps their number. When the front window turns late, it is counted in
``WINDOW_LATE`` and the front moves on to the next window of the merge, whose
lookups start afresh. When the merge moves on to a window behind the front,
that window takes over with its late flag set and is looked up again for its
hard deadline. When it moves on to the front window, the front's lookups and
late flag become the current window's, and the deadline compare starts from
them in the same cycle, so a window that turns late at the boundary of the
advance still raises hold in time. Hold therefore does not fall between two
windows of a merge. A window ends, by a commit or an abort, only once both
tiles have answered for the front window since it last moved, so that the late
flag of the window that takes over is known. This wait takes at most 24
cycles, and the new lookups of a window behind the front 25. A window in a
seam decoder is aborted at once at its hard deadline, and the decoder holds
its done through the wait.

Any free seam decoder takes the oldest waiting seam window of any merge. The
seam job queue entry keeps the merge's carry row, one bit per seam node and
graph, in flops without ECC like the tile decoders' carry rows, and the job
brings it along. The seam decoder starts every job from a zero carry row of
its own (``clear_carry`` is set), and its row reader XORs the job's carry row
into layer 0 of the virtual rows. When the window ends, the entry takes the
decoder's new carry row, which the decoder holds until the scheduler takes its
done record, or a zero row after an abort. A restart keeps the entry's carry
row. The windows of one merge still decode in order, because each takes the
carry of the one before, so at most one window of a merge is in a seam decoder
at a time.

The seam decoder's row reader builds one virtual row per layer. For each layer
it reads both tiles' row headers and the seam store word, and then only those
of the two seam words and two facing words that the headers' summary bits mark
as nonzero, so a layer usually costs three reads instead of seven. It keeps
what the header reads found for up to eight layers, so they run ahead of the
row being built, and a layer's word reads follow as soon as its headers are in. A word that its header marks as
zero reads as zero, and an uncorrectable header or store word marks the
virtual row uncorrectable as before. The reader keeps the kind and layer of
each of its eight reads in flight, because the responses of the two kinds
interleave.

A seam decoder takes its next job once its decoder has released the last
window's commit record, without waiting for the clear pass of the node tables
to end. It holds the job until the decoder is idle and meanwhile fetches the
job's rows, which the decoder no longer reads for the window that it clears.
After an abort or a restart, which release no commit record, it waits for the
decoder to be idle as before.

A seam decoder that reads an uncorrectable word reports
``DEC_ROW_UNCORRECTABLE``, and its row reader tells the scheduler whether the
word came from the owner's rows, the partner's rows or the seam store. For a
tile word, the seam scheduler logs ``FAULT_RING_UNCORRECTABLE``, counts a
``WINDOW_RESTART`` and asks the rebuild port of each tile whose word was
uncorrectable to rebuild the rows of the seam window's rounds. The request
names the seam window's first round, layers and distance, and is never the
first window of a patch. The seam decoder clears its node tables meanwhile, as
after any window. Once every rebuild has answered, the same job is dispatched
again with its carry unchanged, because the decoder released nothing. The
window keeps its soft and hard deadlines. A rebuild that answers failed,
because it stopped before a slot that may hold the round 64 later or at a lost
header pair of unknown layout, aborts the window with ``FAULT_SEAM_ABORT``, as
the ring rule below would. While a tile's
rebuild port
serves a seam window, no seam window that reads that tile is dispatched, so
no seam decoder reads rows that are being written.

An uncorrectable seam store word cannot be rebuilt, because the store holds
the only copy of the crossings, so that window is aborted with
``FAULT_SEAM_ABORT``. A window that is fewer than 4 rounds from the round at
which the ring rule below aborts it is aborted in the same way instead of
rebuilt, and so is a window whose rebuild request has not been granted by
then. The rebuild rewrites the ring rows of the window's rounds, which the
builder soon takes for the rounds 64 later. The reader can have read a layer
ahead of the row that failed, so a window may rebuild a tile whose bad word
the decoder had not yet reached.

The rows of a seam window stay intact until the rows of its first round + 64
replace them, because both the tile rings and the seam store are indexed by
round[5:0]. A seam window that has not finished before then is aborted with
``FAULT_SEAM_ABORT`` and both tiles' frames are marked untrusted. The first
build of a merged round by either tile claims its seam store word, which then
reads as zero until the first crossing writes it. The store decides a claim in
one cycle and writes the word's state in the next. Reads and crossings wait
while a claim is pending, so none of them meets the word in between. An
assertion checks that no write reaches the seam rows of a
merge whose seam windows have been retired.

Tile windows treat an edge into the seam region as a boundary edge. A
committed correction on it becomes an artificial defect on the seam node.
Facing edges of the measured graph at layer S end on the outcome cut instead,
because the seam has no node there, and their committed parity goes to the
frame unit. The window that ends at E also commits the timelike edges between
its first buffer layer E + 1 and the seam region. Each such edge raises both
a seam artificial defect and a carry defect, because no later tile window may
still change a seam row.

A seam decoder releases a commit record of the tile decoder's format, and the
seam scheduler reads three results from it by the merge's measured graph:

.. list-table::
   :header-rows: 1

   * - result
     - commit record field
   * - outcome-cut parity
     - ``offset_parity`` of the measured graph
   * - byproduct parity
     - ``cut_parity`` of the other graph
   * - closure flip parity of the chain nodes with even k'
     - ``cut_high`` of the other graph
   * - closure flip parity of the chain nodes with odd k'
     - ``cut_high_late`` of the other graph

A seam window has no tile cut, so its peeling units count in the two high cut
fields every committed spacelike flip (UL, UR, DL or DR) on the side of each
chain node that it touches: a seam-qubit edge between two chain nodes on both
sides, a boundary edge only on its own node's. The measured graph's high cut
fields hold the same count over seam nodes and are not read. The scheduler
passes the results on to the frame unit in ``seam_result_t`` as
``outcome_cut``, ``byproduct`` and ``closure`` (even k' in bit 0, odd k' in bit
1), all 0 for an aborted window.

Decode core
-----------

Tile decoder ports
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``sched_dec_job_valid_i``, ``sched_dec_job_ready_o``,
       ``sched_dec_job_i``
     - in, out, in
     - ``dec_job_t``
     - window to decode, ready only when idle and no clear pass is running
   * - ``sched_dec_abort_i``
     - in
     -
     - abort at the hard deadline, honoured until the release step
   * - ``dec_store_req_valid_o``, ``store_dec_req_ready_i``,
       ``dec_store_req_o``
     - out, in, out
     - ``row_req_t``
     - detector row word read {slot, word}
   * - ``store_dec_rsp_valid_i``, ``store_dec_rsp_i``
     - in, in
     - ``row_rsp_t``
     - read data in request order, latency of one cycle or more, at most
       eight reads outstanding
   * - ``dec_sched_done_valid_o``, ``sched_dec_done_ready_i``
     - out, in
     - ``dec_done_t``
     - status and engine cycles of each graph
   * - ``dec_commit_valid_o``, ``commit_dec_ready_i``
     - out, in
     - ``commit_rec_t``
     - commit record, only for status ``DEC_OK``
   * - ``dec_trace_valid_o``, ``trace_dec_ready_i``
     - out, in
     - ``correction_t``
     - committed flipped edges of the attempt, for checking
   * - ``dec_carry_o``
     - out
     - ``carry_row_t``
     - carry row that the next job will apply
   * - ``dec_ecc_corrected_o``, ``dec_ecc_uncorrectable_o``
     - out, out
     - ``logic [DEC_ECC_SOURCES-1:0]``
     - one pulse per read that needed a correction or found an uncorrectable
       word, one bit per source (below), so that events of one cycle are all
       seen

Engine
~~~~~~

The engine decodes the X and Z graphs of a window at the same time. It keeps
one node table per graph of 4,096 words of 32 data bits with SECDED, behind
``psc_ram_sp``. Interleaving the two graphs in one pipeline also fills the
bubbles of its read-after-write hazards. A window spans at most 32 x 14 x 6 =
2,688 nodes per graph, so a node address {layer, plaquette row, h} of 12 bits
indexes the table directly.

The engine reads the header of each layer first and then only the words that
the summary bits mark as nonzero. It XORs the carry row into layer 0, grows
zero-weight edges during initialization and then runs the synchronous
half-edge growth of "Lattice and decoding rules", section Growth, with union by
size and path compression. Work lists hold the boundary nodes of odd
clusters, so no growth step scans the table. When growth of a graph ends, the
engine passes that graph's defects in ascending address order to its peeling
unit.

.. list-table::
   :header-rows: 1

   * - node word field (``node_word_t``)
     - bits
     - meaning
   * - ``link``
     - 12
     - parent address, or the cluster size at a root
   * - ``is_root``
     - 1
     - the word is a root
   * - ``defect``
     - 1
     - detector bit with the carry applied, later the working parity of
       peeling
   * - ``parity``
     - 1
     - cluster parity, valid at a root
   * - ``boundary``
     - 1
     - the cluster reached a boundary, valid at a root
   * - ``growth``
     - 6 x 2
     - growth of each edge that this node owns, 0 to 2 half-edges
   * - ``parent_edge``
     - 3
     - edge to the parent in the peeling tree, 7 for none
   * - ``visited``
     - 1
     - the node is in a peeling tree

Union by size bounds every parent chain at 12 links (``MAX_CHAIN``), since a
chain of k links needs a cluster of 2^k nodes and a table holds 4,096; the
engine checker asserts the bound on every find. A find follows parent links
from its start node to the root. Each node that it visits, but for the root,
is held with its word in one of four side-write entries (``SIDE_DEPTH``) and,
once the find reaches the root, written back with its link pointing at the
root; a node that points at the root already is not written. If a union then
links that root under another before the entry is written, the entry points
at the new root. Side writes take only the table cycles that no stage-3 write,
direct access or issued read uses, so compression costs the engine no cycle.
A find that meets full entries leaves the rest of its path as it is, which is
lost work only: any ancestor is a valid link.

The union unit keeps two unions in flight. It issues the finds of the next
fused edge while the union before still waits for its roots or for the
issue of its link operations, decides the unions in edge order and issues
their link operations in the same order. The finds of a union may read roots
before the writes of the union just before it, never before those of an older
one, because a union's finds wait until the slot of the union two before has
issued its links. Before it decides, the unit corrects both roots with the
decision before: a root that became the child is replaced by the parent with
its new size, parity and boundary, a parent that still shows its old size
takes the new values, and a root that the decision before attached to a
boundary gets the boundary flag. Both tests fail on a word read after those
writes, so the correction never applies twice. Decisions, odd-cluster counts
and list pushes are the same as with one union at a time. Later edges of a
record start their find at the root of the record's last decided union.

The tables carry no epoch tags and nothing depends on their reset contents.
During a decode the engine appends the address of every word that it writes
for the first time to a touched list, but for words of the layers that the
clear pass sweeps whole. After peeling, a clear pass rewrites exactly those
words to the clean word, which stands for an untouched node (a root of size
one with no parent edge, not visited, no defect), and then
every word of each swept layer that took a word without an entry, 128 a
layer. Peeling cannot do this on its own, because half-grown edges at the rim
of a cluster and defect-free clusters of erased edges lie outside the trees
that it walks. Last, the pass rewrites
the words that the upset notes name (below). After reset and after a window
whose list overflowed, the engine sweeps the whole table instead, one word per
cycle. The engine accepts no job until the clear pass or the sweep is done.
Each write of the pass or the sweep is registered before it reaches the
table port, so it lands one cycle after the pass chooses it. The last write
lands in the cycle that ends the pass, so the pass takes no longer, and a
write still in its register at a stop is dropped, because the pass after the
restart writes that word again.

The touched list stores two 12-bit entries a word under one SECDED code of 24
data bits and 6 check bits. The clear pass corrects a single-bit error of a
word and counts it. A word that it finds uncorrectable could name any node
word, so the pass writes nothing for either of its entries and turns into the
whole-table sweep from its first word, which is always safe.

Every read of a node table word that needed a correction or found an
uncorrectable word, by the engine or for the peeling unit, also notes the
word's address, once, in one of four upset notes per graph; a fifth distinct
word marks the notes overflowed. The notes and the touched list empty when a
job starts.

Clear rule after a stop: a decode that ends with ``DEC_TABLE_UNCORRECTABLE``
or ``DEC_ROW_UNCORRECTABLE`` or is aborted stops both graphs wherever they
are, flushes the pipeline, the union unit, the work queues and the side-write
entries, and then runs the same clear pass as a decode that ends normally:
touched list, swept layers, upset notes. It sweeps the whole table only when
the touched list or the upset notes overflowed. This leaves no stale or
upset word, because:

- every word that the decode changed is on the touched list or in a swept
  layer. A stage-3 write in the cycle of the stop still reaches the table and
  its entry still reaches the list; the writes behind it are flushed before
  they reach the table. A union stopped between its two link writes, or with
  one root written and the other not, leaves only listed words. A side write
  (compression or write-back) writes only a word that the decode had already
  changed or its unchanged value, and none is issued in or after the cycle
  of the stop. Peeling writes only words that growth wrote, and a peel
  request taken in the cycle of the stop is such a write;
- an uncorrectable word stays uncorrectable until it is written, and the
  operation that read it writes nothing, so it is off the list when it was
  clean before. Its note rewrites it. A read in flight at the stop is noted
  although the flush drops its operation;
- the flush drops the write-back of a corrected word. A listed word is
  rewritten anyway; an unlisted one holds the clean word under its upset,
  and its note rewrites it;
- no read follows the cycle of the stop, and a note is taken two cycles after
  its read, so the notes are complete before the clear pass reaches them.
  The engine checker asserts that no table is read outside growth, peeling
  and the scrubber between decodes. A scrub read in flight at a stop of a
  graph that had already finished its clear pass is noted like any other
  read, and its note rewrites the word;
- a graph that was already in its clear pass when the other graph stopped
  starts the pass again from its first entry.

A layer is swept only when it took a write without an entry, so a decode
stopped before growth, such as one that found an uncorrectable row word,
clears nothing but its notes. Upset words beyond the fourth at the end of a
normal decode need no sweep: each corrected word there has taken its
write-back or stays correctable, as below, and an uncorrectable one has
stopped the decode.

The clear pass writes one word a cycle. In the decoder testbench at p = 1 %
the time from the done record of a stopped decode to the next job ready fell
from 4,094 to 4,103 cycles (the sweep) to 1 to 15 cycles at d = 3, 3 to 40 at
d = 5 and 7 to 155 at d = 9; at d = 13 and p = 0.5 % an abort of a window with
an erased round took 470 cycles, 384 of them for its three swept layers. An
abort after more upset words than notes still sweeps, 4,099 cycles.

Size rule of the touched list: an erased round gives every timelike edge of
its layer zero weight, so its layer and the two layers next to it fill
completely (3 x 84 nodes per graph at d = 13). The clear pass sweeps these
layers whole and the list takes none of their words. The list's 315 entries
(``TOUCHED_DEPTH``) hold the words that growth from defects and heralded
erasures writes elsewhere: at d = 13 and p = 0.1 % a graph listed at most 105
words over 1,000 windows without erased rounds and 84 in the windows with one
erased round; at p = 0.5 % with 1 % heralded erasures 295. A window of more,
seen at p = 1 %, sweeps the whole table.

Every read of a node table word, by the engine or for the peeling unit, goes
through one SECDED decoder per table. An operation that writes the word
anyway stores the corrected value with its own change. Any other corrected
word takes a side-write entry and is written back, unchanged, like a
compression write. While such a word waits, the engine issues no new union or
phase operation and the peeling unit's requests wait, so only link hops and
the clear pass can delay it, and a growth step does not end while it waits. A
node of a find whose read was corrected is written even when it points at the
root already.

Hazard rule of side writes: an entry holds the newest value of its word at the
time of its read, and any write that reaches the same word later drops the
entry, because that write already stored a fresh code word and may have
changed the word. Stage-3 writes in the two cycles after the read show as a
forwarding match, peel and clear writes are compared with the address, and a
held entry is dropped on the next write of its address. A flush empties the
entries; the clear pass that follows rewrites each word whose write-back
this drops through its upset note, or sweeps the table. A read that finds
an entry of the same address waiting takes no second entry; with every entry
full, a corrected word is not written back, stays correctable and is reported
again at its next read.

Words that no window touches are read only by the scrubber. While a graph is
idle (no job, no clear pass or sweep), its scrubber reads one word of its
table every ``TABLE_SCRUB_INTERVAL`` idle cycles (64, a constant of
``psc_uf_pkg``) through the direct access port of the pipeline, in ascending
address order, so it walks a table of 4,096 words in 262,144 idle cycles,
about 0.55 ms at 480 MHz when the tile decoder is idle. The walk is slower
in proportion to the time the decoder is busy, and stands still while jobs
run back to back. The read's ECC event arrives two cycles after the read.
An idle table holds only clean words, so a word read with a correction or
found uncorrectable is rewritten in that cycle with the clean word; this
direct write also cancels the pipeline's own write-back of the corrected
word under the hazard rule above. The graph reports itself not ready from
the read to the rewrite, three cycles, so a job that arrives waits at most
for the scrub access in flight and a job never starts under it. The
scrubber takes no table cycle of a decode and changes no decoded result.
The engine checker asserts that no job starts within two cycles of a scrub
read, and that every write between decodes stores the word the table held.

The decoder reports ECC events on ``dec_ecc_corrected_o`` and
``dec_ecc_uncorrectable_o``, one bit per source, registered: a read that needed
a correction or found an uncorrectable word raises one pulse, also when a
flush discards the operation. Scrub reads report on the node table's
sources like any other read. A word read twice before its write-back counts
twice. The work queues, which are read once per word, report corrected words
but do not write them back, and neither do the detector words and the touched
list (section Memories of the tile decoder).

.. list-table::
   :header-rows: 1

   * - source bits (``psc_uf_pkg``)
     - RAM
   * - ``ECC_SOURCE_TABLE`` + graph
     - node table
   * - ``ECC_SOURCE_LIST`` + graph
     - list queue of the work lists
   * - ``ECC_SOURCE_PARKED`` + graph
     - parked queue
   * - ``ECC_SOURCE_DEFECTS`` + graph
     - detector words
   * - ``ECC_SOURCE_TOUCHED`` + graph
     - touched list
   * - ``ECC_SOURCE_PEEL`` + graph
     - peeling unit's own RAMs

Graph 0 is Z and graph 1 is X. ``psc_top`` merges the sources of every tile
decoder into the health unit's ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE``
counters together with the window store banks.

Peeling
~~~~~~~

Each graph has its own peeling unit, which starts as soon as growth of that
graph ends. It builds and walks the canonical trees of "Lattice and decoding
rules", section Peeling, using the ``visited``, ``parent_edge`` and ``defect``
fields, and keeps the edges that the section Commit rules commits. It reports
the carry bits, the cut parity and, once merges exist, the seam crossings and
the facing-edge parity at layer S. Seam decoders add the outcome-cut parity,
the byproduct parity and the closure flip parities.

The unit has three stages: the search (defect stream, node-table reads and
marks, the pop pipeline and the boundary edge of the lowest rank), the reverse walk
(queue reads from the tail, toggles of parent entries, the flipped edges and
the staged results) and the queue. The search and the walk share one
adjacency generator. A flop of its own, kept equal to the walk state, selects
the generator's node, and the layer tags below and above the node are looked
up in copies of the tag array rotated by one layer, so the three lookups take
the node's layer as their select directly. ``psc_peel`` holds the search control and the node-table
port, ``psc_peel_pop`` the pop pipeline and the rank of boundary edges,
``psc_peel_walk`` the walk and ``psc_peel_queue`` the queue.

The search keeps the grown boundary edge of the lowest rank {class, node,
edge} that it has met, as "Lattice and decoding rules", section Tile windows
during a merge, defines the classes. A spacelike seam edge of the graph that
the layer's merge does not measure gets class 0 when the facing detector of
its far node is set and class 2 when it is clear. Every other boundary edge
gets class 1, and seam decoders give every edge class 1. The pop stage
registers the six facing detectors of the popped node's layer, so the next
stage only selects one bit per edge before the compare.

The row reader of the tile decoder keeps the facing detectors of each layer
from the detector words that it reads anyway, because the tile window drops
those nodes from its graph. In the split round E it XORs the seam readouts
k' and k' + 1 into each facing node of chain index k'. The seam owner takes
them from word 15 of its own row. A partner decoder reads the owner's word 15
through the seam traffic port of the owner's bank after its detector words,
one read per split round in the window. The owner is the west neighbour of a
partner merged on its west edge and the north neighbour of one merged on its
north edge. The reader skips the closure in a round erased in the tile's own
stream, and an owner's split round that was erased holds a zero word 15.

The breadth-first queue holds one entry per node of the tree being built, in
a RAM of 4,096 words of 39 bits, two 2,048-word macros per graph. An entry is
32 bits and is stored as a SECDED (39,32) code word like every other state
RAM:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - parity
     - 1
     - the node's defect XOR the toggles it received from its children
   * - layer
     - 5
     - node layer
   * - place
     - 9
     - row, half-column and parent edge as one mixed-radix number,
       (row x 6 + h) x 6 + edge, below 14 x 6 x 6 = 504
   * - growth
     - 5
     - growth-full bits of the node's edges other than the parent edge, whose
       edge is full by construction and is never read
   * - parent index
     - 12
     - queue index of the parent entry

The root is always entry 0. Its parent edge (none, or the boundary edge of a
rebuilt tree) and its six growth bits stay in registers, and a read of entry
0 takes them from there.

The queue cannot use one macro: a search pass queues every node of its
cluster once, and a cluster can span the whole graph of a window. At d = 13 a
window of a static patch has 26 layers of 84 nodes per graph, 2,184 entries,
more than 2,048; the 32 layers that a window may have give 2,688.

Every word read from the queue is checked. A single-bit error is corrected in
the read data and reported as one pulse on ``peel_ecc_corrected_o``; an
uncorrectable word ends the peel with an uncorrectable status, as a node-table
word does, and the window decodes again (``DEC_TABLE_UNCORRECTABLE``); it is
reported on ``peel_ecc_uncorrectable_o``. A corrected word is not written
back: each entry is written once per search pass, read once by the pop and
once by the walk, and is dead once the walk has passed it, because the next
pass writes the queue again from entry 0. A toggle of a parent entry writes
back the word it read with a fixed mask applied, the code bits that the parity
bit covers, so a corrected error stays in the word until the walk reads it.
Two upsets of one entry within one pass are needed to restart a window.

Release of results
~~~~~~~~~~~~~~~~~~

Every result of a window is staged inside the tile decoder: the cut parities,
the new carry row and, once merges exist, the seam crossings and facing-edge
parities. The decoder releases them together, as the commit record and the
carry row update, only after both graphs have finished peeling and every node
word and detector word of the window was read without an uncorrectable error.
A restart or abort before that point discards the staged results and releases
nothing. A window that decodes again after a restart therefore never applies
a crossing or a cut parity twice.

.. list-table::
   :header-rows: 1

   * - status (``dec_status_e``)
     - cause
     - what follows
   * - ``DEC_OK``
     - window decoded
     - commit record and carry row released
   * - ``DEC_TABLE_UNCORRECTABLE``
     - uncorrectable node table, peeling queue or detector word
     - clear pass, carry row kept, same job dispatched again
   * - ``DEC_ROW_UNCORRECTABLE``
     - uncorrectable detector row word
     - clear pass, carry row kept; the builder rebuilds the window's rows and
       the same job is dispatched again
   * - ``DEC_ABORTED``
     - hard deadline
     - clear pass, carry row cleared

Memories of the tile decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every RAM of the tile decoder sits behind ``psc_ram_sp``, which places it on
an ASAP7 macro when the design is built with ``PSC_ASAP7_MACROS`` and keeps a
model of flip-flops otherwise. The wrapper takes a 39-bit array whose depth is
a multiple of 2,048 words onto ``fakeram7_2048x39`` macros, and an array of up
to 256 words of up to 32 bits onto one ``fakeram7_256x32``, and an array of up
to 128 words of 33 to 64 bits onto one ``fakeram7_128x64``. Unused words and
bits of a macro stay unconnected. Every other array stays in flip-flops.

.. list-table::
   :header-rows: 1

   * - array, per graph
     - words x bits
     - placed on
   * - node table
     - 4,096 x 39
     - two ``fakeram7_2048x39``
   * - peeling queue
     - 4,096 x 39
     - two ``fakeram7_2048x39``
   * - detector words (``psc_uf_defects``)
     - 128 x 39
     - one ``fakeram7_128x64``
   * - touched list, two entries a word
     - 158 x 30
     - one ``fakeram7_256x32``
   * - list queue and parked queue of the work lists
     - 2,048 x 39 each
     - one ``fakeram7_2048x39`` each

Both small arrays see one access a cycle, a read or a write, and take their
read data in the cycle after the read, which is all that the macros offer. At
the slow corner the read data of either macro arrive 218 ps after the clock
and its inputs need 50 ps of setup, so both fit the 2,083 ps cycle with room
for the SECDED logic around them. ``fakeram7_128x64`` has the area of
``fakeram7_256x32`` (343.985 um2).

Each detector word is stored with its 7 check bits, the (39,32) code of the
node tables. The defect stream decodes a word as it loads it. A corrected word
is counted and streamed as corrected. An uncorrectable word is counted, emits
no defect and stops the decode with ``DEC_TABLE_UNCORRECTABLE``, in growth or
in peeling, so the window restarts from the rows of the window store as after
an uncorrectable node table word. The stream reads each nonzero word twice in
a window, once for growth and once for peeling, and writes no corrected word
back, so one upset is counted up to twice.

The touched list keeps two 12-bit entries and their 6 check bits in one word
of 30 bits. Every append writes the word of its entry: an odd entry is written
together with the even one before it, which a register holds, so the RAM holds
the whole list at any time. The clear pass reads a word for each even entry
and registers the decoded pair. It writes the node word of the even entry in
the cycle after that and of the odd entry in the next, so it still writes one
node word a cycle, and the decoder stays off the node table's address path.
An uncorrectable pair turns the pass into the whole-table sweep. With 256 words
the macro could hold 512 entries at no extra area; the list stays at 315
entries.

Neither array needs a scrubber. The defect stream reads only the words whose
nonzero flag the row reader set in the current window, and the flags clear
when a job starts, so every word that it reads was written in the same
window. The clear pass reads only the words of entries below the list's count,
which also restarts at zero with each job, so every word that it reads was
written since the job started. An upset can therefore live in a read word for
one window at most, and a word that holds an older upset is rewritten before
it is read again.

``make synth-unit`` synthesizes the tile decoder alone with the settings of
``make synth`` (slow corner, 480 MHz, ideal clock, before repair). It gave
these figures, the first row on the decoder with the detector words and the
touched list in flip-flops and the last with both arrays under SECDED.

.. list-table::
   :header-rows: 1

   * - tile decoder
     - cells (registers)
     - cell area
     - ``fakeram7_256x32``
     - worst slack
   * - both arrays in flip-flops
     - 113,049 (26,372)
     - 56,792 um2
     - 0
     - -177 ps
   * - detector words on macros
     - 90,784 (20,425)
     - 54,229 um2
     - 2
     - +75 ps
   * - both arrays on macros
     - 60,368 (12,055)
     - 50,485 um2
     - 4
     - +99 ps
   * - both arrays with SECDED
     - 61,298 (12,089)
     - 50,595 um2
     - 2, and 2 ``fakeram7_128x64``
     - +27 ps

With SECDED, the paths from either macro through its decoder to the registers
have more than 800 ps of slack, and so have the paths through the encoders
into the macros. The worst paths are the peeling unit's path from the queue's
bank select into the pop stage, which is unchanged and had 99 ps before, and
the clear pass's path from the list count to the side-write register of the
pipeline (+27 ps each). The clear pass's writes and the side-write port were
registered after these runs (known issues, Timing at 480 MHz, gives the later
figures).

Frames and outcomes
-------------------

The frame unit keeps, for each tile, the X and Z frame bits, one offset bit
per graph, an untrusted flag, the committed-through round and a list of pending
splits. It takes cut parities and commit records from the tile decoders, raw
parities from the builder and results from the seam decoders, each through a
valid and ready handshake, and never drops one.

The unit is built in three stages around the merge unit
(``psc_frame_merge``):

* ``psc_frame_intake`` registers the commit records, window ends and raw
  events, parks the events and holds the records (``psc_frame_hold``) that
  cannot take effect yet, and keeps each tile's patch state, readout and
  committed-through round.
* ``psc_frame_state`` keeps the frame bits, offsets and untrusted flags and
  forms the frame terms that the merge unit samples.
* ``psc_frame_outcome`` forms the readout outcomes and fault records, the
  words of checked commands, and holds the result FIFO
  (``psc_result_queue``).

The frame bit that a graph's cut parity updates refers to the logical on the
tile's west column (Z graph) or north row (X graph). The same logical on the
east column or south row differs from it by the product of all of that
graph's stabilizers. For the graph that the allocation basis fixes, that
product is known and the offset bit is zero. For the other graph the product
is random, and the offset bit holds its raw value at the allocation round A
corrected by the committed flips of that graph's bottom time-boundary edges at
A + 1. A merge on a tile's east or south edge uses the frame bit XOR the offset
bit, and a merge on its west or north edge uses the frame bit alone.

The results are formed as follows:

* A merge outcome is the raw seam product at S XOR the seam window's
  outcome-cut parity XOR the committed facing-edge parity of both tiles at
  layer S XOR the frame bit of each tile that the measured graph's cut parity
  updates (with the offset bit where the tile merges on its east or south
  edge), sampled before layer S.
* A split byproduct is the seam readout parity XOR the seam window's byproduct
  parity. It is folded into the seam owner's frame as of round E: its Z and
  south Z frame bits after a ZZ merge, its X and east X frame bits after an XX
  merge.
* A split's closure parity of each tile is the XOR of the seam readouts of
  round E at the tile's chain nodes and the closure flip parity of those nodes
  from the seam windows. It is added to the tile's offset bit of the merge's
  other graph, the X graph after a ZZ merge and the Z graph after an XX merge,
  together with the byproduct.
* A readout outcome is the readout parity XOR the tile's frame after its final
  window.

Each tile keeps every split whose byproduct is still pending together with its
round E. A frame sample for a merge at S, or a readout outcome at M, waits only
for the pending splits of that tile with E before S or M. Later splits do not
hold it back, so back-to-back merges never wait on each other's byproducts. A
seam window that is aborted still returns its result, marked untrusted, so its
pending entry always resolves.

A merge ends at E = S + L whether or not its SPLIT is accepted, and the
merge's direction fixes the seam readout basis that the SPLIT would name, so
the merge unit folds a byproduct once the seam readouts of round E, the
merge's last seam window and the owner's frame sample are in, without waiting
for the command. The fold also waits until the merge's patch has started on
both tiles. A tile whose patch has not started holds the merge's records, and
its ALLOC would clear the closure parity that the fold adds to its offset. A
split counts as pending on both tiles from the moment the merge is closed
until it folds: the SPLIT closes it, or, without one, the
first accepted MERGE or MEASURE that names one of its tiles, which the command
controller accepts only with a round after E. That command, and every FENCE
of the merge's tiles checked after it, wait for the fold as they would after a
SPLIT, so its frame sample or readout outcome includes the byproduct and
closure parities. A merge that folds before it is closed is pending for
nothing, and a FENCE checked before the closing command waits for the merge's
OUTCOME but not for the fold. A SPLIT is always accepted before the builder
starts round E (section Command lead of the interface specification), so with
a SPLIT the fold, the waits and the outcome are as they would be if the fold
waited for it. The merge record, and with it the result slot of the merge's
OUTCOME, is freed once the outcome has been formed and the byproduct folded,
SPLIT or not.

The builder's split event carries the seam readout parities of the chain nodes
in the ``closure`` field of ``raw_event_t``: readouts 0 to d - 2 in bit 0 and 1
to d - 1 in bit 1, masked to d, and 0 for an erased round E. The merge unit
keeps for each merge the XOR of these and the ``closure`` fields of its seam
windows, by side of the chain, and clears both when a seam window is aborted.
When the split folds, it sends the owner's closure parity (bit 0 after a ZZ
merge, where the owner is the west tile, bit 1 after an XX merge, where it is
the north tile) and the partner's. Both take effect in the cycle of the fold. A
merge that waited for the split and has already sampled a tile that the fold
changes gets the change added to its value: the byproduct where its partner is
the seam owner, and, where its owner is a tile of the split, the byproduct and
the closure parity that the owner's east X or south Z frame bit and offset take.

An outcome that depends on lost data is reported as untrusted rather than as a
value marked good. If the readout round M is erased, the readout outcome
carries the untrusted flag and ``FAULT_READOUT_ERASED`` is logged. If the seam
owner's split round E is erased, the seam readouts are lost, so both tiles'
frames are marked untrusted and ``FAULT_SPLIT_ERASED`` is logged. Every outcome
of an untrusted tile carries the untrusted flag, and the flag clears only when
the tile is allocated again.

Every command reserves a slot in the result FIFO when it is taken from the
command port, and the command port stalls while no slot is free, so a result
is never dropped. The interface specification states the order of replies.

A tile can be allocated again in the round after its readout, while the final
window of the old patch still decodes, and it can complete further patches
before that window ends. The frame unit therefore takes every raw event from
the shared event port at once. An ALLOC or readout event that cannot take
effect yet is parked in its tile's park queue, in the order of arrival. The
oldest parked event takes effect as soon as it can: an ALLOC once the readout
outcome of the previous patch has been formed, a readout once the tile holds
no other. A FRAME reply in that gap still describes the old patch. A parked
event waits only for its own tile's outcome, or for the fault register, so one
tile's backlog never delays the events, windows or results of another.

Each park queue holds 64 events, and no register setting fills it. Apart
from an erased ALLOC that waits a few cycles for the fault register, a queue
holds only events of rounds from the readout round M of the tile's oldest
patch whose readout outcome has not been formed, because every earlier event
has taken effect. That outcome waits for the patch's final window and for the
last seam window of each pending split of the tile with E before M, and the
first round F of each of these windows lies at or before M. A tile window
holds the raw-ring slots from F - 1 on until it commits or is aborted, and
the link receiver aborts it rather than accept a round that reuses one of
them (interface specification, section Slot reuse), so no round after F + 62
is accepted while it runs. A seam window is aborted once the current round
reaches its ring limit, F + 63 - ``AHEAD_ROUNDS``, so its tiles accept no
round after F + 62 either. The builder therefore builds no round after M +
62 while the outcome waits, whatever the deadlines and ``AHEAD_ROUNDS`` are
set to. A tile sends at most one ALLOC or readout event a round, because a
patch's ALLOC and readout lie in different rounds and the next ALLOC follows
the readout, so at most 63 events, of rounds M to M + 62, are parked. The
outcome is formed a few cycles after the last of these windows ends, and the
queue releases one event a cycle. The event port therefore never waits for a
park queue, and the checker asserts that no event is pushed into a full one.

A parked entry keeps the low 8 bits of its round, and the queue extends the
head's round against the full round of its newest event. Every parked round
lies within 63 rounds of the newest, and the checker asserts that a pushed
round lies less than 128 rounds after the head's. An entry takes 14 bits and
a held flag, so the eight queues take about 7,900 flops, as many as the
32-entry queues of full rounds that they replace. A RAM behind the
``psc_ram_sp`` wrapper would be smaller, but a repeated event compares the
kind and round of every held entry at once, which a RAM cannot do in one
cycle.

An erased split round is kept in a fault record of its owner tile, which
holds the round until the fault register takes it, so the event port never
waits for the fault register either. The fault register is free again once
the health unit takes its record, which its fault log does within a few
cycles, because the log takes one record a cycle and only records of the
scheduler and the builder go ahead of the frame unit's. An owner's next split
round is at least two rounds later, and the checker asserts that its record
has been logged by then.

No record of a patch is applied before the patch's ALLOC, which would clear
it. A tile applies commit records and window ends at once only while its ALLOC
has been applied, its final window has not been taken and its hold is empty.
Every other record or window end of the tile belongs to a later patch, or
comes behind one that does, and goes into the tile's hold. The tile decoder
can then start its next window at once, and the seam windows that need the
tile's rounds can go on. The records and window ends of one tile reach the
frame unit in the order of their windows, because the scheduler retires a
window only after the decoder has handed over the record of the window before
it, so the hold keeps them in the order of arrival. The checker asserts that
order.

The hold is a queue of 32 entries behind an open fold. When the first rounds
of a patch are erased, the builder sends the allocation event only when it
builds the first round that arrived (chapter "Lattice and decoding rules",
section Offsets), and any number of windows can end before that, so plain
records are not kept one by one. A plain record, or an aborted window that
does not end its patch, is folded into the open fold, which keeps the XOR of
the cut, high cut and offset parities, the rounds of the newest window and an
untrusted flag. Only a record that holds a merge start, a final record or an
aborted final window takes an entry of the queue. Its parities before the merge
start take in the open fold, which then starts afresh. The frame and offset
updates are linear, so the entry gives the frame sample, frame and offset that
the folded records and the record give one after the other. An entry keeps
the low 8 bits of its first round, which the queue extends against its newest
entry as the park queue does, and takes 33 bits, so the eight queues take
about 8,400 flops.

Once the tile's patch has started, the hold is drained into the commit
register whenever that register is empty, the queue's head first and then the
open fold. A held record is then applied like any other. A merge start waits
for the merge unit's match and the frame is sampled then, a final record ends
the patch, and a record that took in an aborted window marks the frame
untrusted. Draining stops behind a final entry, so the records of each later
patch wait for their own ALLOC, and new records of the tile go into the hold
until it is empty. A FRAME reply during the drain describes the records
applied so far.

Entries are held only while the patch before theirs has not started, and
entries exist only once the tile's allocation event has been sent, which the
builder does when it builds S or M at the latest. The patch before then waits
for the readout outcome of the tile's oldest unformed patch, or for the fault
register, and while that outcome waits the builder builds no round after its
readout round M + 62 (see below). A patch takes at least two rounds, and each
merge of it at least four more, so at most 31 entries are ever held. A record
that needs an entry waits in the tile decoder while the queue is full, and an
aborted final window waits in the end register, but no register setting fills
the queue, and the checker asserts that no entry is pushed into a full one.

The allocation event names round A, and it carries the stabilizer products of
round A, or of the first later round that arrived when A is erased (chapter
"Lattice and decoding rules", section Offsets). The frame unit takes the
offset from these products and sets the committed-through round to A - 1. An
allocation event with its erased flag set carries no products. It then leaves
the offset at 0, marks the frame untrusted and logs ``FAULT_ALLOC_ERASED``
with the tile and A. Such an event always waits in the park queue until the
fault register is free. The lowest tile's erased split round goes first, then
the lowest tile's erased allocation, then the lowest tile's erased readout.

A raw event that a rebuild sends again replaces the earlier event of the same
tile, kind and round (interface specification, section Rebuilt windows). The
intake stage compares an ALLOC or readout event with the rounds of its tile's
park queue, its held readout and the allocation of its live patch, and
overwrites the erased flag and products of the one entry that matches instead
of parking or applying the event. Each park queue compares the kind and the
low 8 round bits of all of its held entries at once, 512 compares of 9 bits
over the eight queues. To avoid releasing an entry in the cycle that it is
overwritten, a park queue keeps its head in that cycle. The allocation of a
live patch keeps its round and erased flag in the intake stage, and the frame
stage keeps the products that went into the offset, so a replacement swaps the
old products for the new. An allocation replaced with the erased flag asks for
the fault register ahead of the parked allocations of its tile.

A merge record keeps the seam product, seam readout parity, closure readouts
and erased flags that it took from the owner's events at S and E, so a
repeated seam event swaps its values into the outcome, byproduct and closure
parities. The merge unit also tells the intake stage when a split event
repeats an erased one, so that the event logs no second record and does not
wait for the fault register. The bound checkers hold that every repeated
event, told by a round no later than the newest of its tile and kind, finds
its earlier one in exactly one place, that a first event never does, and
that the earlier event has not been formed, folded or applied twice.

A tile window that is aborted late can still meet the range S - 1 to E + 1 of
a merge whose record has retired (chapter "Lattice and decoding rules",
section Where rules meet). The merge unit therefore keeps, for each tile, the
rounds and the partner of the tile's last merge whose record has retired.
Records retire one a cycle, and only once the merge's patch has started on
both tiles (see below), so every earlier patch of either tile has formed its
readout outcome and every window of it has ended. A merge of a later patch
therefore never replaces the range that such a window needs. Of two merges of
a tile, the one with the later E is kept. The range is dropped when the tile
starts a patch whose allocation round lies after E, and only the partner's
mark is dropped when the partner does, so a late window never marks a later
patch of the partner. The checker asserts that a kept range is replaced only
by a later merge.

A merge can belong to a later patch of a tile than the live one, while the
earlier patch still waits for its readout outcome. A lost mark of such a
merge (an erased split round, an aborted seam window or a lost tile window)
is held in the merge record for that tile until the merge's patch has
started there, because it would otherwise fall on the earlier patch, and the
later patch's ALLOC would clear it. The merge unit counts each tile's
accepted MEASUREs whose readout outcome has not been formed. The command
controller accepts a tile's MERGE only after the MEASURE of every earlier
patch, and its own MEASURE only after it, so the count when the MERGE is
checked is the number of earlier patches that still wait. Each side of the
record takes that count and counts the tile's readout outcomes down. The
merge's patch has started on the tile once the count is zero and the tile is
live, and the next readout outcome of the tile is the patch's own. A mark
that comes after it is dropped for that tile, whose patch has ended, rather
than put on a later patch. A record retires only once its patch has started
on both tiles and no mark waits.

The result FIFO holds its 32 slot words in flops. Each slot records whether
its word is ready, and a FENCE slot records the outcome slots that it waits
for. A registered pick moves one ready word a cycle into an order FIFO of slot
indices, which also takes the word of the command being checked in the same
cycle, and the result port reads the word of the FIFO's head through a
register stage. A slot returns to the free pool one cycle after its word has
been transferred. Whether a FENCE waits is decided from two lists of tiles kept
apart from the slots: a register of the tiles with an outstanding outcome,
written in the cycle before, and the merge unit's tiles with an unfolded split,
gathered from its records alone. The checked command's tiles meet them in one
compare of eight bits, so no slot or record compare lies between the command
and the order FIFO.

Errors and recovery
-------------------

.. list-table::
   :header-rows: 1

   * - event
     - action
     - fault record or counter
   * - bad CRC, stray, late or duplicate packet
     - dropped, the replay path recovers the round
     - ``CNT_PKT_CRC``, ``CNT_PKT_STRAY``, ``CNT_PKT_LATE``,
       ``CNT_PKT_DUPLICATE``
   * - missing tile-round
     - replay requested and repeated, round erased at the deadline
     - ``CNT_REPLAY_REQUEST``, ``CNT_ROUND_ERASED``
   * - replay queue full
     - request dropped, the deadline still erases the round
     - ``CNT_REPLAY_DROP``
   * - heralded erasure
     - the qubit's edges in that round weigh zero in both graphs
     -
   * - single-bit SRAM error
     - corrected on read and by the scrubber
     - ``CNT_ECC_CORRECTED``
   * - uncorrectable raw ring word
     - the round is erased
     - ``FAULT_LOG_UNCORRECTABLE``
   * - uncorrectable detector ring word read by a tile decoder
     - rows of the window rebuilt from the raw ring, window decoded again
       under its own deadlines
     - ``FAULT_RING_UNCORRECTABLE``, ``CNT_WINDOW_RESTART``
   * - uncorrectable raw ring word read by a rebuild
     - the round is erased in the rebuilt rows and in the raw ring, also when
       both of its headers are lost
     - ``FAULT_LOG_UNCORRECTABLE``
   * - uncorrectable tile-bank detector word read by a seam decoder
     - rows of that tile, or of both tiles, rebuilt from the raw ring, seam
       window decoded again under its own deadlines; aborted instead, with
       both frames untrusted, if a rebuild stops before a slot that may hold
       the round 64 later, or if the window is fewer than 4 rounds from its
       abort for ring reuse before its rebuild starts
     - ``FAULT_RING_UNCORRECTABLE``, ``CNT_WINDOW_RESTART``; for the abort
       ``FAULT_SEAM_ABORT``, ``CNT_WINDOW_ABORT``
   * - uncorrectable node table, peeling queue or detector word of a decoder
     - touched words and noted upset words cleared, window decoded again
     - ``FAULT_ENGINE_UNCORRECTABLE``, ``CNT_WINDOW_RESTART``
   * - uncorrectable touched-list word
     - the clear pass sweeps the whole node table
     - ``CNT_ECC_UNCORRECTABLE``
   * - uncorrectable seam store word, or seam window unfinished when round
       S + 64 reuses its rows
     - seam window aborted, both frames untrusted
     - ``FAULT_SEAM_ABORT``
   * - window past ``SOFT_DEADLINE``
     - ``hold_logical_clock_o`` asserted
     - ``CNT_WINDOW_LATE``
   * - window past ``HARD_DEADLINE``
     - window aborted, carry row cleared, frame untrusted
     - ``FAULT_WINDOW_ABORT``, ``CNT_WINDOW_ABORT``
   * - readout round erased
     - readout outcome untrusted
     - ``FAULT_READOUT_ERASED``
   * - seam owner's split round erased
     - both frames untrusted
     - ``FAULT_SPLIT_ERASED``

The fault log is a FIFO of records {kind, tile, round} that software reads
through the CSR port. It has an overflow flag.

Formal proofs
-------------

Five properties are checked with SymbiYosys on a small configuration of the
package. Commit order, layout timing and frame updates are proved for every
cycle. The chain bound and the cluster parity of the union-find engine are not
proved: they are checked on the union stage for a bounded number of cycles
from any legal forest of four nodes, and on the whole engine from reset by a
check that does not finish. ``make formal`` runs every proof but the known
failing ones, prints each result as it ends and fails on any failed,
undecided or timed-out proof. ``make formal-NAME`` runs
one proof, and the logs and counterexample traces are kept under
``$(BUILD)/formal``. The proofs need ``sby``, ``yosys`` with ``read_slang``,
``yices-smt2`` and ``yosys-abc`` on the path.

Small configuration
~~~~~~~~~~~~~~~~~~~

The package takes its sizes from three macros, and every width follows from
them. Without the macros the package keeps the product sizes, so the product
build is unchanged.

.. list-table::
   :header-rows: 1

   * - macro
     - product
     - formal
     - sets
   * - ``PSC_NUM_TILES``
     - 8
     - 2
     - ``NUM_TILES``, ``TILE_W``
   * - ``PSC_MAX_DISTANCE``
     - 13
     - 3
     - ``MAX_DISTANCE``, ``ROW_W``, ``HCOL_W`` and the stabilizer fields
   * - ``PSC_MAX_LAYERS``
     - 32
     - 4
     - ``MAX_LAYERS``, ``LAYER_W``, ``LAYER_COUNT_W``

At distance 3 with four layers a node table holds 32 words, the work queues
16, the touched list 16 (a table of fewer than 630 nodes lists half of its
nodes) and the chain bound ``MAX_CHAIN`` is 5, one link per doubling of the
table. The small configuration leaves out tiles 2 to 7, every distance above
3, windows of more than four layers and the product sizes of the queues and
the touched list. The payload offsets of the syndrome packets also follow
``MAX_DISTANCE``, so the link receiver and the builder do not match the packet
format of the interface specification in it, and no proof uses them. The
round counters keep their 24 bits.

Properties
~~~~~~~~~~

Each proof instantiates one unit in a harness module (``dv/formal``) that
drives its inputs freely within the assumptions below. A checker module bound
into the unit holds the proof's assertions. Each assertion is a clocked
``assert property`` of one expression, which is the form that the synthesis
reader of the proofs takes. The same properties are concurrent assertions in
the units' own checkers, so every simulation test checks them too.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - engine and strength
     - make target
   * - every tile-round commits once and in order: a retired window that
       does not open a patch starts at the round after the last committed
       round
     - ``psc_sched_tile`` with two window slots
     - k-induction with yices, proved at depth 6
     - ``formal-commit``
   * - layout changes only at round boundaries: the active record that the
       builder reads changes only in the cycle that ends its promote, the
       promoted command was due at the requested round, and a promote is
       answered two cycles after its request
     - ``psc_layout_table``, both tiles
     - k-induction with yices, proved at depth 6
     - ``formal-layout``
   * - frame updates are neither lost nor duplicated: each commit record
       that the unit takes goes to the commit register or to the tile's hold,
       none is loaded over a record not yet applied, each hold keeps the cut
       parities of the records that it has taken and not given back, and
       each frame bit is the XOR of the cut parities of the records applied
       since the tile's ALLOC
     - ``psc_frame_out`` in variant B, both tiles
     - k-induction with yices, proved at depth 4
     - ``formal-frame``
   * - parent chains reach a root within ``MAX_CHAIN`` links, every root's
       size is its number of members, a node at depth h sits in a cluster of
       at least 2^h nodes, and the parity of every root is the XOR of its
       members' defects, whenever the union stage has settled
     - ``psc_uf_union`` and ``psc_uf_pipe`` on a node table that starts as
       any forest meeting these rules, with clusters among nodes 0 to 3
     - bounded model check with ABC ``bmc3`` to 20 cycles, about 3 minutes
     - ``formal-uf_union``
   * - parent chains reach a root within ``MAX_CHAIN`` links, and the
       parity of every root is the XOR of its members' defects, at the end
       of every growth step
     - ``psc_uf_engine``, both graphs
     - bounded model check with ABC ``bmc3`` from reset to 80 cycles, which
       does not finish (see below and the known issues)
     - ``formal-uf``

The commit, layout and frame proofs add lemmas to the bound checker so that
induction can start from any state that meets them: the queue contents follow
each other, the shadow record names the head entry, and the record held by the
frame unit's intake stage is the one that was loaded, and the held marks of a
hold queue follow its pointers. The frame checker is bound into
``psc_frame_out`` and reads the intake stage's takes, loads, hold pushes and
pops and open folds by hierarchical names, the applied record and the ALLOC at
the ports between the intake and state stages, and the frame bits at the
outputs of the state stage. A second checker, bound into each hold queue
(``psc_frame_hold``), holds the XOR of the cut parities of its held entries
to those pushed and not popped. The lemmas are proved with the property.

Assumptions
~~~~~~~~~~~

Every harness holds reset in the first cycle. The other assumptions restate
the protocol of the unit's neighbours, each of which the neighbour's own
checker asserts in simulation.

.. list-table::
   :header-rows: 1

   * - proof
     - assumption
     - reason
   * - commit
     - the decoder answers only a job that it holds
     - a tile decoder sends one done per job taken
   * - commit
     - the scheduler retires a window only when the tile offers it
     - the window scheduler grants a retire only on the tile's request
   * - layout
     - the builder keeps one promote in flight, with no request in the two
       cycles after one
     - the builder lane waits for the promote's done pulse
   * - layout
     - the controller pushes only ALLOC, MERGE, SPLIT and MEASURE, and only
       into a queue with room
     - the command checks queue only timed commands and reject a command
       whose queue is full
   * - frame
     - none beyond reset
     -
   * - uf_union
     - Fused records name at least one edge, carry boundary flags only on
       their edges, join nodes 0 to 3 only and are sent only while the fused
       buffer has room. The table starts as a legal forest in which every
       node from 4 up is a singleton.
     - The pipeline fuses only edges that it grew, and the graph control
       admits an operation only when its fused record will fit. The other
       nodes keep the counting within reach of the solver.
   * - uf
     - Jobs have distance 3, one to four layers and a commit region within
       the window. Row reads are answered in order, only after their request
       and without an uncorrectable word. The peel units neither read nor
       write the tables, and reset stays released after the first cycle.
     - The scheduler sends only such jobs, and the window store answers
       every read in order. Peeling comes after the growth steps that the
       check reads.

The frame proof leaves out variant A, whose merge unit folds split byproducts
and closure parities into the frames. The commit proof says nothing about the
first window of a patch, whose first round comes from the builder.

Union-find checks
~~~~~~~~~~~~~~~~~

The union stage check (``psc_formal_union``) drives fused records freely into
``psc_uf_union`` and issues link hops and union operations to
``psc_uf_pipe`` in the order that the graph control uses in a growth phase.
The node table is a register array that answers a read in the next cycle with
an encoded word. It starts as any forest that meets the four rules of the
property, and the rules are asserted for every node in every cycle in which
the union stage has settled, that is, when the union unit is idle, the
pipeline is empty and no pointer write is left. A settled state after a union
is first reached at cycle 17 (a cover run of 22 cycles), so the 20 cycles of
the check take in one union of two clusters of any legal shape with the path
compression of its finds, but not a fused record of several edges or a second
union. Clusters form among nodes 0 to 3 only, because the solver did not get
past 11 cycles in 5 minutes with eight nodes. With four nodes, 21 cycles took
about 5 minutes. A chain in four nodes has at most three links, so the chain
bound itself fails there only on a cycle or a link that leaves the nodes. The
size rule is what carries the bound to a larger table, where a chain of h
links needs a cluster of 2^h nodes.

The check is not an induction. Between two settled states a union writes the
table over several cycles while two unions are in flight and the decided one
corrects roots that a later find has read, so the forest rules do not hold in
every cycle. k-induction with yices at depth 24 fails with a counterexample to
induction, as expected without lemmas that tie the slots, the last decided
union and the pending pointer writes to the table. These lemmas have not been
written. ABC ``pdr`` on the same harness was undecided after 18 minutes.

The engine check follows, at the end of every growth step, the parent chain
of one node that the solver picks and the members of one root that it picks.
The first growth step of the first window ends 48 cycles after reset, behind
the sweep of both tables, and no trace of 59 cycles or fewer ends a growth
step after a union. The check did not get past 50 cycles within several
minutes, nor past 52 when narrowed to one fixed two-layer job, so it never
reaches a state with a joined cluster. ABC ``pdr`` on the same harness was
undecided after 15 minutes. It is listed as failing and stays out of ``make
formal`` (``FORMAL_KNOWN_FAILING``). In simulation the engine checker asserts
both properties on the product configuration at every step end
(``assert_chain_bound``, ``assert_cluster_parity``) and the chain bound on
every find (``assert_find_chain``).

Planted faults
~~~~~~~~~~~~~~

Each proof was run against a copy of the RTL with one deliberate test fault
per fault below, and each run failed with a counterexample in bounded mode: a
promote that ignores the head command's round (layout, 4 cycles), a plan that
skips one round between windows (commit, 6 cycles), a commit record that stays
valid after it is applied (frame, 7 cycles), a record taken over a held one
(frame, 6 cycles), a state stage that drops the applied record's cut parity
from the X frame (frame, 7 cycles), a union that drops the child's parity from
the new root (uf_union, 17 cycles) and a union that links the larger cluster
under the smaller (uf_union, 17 cycles, on the size rule). The engine check had
no planted fault, because it does not reach a state after a union.

Budgets at d = 13
-----------------

The engine and reaction figures are measured (README, Measured results); the
others are estimates.

A round lasts 480 cycles, and a bank serves one access per cycle.

.. list-table::
   :header-rows: 1

   * - requester at one tile bank
     - accesses per round (estimate)
     - basis
   * - link receiver
     - 12
     - payload words 1 to 12
   * - builder
     - 29
     - 12 raw reads, 1 tag write, 16 detector writes
   * - tile engine
     - 32 at most, about 5 on average
     - every round is read by two windows, 16 words each at most
   * - seam traffic
     - 9 at most per merged round, about 3 on average
     - headers, then only the seam, facing and erasure words that a header
       marks nonzero
   * - scrubber
     - 7.5
     - one read every 64 cycles
   * - total
     - 90 at most, 19 % of the bank
     -

A restart is a burst rather than a steady load. Rebuilding a 32-layer window
reads 33 raw rows of 13 words and writes 32 detector rows, 941 accesses. The
engine's clear pass runs meanwhile, after which the engine reads the window
again.

The syndrome link carries eight tiles of four beats each, 32 beats per round
out of 480, and a replay adds four beats.

.. list-table::
   :header-rows: 1

   * - quantity
     - figure
   * - tile window at d = 13
     - 26 layers, 2,184 nodes per graph
   * - window period
     - 13 rounds, 6,240 cycles
   * - engine time target, p99 per graph, dispatch to end of peeling
     - 3,000 cycles (requirement)
   * - engine occupancy at the target
     - 48 % of the window period, because the graphs decode at the same time
   * - row reads of one window
     - 416 words at most
   * - back-to-back merges every 14 rounds
     - one 27-layer window per 6,720 cycles

The reaction time runs from the packet for round E + d to the merge's OUTCOME
word. Each tile's decoder is free at that point, because its previous window
was ready at least d rounds, 6,240 cycles, earlier.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - link receiver, four beats, CRC and 12 writes
     - 20 (estimate)
   * - builder, round E + d
     - 40 (estimate)
   * - scheduler dispatch
     - 5 (estimate)
   * - the two tiles' windows that end at E, in parallel
     - 3,000 (engine target)
   * - seam window, about 80 row reads included
     - 600 (estimate)
   * - frame unit and result FIFO
     - 20 (estimate)
   * - total, against the requirement of 3,840
     - 3,685 (estimate)

The margin of about 150 cycles holds only while all four graphs of the two
tile windows finish within the engine target, so the top-level tests must
measure the reaction time and not infer it from engine times.
