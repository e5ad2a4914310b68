Design review
=============

The architecture was reviewed before design work began, by reviewers who saw
only the requirements and the draft architecture. Each finding below is a
failing case that was worked through the draft step by step, and each one
changed the design. Findings R1 to R13 come from that first review. S1 to S6
come from a second review of the revised architecture. The architecture
specification describes every fix in its own section.

The last column names the test or run that covers the case. Where the unit is
not built yet, it names the directed test that the unit will get. Unit tests
run with ``make test`` and the Murphi models with ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Two neighbouring defects fuse in one growth step. Their other edges stay
       half-grown in words that peeling never visits, and defect-free erasure
       clusters are never peeled, so the next window starts with grown edges.
     - data corruption
     - A touched list records every word first written in a decode, and a
       clear pass rewrites exactly those words.
     - ``dv/tb/tb_tile_decoder.sv``, back-to-back windows of one tile
       (``make test``)
   * - R2
     - At the split round the seam owner had to send a SYNDROME and a READOUT
       packet for one tile-round. The second was dropped as a duplicate, so
       the round's detectors or the byproduct were wrong.
     - wrong outcome
     - One packet per tile-round. The owner's SYNDROME packet at E carries the
       seam readouts in its seam field.
     - not built yet; planned test: ``split_seam_readout``, a split whose
       owner packet at E carries the readouts
   * - R3
     - An X error on a facing qubit just before S flips the raw seam product.
       The tile committed the facing edge at layer S onto a seam node that
       does not exist, and the frame sample before S missed it.
     - wrong outcome
     - Facing edges of the measured graph at layer S end on the outcome cut,
       and their committed parity enters the outcome.
     - not built yet; planned test: ``merge_facing_error``, an X error on a
       facing qubit in round S - 1
   * - R4
     - A measurement error on a facing stabilizer at E gives one defect in the
       seam and one in the tile buffer. Only the next tile window commits the
       edge between them, after the seam window has already run.
     - wrong outcome
     - The window that ends at E commits the edges from its first buffer
       layer into the seam region, raising a seam defect and a carry defect.
     - not built yet; planned test: ``split_measurement_error``, a
       measurement error on a facing stabilizer at E
   * - R5
     - With back-to-back merges, or a MEASURE soon after a split, a frame
       sample or readout outcome was formed before the earlier split's
       byproduct had arrived.
     - wrong outcome
     - Samples and readout outcomes after a split wait for its byproduct (the
       rule as refined by S2).
     - not built yet; planned test: ``merge_back_to_back``, one tile merged
       with two neighbours in turn and then measured
   * - R6
     - An erased round left a stale ring slot as raw(r), so about half the
       detectors of round r + 1 were silently wrong.
     - data corruption
     - The builder keeps the last good raw row, uses it for an erased round
       and writes it into the erased slot.
     - not built yet; planned test: ``erased_round_stale_slot``, a round
       erased after its slot held an older round
   * - R7
     - Four merges split at E and four start at E + 1. The old merges held
       their slots until their seam windows ran, which needed rounds that
       could not be built without free slots.
     - hang
     - A merge holds its slot from S to E only. A seam job queue of eight
       keeps the record, and seam rows last until S + 64.
     - not built yet; planned test: ``four_merges_turnover``
   * - R8
     - A MERGE was accepted against the present state after an accepted
       MEASURE of the same tile, a later-round command could queue ahead of an
       earlier one, and a two-tile command could reach one queue only.
     - hang, data corruption
     - Commands are checked against the projected state, rounds per tile
       must increase, and two-tile commands enter both queues at once.
     - ``dv/tb/tb_cmd_ctrl.sv``, directed projected-state cases (MEASURE then
       MERGE of the same tile, rounds out of order, a two-tile command with
       one queue full) in ``cmd_ctrl_a`` and ``cmd_ctrl_b`` (``make test``)
   * - R9
     - A window that contains a split restarts after an uncorrectable word,
       and the rebuild uses the current layout records and gets the time
       boundaries wrong.
     - data corruption
     - The builder writes each round's layer tag into the raw row, and a
       rebuild uses that tag.
     - ``top_restart_split`` (detector row headers of both tiles of a d = 5
       merge upset in the windows that hold S and E), ``top_restart_peel``,
       ``top_detector_double_a``
   * - R10
     - A split off the 13-round grid shortened the window ending at E to seven
       rounds. The engine was still busy at E + d and the outcome took about
       5,200 cycles.
     - target miss
     - Both graphs decode at once, and the window ending at E gets a full
       commit region while earlier windows take the remainder.
     - not built yet; planned test: ``split_off_grid_reaction``, which
       measures the reaction time
   * - R11
     - Merges every 14 rounds forced two seven-round windows per gap, 137 %
       engine load with one graph at a time, and hold within two merges.
     - target miss
     - Commit regions may run from ceil(d / 2) to 32 - d rounds, so a
       14-round gap is one 27-layer window.
     - not built yet; planned test: ``backlog_merges``, eight tiles and four
       merges over 2,000 rounds without hold
   * - R12
     - With MEASURE at E + 1, the window ending at E needed buffer rounds
       after the readout and never became ready. Its deadline counted from
       readiness, so OUTCOME and FENCE never came.
     - hang
     - A buffer never reaches past M and that window becomes the final
       window. Deadlines count from the window's last layer.
     - not built yet; planned test: ``measure_after_split``, MEASURE at
       E + 1 followed by FENCE
   * - R13
     - The detector row did not fit in the 12 words planned for it.
     - minor
     - Rows have a stride of 16 words. Detector rows use all 16.
     - ``dv/tb/tb_tile_decoder.sv`` reads 16-word detector rows
       (``make test``). The window store stores words without reading their
       fields, so the row map is checked when the builder is built; planned
       test: ``store_row_map``, every field of both row kinds at slots 0 and
       63
   * - S1
     - A tile allocated in X is ZZ-merged on its west column and then on its
       east column. One frame bit per type cannot serve both, because the
       columns differ by the random product of all its Z stabilizers.
     - wrong outcome
     - An offset bit per graph and tile holds that product, corrected, from
       the allocation round. Merges on the east or south edge apply it.
     - not built yet; planned test: ``merge_east_edge``, the case as stated
   * - S2
     - With splits at 1053, 1067 and 1081, each byproduct arrives after the
       next split, so a count of pending byproducts never returns to zero and
       samples wait forever.
     - hang
     - Each pending split is kept with its round, and a sample waits only for
       earlier splits. An aborted seam window returns an untrusted result.
     - not built yet; planned test: ``split_chain``, the case as stated, and
       ``seam_abort_pending``
   * - S3
     - An erased readout round, or an erased split round at the seam owner,
       gives a meaningless result that is marked good.
     - wrong outcome
     - The readout outcome is untrusted with ``FAULT_READOUT_ERASED``. For an
       erased split round both frames become untrusted with
       ``FAULT_SPLIT_ERASED``.
     - not built yet; planned tests: ``erased_readout``, ``erased_split``
   * - S4
     - A window restarted during peeling had already applied seam crossings
       and cut parities, and applied them again on the second decode.
     - data corruption
     - Every result of a window is staged and released only after the whole
       window decoded without an uncorrectable error.
     - ``dv/tb/tb_tile_decoder.sv``, injected uncorrectable table word and
       reset tests (``make test``)
   * - S5
     - A free-running round timer drifts against the front end until every
       round falls outside the receive window and is erased.
     - data loss
     - The timer is anchored to the stream by the rule of the interface
       specification.
     - ``dv/protocol/replay_drift.m`` (``make model``), and the link
       receiver's clock-drift tests
   * - S6
     - A tile idle for more than 2^23 rounds (8.4 s) rejects valid commands,
       because the modulo compare sees its stale last command round as a
       future round.
     - commands rejected
     - A tile's last command round is ignored once the current round has
       passed it.
     - ``dv/tb/tb_cmd_ctrl.sv``, directed long-idle case, an ALLOC to a tile
       whose last command lies more than 2^23 rounds back (``make test``)

Findings from verification
--------------------------

Writing the models and unit testbenches from the specification showed four
more cases that held for the specification itself. Each one changed it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - With ``MISS_ROUNDS`` at 1, the first packet of round r anchors the
       timer to r + 1 while the other tiles' packets of round r are still on
       the link, so most of them are requested at once. A chip clock that runs
       slightly fast requests every round of every tile.
     - replay flood
     - ``MISS_ROUNDS`` resets to 2, so the first request comes a full round
       after the anchor.
     - the link receiver's clean-stream and slow and fast chip tests
   * - V2
     - A command round up to current + 2^23 passed ``PAST_ROUND``. A later
       command could then compare as earlier than a queued one that the
       current round had already reached, so the queue lost its order.
     - hang, data corruption
     - A timed command's round must be less than 2^22 rounds ahead of the
       current round.
     - ``cmd_far_round`` and the horizon cases of ``cmd_ctrl_a``
       (``make test``)
   * - V3
     - At d = 3 the default hard deadline of 2d equals ``REPLAY_DEADLINE``,
       so a window whose last round waits out its whole replay deadline is
       aborted in the round in which that round is erased.
     - window lost
     - The default hard deadline is the larger of 2d and
       ``REPLAY_DEADLINE`` + 2.
     - found by reasoning beside the protocol model; scheduler not built yet,
       planned test ``deadline_at_d3``
   * - V4
     - The interface specification checked a packet against the current round
       of its last beat, while the replay rules reserve its slot at the header.
       A packet that straddles a round tick was judged two ways.
     - ambiguous rule
     - A packet is checked with the current round of its first beat.
     - the link receiver's straddling-packet test


Review of the static-patch path
-------------------------------

Once the builder, the scheduler and the frame unit ran inside the top level,
their interfaces were reviewed by a reviewer who had no part in them, with the
specifications and the RTL. The findings below were worked through the RTL
cycle by cycle. P1 to P7 are faults and P8 to P10 gaps in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A tile is allocated again in the round after its readout while its
       final window still decodes. The frame unit held the new ALLOC on the
       raw-event port shared by all tiles, so the ALLOC and readout events of
       every other tile waited, and a late ALLOC could wipe a commit that had
       already been applied.
     - hang, data corruption
     - The frame unit takes every event at once, keeps a pending ALLOC and
       readout per tile, applies the ALLOC after the previous outcome and
       holds the new patch's commit records until then.
     - ``top_realloc``, four tiles allocated again at M + 1 at changing
       distances (``make test``)
   * - P2
     - At d = 5 with the reset deadlines one window misses its hard deadline.
       Every later window was still sent to the decoder and aborted there,
       and each abort costs a 4,096-cycle table sweep, so every later window
       of the tile was aborted too.
     - hang
     - A window whose hard deadline passes before it is dispatched is
       retired by the scheduler alone, and the next job clears the carry row.
     - ``top_aborts``, every window past a hard deadline of one round before
       dispatch; no test yet aborts a window in the decoder (planned with the
       recovery work: ``deadline_cascade``)
   * - P3
     - A tile whose window queue is full waits with a patch start, and a
       third patch start overwrote the waiting one, whose OUTCOME never came.
     - hang
     - The queue holds 32 windows per tile, which the ring occupancy rule
       bounds, and an assertion checks that a waiting patch start is never
       overwritten.
     - the scheduler's checker assertions in every top-level test
   * - P4
     - A double-bit error in a detector-ring word made the scheduler send the
       same job again, which read the same word, swept the table and failed
       again until the hard deadline.
     - target miss
     - The builder rebuilds the window's rows from the raw ring, and the
       window is decoded again once.
     - ``top_detector_double_a``
   * - P5
     - MEASURE at M and ALLOC at M + 1. Packet M has a bad CRC. The link
       receiver counts packet M + 1 as stray because the live range stays on
       the old patch until round M is built.
     - target miss
     - The layout table gives the receiver the ranges of the queued patches
       too, so the rounds of the new patch are live from its ALLOC round on.
     - ``top_live_change_drop``, ``top_live_change_corrupt``, and
       ``link_directed`` (case ``patch_change``)
   * - P6
     - A FRAME command between the build of a new ALLOC round and the
       previous patch's readout outcome returned the old patch's flags while
       the UNTRUSTED register was already cleared.
     - minor
     - The register's flag is cleared when the frame unit applies the ALLOC,
       which the interface specification now states.
     - ``top_realloc`` (FRAME replies); the UNTRUSTED register is not read
       there
   * - P7
     - MEASURE at A + 1 in the ALLOC basis. The other graph got a TOP flag at
       A and a BOTTOM flag at M, both on absent layers.
     - minor
     - A lane sets no time-boundary flag on an absent layer.
     - not covered; the reference model does not accept a patch this short
   * - P8
     - Nothing tied ``CMD_LEAD`` to ``AHEAD_ROUNDS``. A lead of 0 let a
       command name a round that the builder had already started.
     - specification gap
     - A ``CMD_LEAD`` below ``AHEAD_ROUNDS`` + 2 acts as ``AHEAD_ROUNDS`` + 2.
     - not covered; planned with the register tests
   * - P9
     - The release point was described as the oldest round still held, but
       the link receiver treats it as the newest round consumed.
     - specification gap
     - The interface specification now defines it as the link receiver uses
       it.
     - ``link_directed`` and every top-level test
   * - P10
     - The specification did not say which patch a FRAME reply describes
       while a tile's readout outcome is pending and its next ALLOC has
       started.
     - specification gap
     - An ALLOC takes effect in the frame unit only after the previous
       readout outcome.
     - ``top_realloc``, ``top_frame_exact``


Review of the merge plan
------------------------

The rules for merges, splits and seam windows were reviewed before their RTL
was finished, by a reviewer who had no part in them and read only the
specifications and the package. The reviewer checked every single data and
measurement error of a ZZ merge at d = 3 and 5 and of an XX merge at d = 3,
in rounds S - 1 to E + 1, against the stabilizers of the merged lattice. M1 to
M14 come from that review. M15 was found by the reference model's tableau
simulation after the fixes, and M16 by the logical replay of every single
fault (``test_seam_replay``).

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - An X error on the east column of the west tile before S is corrected
       on the east boundary, so the X frame bit does not change, but the raw
       seam product flips. The outcome was wrong.
     - wrong outcome
     - Windows report high cut parities, and the frame unit keeps an east X
       and a south Z frame bit for merges on those edges.
     - ``decoder_merge`` (high cut parities against the model); the model's
       single-fault sweep against its tableau simulation (``make
       model-full``); ``top_merge_east_edge``
   * - M2
     - Nothing cleared a seam store word after use, so the next merge in the
       same slot read old artificial defects.
     - data corruption
     - The first build of a merged round by either tile claims its word,
       which reads as zero until the first crossing writes it.
     - ``store_seam``; slot reuse in ``top_review_r7`` and
       ``top_merge_back_to_back``
   * - M3
     - A tile window of the partner aborted during a merge left only the
       partner untrusted, while the owner's byproduct could be wrong.
     - wrong outcome
     - An aborted tile window with a round in S - 1 to E + 1 marks both tiles
       of the merge untrusted.
     - ``top_tile_abort_in_merge``
   * - M4
     - An erased allocation round left the offset without its raw product.
     - wrong outcome
     - The allocation event is sent with the products of the first round
       of the patch that is not erased, or erased at the first merge start
       or readout round if every round before it is erased.
     - ``top_erased_alloc_merge``, ``top_alloc_erased_a``,
       ``top_alloc_erased_b``, ``top_alloc_erased_long``,
       ``top_alloc_erased_merge``
   * - M5
     - Seam deadlines counted from the seam window's own last layer, which
       the window cannot reach before the tiles' buffers are built, so every
       merge at d = 3 was late.
     - target miss
     - Seam deadlines count from the last layer of the tile window that
       commits the seam window's last round.
     - ``top_seam_abort_pending``; each tile looks up the window whose
       commit region holds the seam window's last layer
   * - M6
     - The S + 64 limit aborted every long merge's final seam window.
     - wrong outcome
     - The limit is counted per seam window from its first round.
     - the scheduler's bench (not committed)
   * - M7
     - Two tiles' crossings into one seam store word could interleave their
       read-modify-writes and lose one.
     - data corruption
     - One serialized read-modify-write pipeline that holds a record or read
       of a word in flight.
     - ``store_seam``
   * - M8
     - The seam decoder's read list left out the row headers, which hold the
       erased flags.
     - wrong outcome
     - Headers of both tiles are read.
     - ``top_merge_erased_first``
   * - M9
     - The seam readouts at E could be applied by the builder and again by
       the seam decoder.
     - wrong outcome
     - The builder writes plain detectors, and the seam decoder alone closes
       the facing stabilizers.
     - ``top_review_r4``
   * - M10
     - Sliding seam windows of a long merge had no queue entry before E.
     - hang
     - A merge enters the seam job queue at S.
     - the scheduler's bench (not committed)
   * - M11
     - The same pair merged again at E + 1 leaves the timelike edge of the
       facing nodes between E and E + 1 in neither window.
     - minor
     - A MERGE at S that names the same two tiles as a merge that closed
       with E = S - 1 is rejected with ``TILE_BUSY``. The projected state
       keeps each tile's last closed merge (partner and E).
     - ``cmd_ctrl_a``, ``cmd_merge_no_split_a``, ``top_merge_no_split``
   * - M12
     - Precedence of the seam edge against the layer-0 and open-top rules
       was not stated.
     - specification gap
     - Stated in the decoding chapter, section Tile windows during a merge.
     - ``adj_gen``
   * - M13
     - The merge slot rule was not stated.
     - specification gap
     - A fixed slot per neighbour pair, from the tile with odd row plus
       column.
     - ``cmd_merges_a``
   * - M14
     - A merge whose SPLIT is never accepted had no defined end.
     - specification gap
     - Decoding ends at E = S + L. A MERGE or MEASURE after E of an open
       merge of a tile that it names closes that merge on both tiles before
       its own checks, as the SPLIT would have, so the tiles are free again.
     - ``cmd_merge_no_split_a``, ``cmd_merge_no_split_b``,
       ``top_merge_no_split``
   * - M15
     - A tile merged on its south edge after a ZZ split (or on its east edge
       after an XX split): the split changes the product of its facing
       stabilizers, which neither the offset nor the south frame bit takes.
     - wrong outcome
     - Each split adds each tile's closure parity (the seam readout parity
       of its side XOR the seam windows' closure flip parity) to its offset
       of the other graph, and the byproduct also goes into the owner's south
       Z or east X frame bit.
     - ``SplitOfOtherTypeTest`` of the model against its tableau,
       ``top_review_r7``, ``top_merge_edges_d5``, ``top_review_r11``
   * - M16
     - At d = 3 a Z error on the middle qubit of the east column of the west
       tile of a ZZ merge, in a round from S to E, lights a tile node that
       has both a seam edge and a south boundary edge. The tile window took
       the boundary edge by canonical order, and the seam window matched the
       lit facing node to the north boundary. X_L X_L of two X patches read
       1. The XX merge has the same case.
     - wrong outcome
     - Tile windows rank the seam edges of the other graph by the facing
       detector of their far node when a cluster picks its root. The tile
       decoder's peeling search compares {class, node, edge}, and its row
       reader keeps the facing detectors, closed in round E with the seam
       owner's word 15.
     - ``test_seam_replay`` in the model; ``decoder_merge``;
       ``top_seam_tie_d3``

Review of a scheduler redesign
------------------------------

A redesign of the tile scheduler's deadline tracking was reviewed before its
RTL was written, by a reviewer outside the design who read the
specifications, the architecture and the scheduler RTL and counted the timing
by hand. It replaced the 32 deadline compares of each tile with one late and
one hard tracker per distance class, each holding the oldest window of its
class that had not yet crossed its threshold, and the 32-window commit region
lookup with a 64-round commit map. The review found the ordering argument
sound for single-round steps and the following cases, D11 during the
revision.

.. list-table::
   :header-rows: 1
   :widths: 5 55 15 25

   * - id
     - failing case
     - severity
     - outcome
   * - D1
     - At d = 3, two late windows (L = 103 and 106) wait behind a stalled
       decoder, and HARD_DEADLINE is lowered to 2 so that both pass it at one
       boundary. A tracker that walks them finds the second about three
       cycles later, so hold falls late and that window can be dispatched
       before its hard flag is set.
     - deadline violation
     - Fixed in the revision (newest late window per class, direct compare
       of the head and the window behind it).
   * - D2
     - At a ROUND_PERIOD of 2, two windows of one class can cross one
       boundary apart, faster than a shared fetch port steps.
     - deadline violation
     - Fixed in the revision (one read mux per tracker).
   * - D3
     - The planned assertions fail during a walk, and the proof had one
       distance class and two slots.
     - check gap
     - Tracker module with its own checker and a proof with two classes and
       four slots, bounded to 9 cycles.
   * - D4
     - The per-window compare never counts a window late whose hard deadline
       passed first; the design did not say so.
     - counter change
     - Fixed in the revision.
   * - D5
     - Handovers between the queue and a tracker were undefined.
     - deadline violation
     - Defined in the revision.
   * - D6
     - A window that is not planned yet, behind an undecided window of its
       patch, is not checked and can pass its deadlines untracked. This holds
       for the released scheduler too.
     - deadline violation
     - Listed in the known issues.
   * - D7
     - One cycle held the compare, the flag, the next-link mux and the port
       request, and the frontiers fan out to eight tiles.
     - timing
     - Revised; measured below.
   * - D8
     - After a jump of the current round, late counts can lag by about 100
       cycles.
     - specification gap
     - Bound stated in the revision.
   * - D9
     - The commit map needs the merge distance, a valid bit, a not-found
       answer and a frontier reset value that does not read as due.
     - specification gap
     - Taken into the revision.
   * - D10
     - The staged span rule holds the planned window's compare for three
       cycles after each change.
     - minor
     - Stated; the stages were not built.
   * - D11
     - One step of the current round passes both deadlines of one window and
       the soft deadline of the next window of its class; hold rises one
       cycle late per such window.
     - hold timing
     - Not fixed in the revision.

The revised design was built on a branch and passed the scheduler's
top-level tests in the simulator and three in Verilator, its commit proof and
a tracker proof bounded to 9 cycles. Synthesized alone by a scratch script
with the libraries, constraints and clock of ``make synth`` (not a make
target of the repository), the window scheduler grew from 16,242 to 24,483 um2 in
variant B and from 23,788 to 33,316 um2 in A, because each of the 12 trackers
of a tile reads its window through its own 32-to-1 mux, and its worst slack
went from -74 to -107 ps (B) and from -92 to -111 ps (A). It met neither aim
of the redesign and carried D11, so it was not merged. This release keeps the
per-window deadline compares. A tracker that compares low-order offsets
instead of 24-bit rounds was not tried.

Review of timer-driven seam entries
-----------------------------------

A change of the seam scheduler was reviewed by a reviewer outside the design,
from the requirements, the interface specification (Window deadlines,
Commands, Results), the architecture chapter (Merges and seam windows,
Windows and scheduling) and the decoding chapter, without the RTL or the
testbench. The change makes a merge's seam job queue entry when the current
round reaches S, from a queue of accepted MERGEs per seam owner, instead of
when the owner's builder builds S, and a seam window is ready only once both
tiles have also built its rounds. The reviewer worked the cases below by hand
and recomputed the queue bounds. Under the reviewed change the owner's MERGE
queue needed at most 4 unstarted merges plus 4 that the builder had started
ahead of the current round (length-3 merges at ``AHEAD_ROUNDS`` 15), exactly
its depth of eight. With the fix of E2 a merge leaves that queue once the
owner has built S, so at most 5 wait. No fault was found in the merge distance and slot taken at
acceptance, an erased S, a merge closed without SPLIT, two merges of one owner
with different partners, a MERGE whose S arrives while the owner's earlier
seam windows still wait, seam store writes after a merge's windows retire,
reset, or the failing case of the known issue "Merge whose owner has not built
S", which now gives the deadlines of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 55 15 25

   * - id
     - failing case
     - severity
     - outcome
   * - E1
     - Eight tiles at d = 13, noiseless, default registers. MERGEs of length
       13 on (0,1), (2,3), (4,5), (6,7) at 100, on (0,4), (1,5), (2,6),
       (3,7) at 114 and on the first four pairs again at 128. The final seam
       windows of the merges at 100 have L = 126, and their rounds arrive
       at about boundary 127, so with any decode time their entries are live
       at boundary 128 when the four new entries are made: 12 entries for
       a queue of 8. At d = 3 (merges of length 3 at 20, 24 and 28) one
       packet of tile 1 round 26 replayed at 28 gives 9. An entry made by
       the timer cannot wait, and the plan states no action for a full queue.
     - lost merge or deadline violation
     - Not fixed. A start that finds the queue full waits for a free entry,
       so no merge is lost, but its seam deadlines start late and the bound
       checker fails. Known issue "Seam job queue full". No test.
   * - E2
     - ``AHEAD_ROUNDS`` 7, SOFT 1, HARD 2, ``ROUND_PERIOD`` 2,000. Tiles 0, 1
       and 2 at d = 3 from 26, MERGE 0,1 ZZ at 32 of length 3 (seam window
       32..35, L = 38). In round 31, anchored by tile 2's round 30, tiles 0
       and 1 send rounds 31 to 38 and tile 2 rounds 31 to 37, and every tile
       window through L = 38 commits. The entry is made at boundary 32, and
       about 8 cycles later tile 2's round 38 anchors the current round to
       39. The seam window is late at 39 and is the only late window, but
       its lookups started only 8 cycles earlier, so its late flag and hold
       rise up to 25 cycles after the boundary instead of 4.
     - hold timing
     - Fixed. The entry is made when the owner has built S or the current
       round reaches S, whichever comes first. No test jumps the timer.
   * - E3
     - Reset registers, MERGE at S = 12. At current round 11 a first
       transmission of round 13 anchors the timer to 14, so the current
       round never equals 12. The plan says "reaches S" without saying that
       a passed S counts, and a coasting jump can pass every queued S of an
       owner at once. Read as equality, the merge gets no entry, no seam
       window runs or times out and the OUTCOME is never ready.
     - specification gap, hang
     - The design already compares for a reached or passed S, and each owner
       starts its queued merges in order, one per cycle. The architecture
       chapter now says "reaches or passes". No test jumps the timer.
   * - E4
     - ``AHEAD_ROUNDS`` 15. Tiles 0 and 1 at d = 3 stream 15 rounds ahead of
       tile 2, which anchors every round. MERGE 0,1 at 60 of length 3. The
       packet of round E + d = 66 arrives in round 51 and both tiles' windows
       commit there, but the seam window waits for the entry at boundary 60,
       more than 3,840 cycles later, so the reaction-time requirement is
       missed. Entries made at the owner's build of S had no such wait.
     - target miss, leading stream
     - Fixed with E2. No test streams a merge's tiles ahead of the
       current round.
   * - E5
     - The architecture chapter (Merges and seam windows) still makes the
       entry and takes E when the owner builds S, and sizes the MERGE queue
       from the built round. The decoding chapter (Seam windows) calls a
       seam window ready once both tiles have committed or aborted its
       rounds, without the new condition that both have built them, and the
       known issue "Merge whose owner has not built S" is still listed.
     - documentation
     - Fixed. Both chapters give the rules above, and the known issue is
       off the list.
