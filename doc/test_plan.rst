Test plan
=========

The testbenches check every result of the design against the reference model.
The test plan adds cover points, which show that the runs of CI reach each
function and corner case of the specification, and a floor for line and branch
coverage of the RTL. Both are measured over the Verilator runs of the CI test
gate by ``make coverage``.

Coverage target
---------------

``make coverage`` merges the coverage data of every Verilator run of the test
gate and prints the line and branch percentages of each unit and of the whole
RTL. It fails when the whole RTL is below 90 % of lines or of branches, or when
a cover point of the plan was not hit in any run. Bound checkers, their bind
lists and the testbenches are not counted. The exclusions and their reasons
are in ``lint/coverage.vlt``.

Every Verilator test build counts lines, branches and cover points, so you
need no separate build for coverage. The runs of one unit test give the
coverage of that unit, and the top-level runs give the rest.

A line counts as covered when any instance of its module runs it, and so does
a branch. The branches are Verilator's branch points, the arms of every ``if``
and ``case`` statement. The report takes them from the merged coverage data,
not from the lcov trace, because the trace lists the statement-block points as
branches too, once for each line of the block and each instance. The report
also prints the branches counted once for every instance of their module under
every testbench top and parameter value, where a branch of a builder lane counts
as covered only when it is taken on all eight tiles, in both variants, and
under both ``tb_top`` and ``tb_top_regs``. That figure is printed for
information and is not the target's measure.

Cover points
------------

The cover points are named ``cover property`` statements of the checker
``psc_top_cover``, which is bound to ``psc_top`` in both top-level
testbenches. They sample the top-level ports, the checked command of the
command unit, the active layout records and the event and fault inputs of the
health unit. The coverage report finds a cover point by its label.

The file ``dv/coverage/plan.txt`` lists the labels that the report checks, one
a line. When you add, rename or remove a cover point, you must change this
table and that list together, because the report reads only the list.

Commands and results
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - shows
     - test that hits it
   * - ``cmd_alloc_accepted``
     - an ALLOC accepted
     - ``top_realloc``, ``top_static_a``
   * - ``cmd_merge_accepted``
     - a MERGE accepted
     - ``top_merge_edges_d3``, ``top_review_r7``
   * - ``cmd_split_accepted``
     - a SPLIT accepted
     - ``top_merge_edges_d3``, ``top_review_r7``
   * - ``cmd_measure_accepted``
     - a MEASURE accepted
     - ``top_realloc``, ``top_static_a``
   * - ``cmd_frame_accepted``
     - a FRAME accepted
     - ``top_alloc_behind_wait``, ``top_merge_edges_d13``
   * - ``cmd_fence_accepted``
     - a FENCE accepted
     - ``top_alloc_behind_wait``, ``top_merge_edges_d13``
   * - ``result_outcome``
     - an OUTCOME result
     - ``top_merge_edges_d3``, ``top_review_r7``
   * - ``result_outcome_untrusted``
     - an OUTCOME result marked untrusted
     - ``top_aborts``, ``top_seam_abort_pending``
   * - ``result_frame``
     - a FRAME result
     - ``top_alloc_behind_wait``, ``top_merge_edges_d13``
   * - ``result_fence``
     - a FENCE result
     - ``top_alloc_behind_wait``, ``top_merge_edges_d13``
   * - ``result_error``
     - an ERROR result
     - ``top_mutant``, ``top_static_a``
   * - ``error_bad_opcode``
     - error code BAD_OPCODE
     - ``top_mutant``, ``top_slots``
   * - ``error_bad_field``
     - error code BAD_FIELD
     - ``top_mutant``, ``top_static_a``
   * - ``error_bad_distance``
     - error code BAD_DISTANCE
     - ``top_mutant``, ``top_static_a``
   * - ``error_not_adjacent``
     - error code NOT_ADJACENT
     - ``top_mutant``, ``top_slots``
   * - ``error_bad_basis``
     - error code BAD_BASIS
     - ``top_mutant``, ``top_static_a``
   * - ``error_tile_busy``
     - error code TILE_BUSY
     - ``top_merge_no_split``, ``top_mutant``
   * - ``error_not_allocated``
     - error code NOT_ALLOCATED
     - ``top_mutant``, ``top_slots``
   * - ``error_not_merged``
     - error code NOT_MERGED
     - ``top_mutant``, ``top_static_a``
   * - ``error_past_round``
     - error code PAST_ROUND
     - ``top_mutant``, ``top_static_a``
   * - ``error_queue_full``
     - error code QUEUE_FULL
     - ``top_mutant``, ``top_static_a``
   * - ``error_unsupported``
     - error code UNSUPPORTED (variant B)
     - ``top_static_b`` is meant to hit it

Packets and erased rounds
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - shows
     - test that hits it
   * - ``packet_bad_crc``
     - a packet dropped for a wrong CRC
     - ``top_mutant``, ``top_replay_erased_a``
   * - ``packet_stray``
     - a stray packet dropped
     - ``top_reset``, ``top_smoke``
   * - ``packet_duplicate``
     - a duplicate packet dropped
     - ``top_regs_traffic_a`` is meant to hit it
   * - ``packet_late``
     - a late packet dropped
     - ``top_regs_traffic_a`` is meant to hit it
   * - ``packet_replay_request``
     - a replay request sent on the replay port
     - ``top_missing_erased_a``, ``top_mutant``
   * - ``packet_replayed``
     - a packet with the replay flag taken on the syndrome port
     - ``top_mutant``, ``top_static_a``
   * - ``packet_erased_at_deadline``
     - a tile-round erased by the link at the replay deadline
     - ``top_missing_erased_a``, ``top_replay_erased_a``
   * - ``packet_replay_queue_full``
     - a replay request dropped because the replay queue is full
     - ``top_replay_full_a``
   * - ``round_erased_raw_log``
     - a tile-round erased by the builder for an uncorrectable raw log word
     - ``top_raw_double_a``

Faults and RAM errors
~~~~~~~~~~~~~~~~~~~~~

A RAM read counts as corrected or uncorrectable when the ECC event of its RAM
kind is raised. Scrub reads count too. The raw log and the detector ring share
one bank per tile and are told apart by the ring bit of the bank address. The
node tables, engine queues, peeling queues, detector words and touched lists of
the seam decoders count with those of the tile decoders. Uncorrectable reads of
the detector words and the touched lists have no cover point, because no
top-level test plants a double-bit upset there; ``decoder_faults`` plants both.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - shows
     - test that hits it
   * - ``fault_window_abort``
     - fault record WINDOW_ABORT
     - ``top_aborts``, ``top_seam_abort_pending``
   * - ``fault_log_uncorrectable``
     - fault record LOG_UNCORRECTABLE
     - ``top_raw_double_a``
   * - ``fault_ring_uncorrectable``
     - fault record RING_UNCORRECTABLE
     - ``top_detector_double_a``, ``top_restart_split``
   * - ``fault_engine_uncorrectable``
     - fault record ENGINE_UNCORRECTABLE
     - ``top_node_double_a``, ``top_restart_peel``
   * - ``fault_seam_abort``
     - fault record SEAM_ABORT
     - ``top_seam_abort_pending``, ``top_seam_double``
   * - ``fault_readout_erased``
     - fault record READOUT_ERASED
     - ``top_readout_erased_a``
   * - ``fault_split_erased``
     - fault record SPLIT_ERASED
     - ``top_split_erased``
   * - ``fault_alloc_erased``
     - fault record ALLOC_ERASED
     - ``top_split_erased_pair``
   * - ``ram_raw_corrected``
     - a corrected read of a tile bank's raw log
     - ``top_upset_raw_a``
   * - ``ram_raw_uncorrectable``
     - an uncorrectable read of a tile bank's raw log
     - ``top_raw_double_a``
   * - ``ram_detector_corrected``
     - a corrected read of a tile bank's detector ring
     - ``top_upset_det_a``
   * - ``ram_detector_uncorrectable``
     - an uncorrectable read of a tile bank's detector ring
     - ``top_detector_double_a``, ``top_restart_split``
   * - ``ram_seam_store_corrected``
     - a corrected read of the seam store
     - ``top_upset_seam``
   * - ``ram_seam_store_uncorrectable``
     - an uncorrectable read of the seam store
     - ``top_seam_double``
   * - ``ram_node_table_corrected``
     - a corrected read of a node table
     - ``top_upset_node_a``, ``top_upset_seam``
   * - ``ram_node_table_uncorrectable``
     - an uncorrectable read of a node table
     - ``top_node_double_a``
   * - ``ram_engine_queue_corrected``
     - a corrected read of an engine queue (list or parked)
     - ``top_upset_queue_a``, ``top_upset_seam``
   * - ``ram_engine_queue_uncorrectable``
     - an uncorrectable read of an engine queue
     - ``top_queue_double_a``
   * - ``ram_peel_queue_corrected``
     - a corrected read of a peeling queue
     - ``top_upset_peel_a``, ``top_upset_seam``
   * - ``ram_peel_queue_uncorrectable``
     - an uncorrectable read of a peeling queue
     - ``top_restart_peel``
   * - ``ram_detector_words_corrected``
     - a corrected read of a decoder's detector words
     - ``top_upset_node_a``
   * - ``ram_touched_list_corrected``
     - a corrected read of a decoder's touched list
     - ``top_upset_node_a``

Merges and windows
~~~~~~~~~~~~~~~~~~

The merge corner cases are taken from the accepted MERGE and SPLIT commands
of each tile, not from the active layout record, because the builder applies a
command only when it builds the command's round, after the current round has
passed it. A merge starts when the current round reaches its round S, and a
split happens when it reaches round E. A replay is outstanding from the
request on the replay port until the replayed packet of that tile-round
arrives or the link erases the round. A round is erased by the link when its
ring slot turns Erased. ``four_merges_live`` is taken from the active layout
records.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - shows
     - test that hits it
   * - ``merge_replay_outstanding``
     - a merge starts while a replay of a member tile is outstanding
     - ``top_merge_replay``
   * - ``merge_erased_first_round``
     - round S of a merged tile erased by the link
     - ``top_merge_erased_first``
   * - ``split_at_distance``
     - a split at round E = S + d of the tile's distance
     - ``top_split_at_d``, ``top_merge_replay``
   * - ``merge_back_to_back_neighbours``
     - a tile merged with a second neighbour at most one round after its split from the first
     - ``top_merge_east_edge``, ``top_merge_back_to_back``
   * - ``four_merges_live``
     - all eight tiles in merges past their round S at once
     - ``top_review_r7``
   * - ``hold_asserted``
     - hold_logical_clock_o rises
     - ``top_missing_erased_a``, ``top_soft_late_a``
   * - ``window_late``
     - a window becomes late
     - ``top_aborts``, ``top_soft_late_a``
   * - ``window_aborted``
     - a window aborted
     - ``top_aborts``, ``top_seam_abort_pending``
   * - ``window_restarted``
     - a window decoded again after an uncorrectable word
     - ``top_detector_double_a``, ``top_restart_split``
   * - ``reset_mid_traffic``
     - rst_ni asserted while the round timer runs
     - ``top_reset``

A chain that crosses a commit boundary and a seam at once has no cover point,
because no signal at the top level or in a bound checker marks it. The test
``top_chain_commit_seam`` plants such a chain, and its commit records and
outcomes are checked against the reference model.

Concurrent merges with sliding seam windows have no cover point either,
because the seam window that a seam decoder takes is not visible at the top
level. The tests ``top_long_merges_three`` and ``top_long_merges_four`` run
eight d = 3 patches with three and four MERGEs of 20 rounds from the same
round S = 9, noiseless, so that six seam windows of each merge share the two
seam decoders. ``top_long_merges_noise`` runs the four merges with noise at
2 %. In all three, the testbench follows the job, trace and done ports of both
seam decoders and compares, for every seam window that ends cleanly, the carry
row out and the committed flips with the reference model, besides the results,
the commit records, the fault log and the hold output. In
``top_long_merges_noise`` it also requires a seam window with a nonzero carry
row in that runs on the other seam decoder than the window of its merge before
it, and it prints which decoder ran each window.

Window deadlines
~~~~~~~~~~~~~~~~

In a scenario whose deadlines the reference model plans, the scenario file
lists every tile and seam window with the round in which it turns late
(L + SOFT), the round of its hard deadline (L + HARD) and the round in which
it is aborted, or the earliest round in which it can commit. The model takes
a tile-round as present in the round after its own, or at its replay deadline
when its packet never arrives. It builds the rounds of a tile in order and
ends the windows of a tile in order. A seam
window also waits for the tile windows that commit its rounds, for both
tiles' rows of its last layer and for the seam window before it. A window
that is ready only at L + HARD or later is aborted at L + HARD.

The testbench then checks ``hold_logical_clock_o`` in every cycle of the run,
against the cycles at which the block's current round changes, which the
harness takes from the round timer because the ports do not show them. Hold
must be high from 4 cycles after the boundary of a window's late round until
its commit record, or until the boundary of its abort round, and low wherever
no window can be late. A FRAME reply must show every abort whose round
boundary in the bench came at least 96 cycles before the FRAME, and none whose
boundary comes more than 32 cycles after it. Each window that the model does
not abort must give its commit record before the block's current round
reaches its hard deadline. The interface specification does not bound the
decode time, so a commit after the model's earliest round is allowed, and hold
is then checked against the commit record as it came. The testbench prints the
commit round of every window of the plan. The fault log and the
``WINDOW_ABORT`` counter are compared with the model at the end.

A window that ends before the first round of its patch that is not erased can
commit before the allocation event, which the builder sends only when it
builds that round (decoding rules, section Offsets). The ALLOC takes effect
only then, so after such a commit a FRAME reply may still show the state before
the patch, with LIVE 0 (interface specification, section Frames).

The model's deadline plan also takes the builder from one patch of a tile to
the next in order, so a window of the next patch waits for a lost round at the
end of the patch before it, and it aborts a seam window at its ring limit, F +
63 - ``AHEAD_ROUNDS``, when that comes before L + HARD. In the tests from
``top_queued_measure_b`` to ``top_seam_owner_wait`` the ``WINDOW_DONE`` and
``WINDOW_LATE`` counters are compared with the model too. A window counts as
late when it has not ended by the boundary of its late round, so at SOFT 1
every window counts, because the last packet of a window moves the current
round to L + 1 before the window can commit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - stimulus and expected deadlines
   * - ``top_undecided_hold``
     - Variant B, d = 3, HARD 6, tiles 0 and 1 read out at 34 by MEASUREs
       sent at 28. Tile 0's rounds 17 and 20 are never sent. Windows 12..17
       and 15..20 are late from 20 and 23 and aborted at 23 and 26, and
       window 18..23 is late from 26 until it commits, so hold is high
       from round 20 until then.
   * - ``top_undecided_abort``
     - Variant B, d = 3, SOFT 1, HARD 2. Tile 0 sends no packet from round 8
       on. Window 6..11 is aborted at 13, before its rounds are erased, and
       each later window at L + 2. FRAME replies of tile 0 from round 14 on
       show round 8 or later and UNTRUSTED.
   * - ``top_undecided_seam``
     - Variant A, d = 3, SOFT 1, HARD 5, REPLAY_DEADLINE 12, a ZZ merge from
       S = 20 to E = 29 with tile 1's round 25 never sent. Seam window
       20..25 (L = 29) is aborted at 34 while seam window 23..28 (L = 32) has
       been late since 33. Both are aborted, with the final seam window, and
       hold stays high from 30 to 37.
   * - ``top_queued_measure_b``
     - Variant B, SOFT 1, HARD 2, ``ROUND_PERIOD`` 520. Tile 0 runs a d = 3
       patch from 6 to 12 and one from 13 to 15, whose MEASURE is sent at 9,
       while tile 1 runs from 6 to 30. Tile 0's rounds 13 to 15 are never
       sent. Window 13..15 is final (L = 15), late from 16 and aborted at 17,
       with ``FAULT_WINDOW_ABORT``, ``FAULT_ALLOC_ERASED`` and
       ``FAULT_READOUT_ERASED``. Every window counts in ``WINDOW_LATE``.
   * - ``top_queued_measure_d5``
     - Variant B, default deadlines (SOFT 5, HARD 10). Tile 0 runs a d = 5
       patch from 22 to 28 and one from 29 to 30, whose MEASURE is sent at
       24, and round 29 is never sent. Window 29..30 (L = 30) is late from 35,
       when round 29 is erased, until it commits, and it is the one window in
       ``WINDOW_LATE``.
   * - ``top_span_end_late``
     - Variant A, SOFT d, HARD 10, ``REPLAY_DEADLINE`` 12. Tile 0 runs a
       d = 5 patch from 6 to 20 and a d = 3 patch from 21 to 46 with a ZZ
       merge with tile 1 from 40 to 43, whose SPLIT is sent at 17. Tile 0's
       round 20 is never sent. Window 11..20 is late from 25 and aborted at
       30, and window 21..26, which the builder reaches only after round 20
       is erased at 32, is late from 29 until it commits, so hold stays high
       from 25 to then.
   * - ``top_seam_unqueued_late``
     - Variant A, SOFT d, HARD 100, ``REPLAY_DEADLINE`` 59,
       ``AHEAD_ROUNDS`` 4. Tiles 2, 6 and 5 run d = 3 patches from 10, tiles
       6 and 2 are merged XX from 14 to 17 and tile 6 is read out at 19.
       Tile 6's round 15 is never sent. Seam window 14..17 takes L = 20 from
       tile 2's window 13..20, is late from 23 and is aborted at its ring
       limit, 73, with ``FAULT_SEAM_ABORT``, so the merge outcome and the
       readout outcomes of tiles 6 and 2 are untrusted. ``WINDOW_LATE`` reads
       3, with tile 6's windows 10..15 and 13..19.
   * - ``top_seam_owner_wait``
     - Variant A, SOFT 1, HARD 2, ``REPLAY_DEADLINE`` 15, ``CMD_LEAD`` 4.
       Tiles 0 and 1 run d = 3 patches in X from 6 and 7, merged ZZ from
       S = 12 to E = 24 and read out at 40. Tile 0's round 11 is never sent,
       so its builder reaches S only when that round is erased at 26, and its
       windows from 6..11 to 18..23 are aborted at 13, 16, 19, 22 and 25.
       Seam window 12..17 takes L = 21 from tile 1's window 16..21 and is
       late in 22 and aborted at 23. Seam window 15..20 takes L = 24 from
       tile 1's window 19..24 and is late in 25 and aborted at 26. Each
       gives ``FAULT_SEAM_ABORT`` with tile 0 and round 12, hold is high in
       rounds 22 and 25 and low in 26 and 27, and the merge outcome is
       untrusted.
   * - ``top_lost_start_d3``
     - Variant B, d = 3, default deadlines (SOFT 3, HARD 8), noiseless, tile 0
       read out at 40 and tile 1 at 44. Tile 0's rounds 6 to 16 are never
       sent, so its allocation event goes out only at 22, when round 17 is
       built. Windows 6..11 and 9..14 can commit from 17 and 20 and must
       commit before their hard deadlines of 19 and 22, and windows 12..17
       and 15..20 from 22. No fault is logged, and both readout outcomes are
       trusted.
   * - ``top_lost_start_d5``, ``top_lost_start_d5_long``
     - The same at d = 5 (SOFT 5, HARD 10) with tile 0's rounds 6 to 22, or
       6 to 24, never sent. The allocation event goes out at 28, past the
       hard deadline of window 6..15 (25), or at 30, the hard deadline of
       window 11..20. These windows can commit from 21 and 26.
   * - ``top_held_merge_start``
     - Variant A, default deadlines, noiseless. Tiles 0 and 1 (d = 13) merge
       ZZ from 8 to 21, tile 0 is read out at 22 and allocated again at 23
       (d = 3), merges XX with tile 4 from 24 to 29 and is read out at 44.
       Tile 1's round 34 is never sent, so tile 0's readout outcome at 22
       and its second ALLOC wait until after 40. Windows 23..28 and 26..32
       must commit before their hard deadlines of 36 and 40 and seam window
       24..29 before 40, with no fault and every outcome trusted.
   * - ``top_held_final_window``
     - Variant A, default deadlines, noiseless. Tiles 0 and 1 (d = 7) merge
       ZZ from 10 to 17, tile 0 is read out at 18 and allocated again at 19
       (d = 3) and read out at 20. Tile 1's round 24 is never sent, so the
       second ALLOC waits until 30, and the one window 19..20 of the second
       patch must commit before its hard deadline of 28.
