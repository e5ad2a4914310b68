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
     - tile grid (formal runs use 1 x 2)

In variant B, generate blocks remove the seam decoders, the seam store and the
merge state, and the command controller rejects MERGE and SPLIT with
``UNSUPPORTED``. ``MAX_DISTANCE`` is a package constant of 13 that sizes every
table. The run-time distance of a tile is set by its ALLOC command and is odd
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

The recovery paths that need the builder to rebuild a window, and the rest of
the error table at the top level, are not built yet. The known-issues list
names each missing piece and each known fault of the merge rules. Every
budget below that no test has measured is marked as an estimate.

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
pass through ``psc_event_merge``, which counts them and hands the health unit
one event per cycle, so none is lost. Fault records come from four sources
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
set. Tile windows ignore word 15. The seam decoders read it together with the
facing plaquette rows of both tiles.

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
#. seam traffic (seam decoder reads of tile rows, and the reads and writes of
   seam crossings at the seam store);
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

Commands and layout
-------------------

The command controller checks each command against the projected state of its
tiles, which is the state that every accepted command will leave. The rounds
of one tile's commands must increase. A two-tile command enters the timed
queues of both tiles in the same cycle or not at all. The layout table holds
one active record and one shadow record per tile, and the builder promotes the
shadow record when it starts the round that the record names. A layout change
therefore takes effect exactly at a round boundary of the data.

A command whose round is not after the current round plus ``CMD_LEAD``
(reset value 4) is rejected with ``PAST_ROUND``. A tile's last accepted
command round takes part in the check only while the current round has not yet
passed it. Rounds compare modulo 2^24, so a stale round of a tile left idle for
more than 2^23 rounds (about 8.4 s) would otherwise look like a future round
and cause valid commands to be rejected.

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

The builder also sends raw parities to the frame unit as events
{tile, round, kind, parity}:

* the product of each graph's stabilizers at the allocation round A;
* the product of the seam stabilizers at S;
* the seam readout parity at E, which is the readout of seam qubit 0, the
  qubit where the seam meets the logical of the split basis (the north row
  for an X readout, the west column for a Z readout);
* the parity of the logical's data readouts at M.

An event of an erased round carries the erased flag and a parity of 0, and the
frame unit treats the readout outcome of such a round as untrusted.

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
smaller distance can fall due before an older window. The ring occupancy rule
bounds the queue: the link receiver never lets the built rounds run more than
62 rounds past the oldest window's first round, and the first rounds of one
tile's windows lie at least two rounds apart. A window is added to the queue
when its last layer has been built, and a window that could still be the final
one of its patch stays in the plan until its readout round is known.

The scheduler offers a job only when the tile decoder was ready in the cycle
before, and keeps it offered until it is taken. A window in flight at its hard
deadline is aborted in the decoder, which then sweeps its node tables for
4,096 cycles. A window whose hard deadline passes before it is dispatched, or
that the link receiver aborts before then, is ended by the scheduler alone, so
one slow window does not make every later window pay for a sweep. The decoder
must still start the next window from a zero carry row, so the next job of the
tile carries the ``clear_carry`` flag of ``dec_job_t``.

The release point that the scheduler reports is A - 1 while the first window
of a patch is pending, two rounds before the first round of the oldest pending
window after that, and the builder's point when the tile has no pending
window. It never moves back.

Merges and seam windows
-----------------------

Variant A tracks a merge in one of four merge slots from its first round S to
its split round E, and the slot is free again at E + 1. The merge also enters
a seam job queue of eight entries at S and stays there until its last seam
window has ended. Four merges can therefore split at E and four new ones start
at E + 1 while the old seam windows still wait.

A seam window covers the merged rounds of both seam graphs, which the seam
decoder decodes at once. It is ready when both tiles have committed through
its last layer, which for a merge of d rounds means through E. A longer merge
gets sliding seam windows with the same commit and buffer rule. A seam decoder
takes the seam-region bits from the two tiles' detector rows and the
artificial defects from the seam store. Its deadlines count from the last
layer of the later tile window that commits its last round.

The rows of a seam window stay intact until the rows of its first round + 64
replace them, because both the tile rings and the seam store are indexed by
round[5:0]. A seam window that has not finished before then is aborted with
``FAULT_SEAM_ABORT`` and both tiles' frames are marked untrusted. The first
build of a merged round by either tile claims its seam store word, which then
reads as zero until the first crossing writes it. An assertion checks that no write reaches the seam rows of a
merge whose seam windows have been retired.

Tile windows treat an edge into the seam region as a boundary edge. A
committed correction on it becomes an artificial defect on the seam node.
Facing edges of the measured graph at layer S end on the outcome cut instead,
because the seam has no node there, and their committed parity goes to the
frame unit. The window that ends at E also commits the timelike edges between
its first buffer layer E + 1 and the seam region. Each such edge raises both
a seam artificial defect and a carry defect, because no later tile window may
still change a seam row.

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
     - window to decode, ready only when idle and no table sweep is running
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

The tables carry no epoch tags and nothing depends on their reset contents.
During a decode the engine appends the address of every word that it writes
for the first time to a touched list. After peeling, a clear pass rewrites
exactly those words to the all-zero word, which stands for an untouched
node. Peeling cannot do this on its own, because half-grown edges at the rim
of a cluster and defect-free clusters of erased edges lie outside the trees
that it walks. After reset, and after an aborted
or restarted decode, the engine sweeps the whole table instead, one word per
cycle, and accepts no job until the sweep is done.

Peeling
~~~~~~~

Each graph has its own peeling unit, which starts as soon as growth of that
graph ends. It builds and walks the canonical trees of "Lattice and decoding
rules", section Peeling, using the ``visited``, ``parent_edge`` and ``defect``
fields, and keeps the edges that the section Commit rules commits. It reports
the carry bits, the cut parity and, once merges exist, the seam crossings and
the facing-edge parity at layer S. Seam decoders add the outcome-cut parity
and the byproduct parity.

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
     - uncorrectable node table word
     - table sweep, carry row kept, same job dispatched again
   * - ``DEC_ROW_UNCORRECTABLE``
     - uncorrectable detector row word
     - table sweep; the builder is to rebuild the window's rows and the same
       job is to run again, but until the rebuild is built the window ends as
       an aborted window
   * - ``DEC_ABORTED``
     - hard deadline
     - table sweep, carry row cleared

Frames and outcomes
-------------------

The frame unit keeps, for each tile, the X and Z frame bits, one offset bit
per graph, an untrusted flag, the committed-through round and a list of pending
splits. It takes cut parities and commit records from the tile decoders, raw
parities from the builder and results from the seam decoders, each through a
valid and ready handshake, and never drops one.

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
  parity. It is folded into the seam owner's frame as of round E.
* A readout outcome is the readout parity XOR the tile's frame after its final
  window.

Each tile keeps every split whose byproduct is still pending together with its
round E. A frame sample for a merge at S, or a readout outcome at M, waits only
for the pending splits of that tile with E before S or M. Later splits do not
hold it back, so back-to-back merges never wait on each other's byproducts. A
seam window that is aborted still returns its result, marked untrusted, so its
pending entry always resolves.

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
window of the old patch still decodes. The frame unit therefore takes every raw
event from the shared event port at once and keeps one pending ALLOC and one
pending readout per tile. It applies a pending ALLOC only after the readout
outcome of the previous patch has been formed, and until then it holds back the
commit records of the tile's new patch. A FRAME reply in that gap still
describes the old patch. Only a tile that runs a whole second patch ahead of
its outcome makes the event port wait.

The result FIFO holds its 32 slot words in flops. Each slot records whether
its word is ready, and a FENCE slot records the outcome slots that it waits
for. A registered pick moves one ready word a cycle into an order FIFO of slot
indices, which also takes the word of the command being checked in the same
cycle, and the result port reads the word of the FIFO's head through a
register stage. A slot returns to the free pool one cycle after its word has
been transferred.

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
   * - uncorrectable detector ring word
     - rows rebuilt from the raw ring, window decoded again (not built yet:
       the window is aborted)
     - ``FAULT_RING_UNCORRECTABLE``, ``CNT_WINDOW_RESTART``
   * - uncorrectable node table word
     - table swept, window decoded again
     - ``FAULT_ENGINE_UNCORRECTABLE``, ``CNT_WINDOW_RESTART``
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

Budgets at d = 13
-----------------

No budget in this section has been measured yet, because the units that carry
them are not built. Every figure is an estimate from the design above, except
the engine and reaction targets, which are the requirements' figures.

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
     - 9 at most per merged round
     - header, one facing word, six erasure words, seam field
   * - scrubber
     - 7.5
     - one read every 64 cycles
   * - total
     - 90 at most, 19 % of the bank
     -

A restart is a burst rather than a steady load. Rebuilding a 32-layer window
reads 33 raw rows of 13 words and writes 32 detector rows, 941 accesses. The
engine's table sweep takes 4,096 cycles, after which the engine reads the
window again.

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
   * - seam window, about 240 row reads included
     - 600 (estimate)
   * - frame unit and result FIFO
     - 20 (estimate)
   * - total, against the requirement of 3,840
     - 3,685 (estimate)

The margin of about 150 cycles holds only while all four graphs of the two
tile windows finish within the engine target, so the top-level tests must
measure the reaction time and not infer it from engine times.
