Known issues
============

This is the one list of what is missing, failing or weak in this release. Each
line gives the reason. The README points here.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - rebuild for a seam window
     - A seam window that reads an uncorrectable detector-ring word of a tile
       bank is aborted (``FAULT_SEAM_ABORT``, untrusted outcome) instead of
       having the rows of both tiles rebuilt and being decoded again, as a
       tile window is.
   * - rebuild limits
     - The frame unit does not yet replace an earlier raw event by a repeated
       one of the same tile, kind and round, so a raw event that a rebuild
       sends again is taken as a new event. A rebuild still fails, and the
       window is aborted, when both headers of one round read uncorrectable.
       A rebuild derives the layer tags again only within its own window, so
       an allocation event whose new first round lies beyond it is sent
       erased. No test reaches these cases yet, and the reference model
       cannot predict them.
   * - seam window deadline reference
     - The scheduler counts a seam window's deadlines from the newest queued
       window of each tile once that window commits far enough, not from the
       tile window that commits the seam window's last round, so a deadline
       can come later than specified.
   * - seam commit order of one owner
     - The tile decoder ranks the seam edges by the facing detector, as the
       lattice and decoding rules require (section Tile windows during a
       merge), and ``decoder_merge``, ``top_seam_tie_d3``,
       ``top_merge_back_to_back``, ``top_backlog_short``, ``top_backlog``,
       ``top_recovery_short_a`` and ``top_recovery_a`` pass. ``top_seam_late_owner`` still fails,
       because its testbench takes the seam commit records of one owner in
       the model's order. Two seam engines ran the last windows of that
       owner's ZZ merge (rounds 43 to 56) and XX merge (57 to 70) at once,
       and the XX window ended 56 cycles first. Every record matches the
       model apart from that order, and every result word matches.
   * - erased allocation event
     - The frame unit does not log ``FAULT_ALLOC_ERASED`` or mark the frame
       untrusted when the allocation event arrives erased.
   * - SymbiYosys proofs, the pnr and coverage targets
     - Not written.

Weaknesses found by tests and reasoning
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - Engine time with erased rounds
     - At d = 13, p = 0.1 % with 1 % of rounds erased the engine time per
       graph has a p99 of 4,561 cycles (``make perf-decoder``), against 1,125
       without erased rounds. Two unions are in flight, but the node-table
       port is busy in 87 % of the growth cycles of such a window, so only
       fewer table accesses per union would shorten it further.
   * - Touched list
     - The touched list holds 315 words. Erased layers and their neighbours
       are swept whole and take no entries, so a window with one erased round
       at p = 0.1 % lists at most 84 words, but a window above about 300
       listed words (seen at p = 1 %) still overflows it and costs the
       4,096-cycle sweep. Touched-list entries carry one parity bit, whose
       failure forces that sweep; a double upset in one entry passes the
       check and leaves a stale node word for the next window.
   * - Owner word read at the window store
     - The window store testbench does not drive the partner decoders'
       reads of the seam owner's word 15. Those reads are checked by the top
       checker's assertions (held until taken, answered four cycles after the
       grant) in the merge tests of the top level. The decoder testbench
       answers them from its vectors and checks the tile and slot.
   * - Node-table scrubber
     - The scrubber reads one node-table word every 64 idle cycles of its
       graph, so a table is walked in 262,144 idle cycles (0.55 ms at 480 MHz)
       and more slowly under load, and it does not advance while jobs run
       back to back. The peeling queues have no scrubber: every entry is
       written before it is read in a window.
   * - Peeling queue macros
     - The peeling queue stores 32-bit entries with SECDED, but still takes
       two 2,048 x 39 macros per graph, because one search can queue every
       node of a window's graph (2,184 at d = 13). Corrected queue words are
       counted but not written back, since every entry is read once.
   * - ECC events counted per read
     - A corrected word is counted on every read until it is written back, so
       one upset can count two or three times (peeling pop, walk and toggle,
       or two reads of a node word before its write-back).
   * - Timer after a long gap
     - After a gap long enough for the timer to drift ``REPLAY_DEADLINE`` - 1
       or more rounds ahead (about 250,000 rounds at 20 ppm), the first rounds
       after the gap are erased before they arrive and dropped as late copies;
       the timer then realigns. A coasting timer can be held by a stale copy
       of a round until the next packet of the stream. A jump of the coasting
       timer can be larger than ``AHEAD_ROUNDS`` + 1; the command unit's
       handling of queued commands passed by such a jump was not checked.
   * - Protocol model run time
     - ``make model`` takes 140 s for the messages model on an idle machine,
       but up to 304 s under load, past the 300 s limit of one model.
   * - Timing at 480 MHz
     - ``make synth`` (slow corner, ideal clock, before placement) of the
       commit before this release's changes missed the clock by 273 ps in
       variant A (scheduler span rule -273, decoders -109, seam store -99,
       link receiver -62, frame unit -3) and by 166 ps in variant B (decoders
       -166, scheduler -145, link receiver -111). Each of these paths has had
       its attempts since, measured by synthesis of the unit alone: the frame
       unit now meets with +122 ps (A) and +59 ps (B), the tile decoder with
       +51 ps, the seam store's grant path was moved off its worst path (not
       measured alone), and the span rule gained about 45 ps (A) and 95 ps
       (B) at the top, which still leaves it at -121 ps and -49 ps; a second
       attempt on it was worse at the top and was not kept. The link
       receiver's path had two attempts before. A synthesis of the whole top
       at the span attempt gave -124 ps (A, link receiver) and -106 ps (B).
       The final tree was not synthesized as a whole: its run was stopped
       after 33 minutes on a loaded machine. No placement has been run.
   * - Area of the defect words
     - About a third of the registers are the decoders' 128 x 32 defect word
       arrays, kept in flops. A register file or macro would be smaller.
   * - Link receiver live range across a patch change
     - With MEASURE at M and ALLOC at M + 1, the link receiver treats the tile
       as live only for the old patch until round M is built. If packet M is
       lost or corrupted, the packets of the new patch that arrive before M is
       built are dropped as stray and may be erased at their deadline. Found
       by review (P5 of the review table), not by a test. A fix needs the
       queued ALLOC round of each tile from the layout table.
   * - Scheduler area
     - The scheduler keeps up to 32 windows per tile, each with its own
       deadline comparators, because deadlines of windows from patches of
       different distances do not fall due in queue order. A design that
       compares only the oldest window of each patch would be several times
       smaller.
   * - Restarted windows and hold
     - A window restarted after an uncorrectable word waits for its rebuild
       (390 to 720 cycles) and a clear pass of the decoder, so at small
       distances it can pass its soft deadline and raise
       ``hold_logical_clock_o``. The recovery tests allow hold in that case.
       Only an overflowed touched list or more than four upset words in one
       window cost the 4,096-cycle sweep.
   * - Raw-event port stalled by a tile two patches ahead
     - A tile that completes a whole second patch while its first patch's
       final window still decodes makes the frame unit's event port wait and
       delays other tiles' raw events; their records wait and none is lost
       (``top_alloc_behind_wait``). A long wait can push their windows past
       the hard deadline. The parked window end of that rule is covered by
       assertions only.
   * - Late flag of a patch not yet started
     - A window of a two-round patch whose ALLOC round waits until it is
       erased is late from A + 4 but is known to the scheduler only once
       round A is built, about two rounds later, so hold rises late in that
       case.
   * - Single faults near a seam
     - ``test_seam_replay`` (run by ``make test`` as part of the model test)
       replays every single fault in rounds S - 1 to E + 1 of a ZZ and an XX
       merge at d = 3 and 5 on the two logical qubits. Every determined
       outcome is right, and every frame outside the merge agrees with the
       tableau simulation up to a stabilizer of the logical state. Only one
       geometry per edge kind exists, because the seam owner is always the
       west or north tile. Frame states through a round from S to E - 1 are
       not checked, because the tile frames leave out the seam window's share
       until E, and faults more than one round before S or after E are not
       swept.
   * - Outcomes against the simulated truth
     - Not a model fault. The tableau value of an outcome that is random in
       the logical state depends on the simulated error frame, which no
       syndrome reveals, and the decoder's frame can differ from it by a
       stabilizer of the logical state. Every later outcome that
       anticommutes with that stabilizer then differs from the tableau value
       too. Cases in the scenarios: an X error in the allocation round on
       a tile prepared in X (``merge_east_edge``), a defect tied between the
       west and the bottom time boundary (``split_chain``), a d = 3 failure
       (``merge_edges_d3``), a seam low-boundary flip counted into the owner's
       byproduct (``recovery_short_a``). Removing the one or two errors named
       makes every outcome agree. The faults of the strict single-fault sweep
       of ``make model-full`` that differ from the simulated truth are of
       this kind, or a Z error at E + 1 next to the seam whose correction
       enters the frame through E, which the logical replay accepts because
       the error lies between the measurements of E and E + 1. The
       scenarios named above were not checked with the logical replay.
   * - One seed per scenario
     - Each top-level scenario runs on one seed, and the merge scenarios in
       variant A only. Random upsets in the recovery runs are not read in
       every RAM kind: in variant A none of the parked lists and seam-decoder
       peeling RAMs were read.
   * - Counter saturation
     - The 32-bit saturation of the counters cannot be reached from the unit's
       ports in a test of normal length, so only the bound checker's
       assertion covers it.
   * - Register tests not done
     - ``ROUND_PERIOD`` is changed only with no live tile, ``AHEAD_ROUNDS``
       only through the lead rule, and ``SCRUB_EN`` and ``SCRUB_INTERVAL``
       only for access. A POP or an overflow clear at the same edge as a new
       fault cannot be aimed from the ports, and hold rising within four
       cycles of a round boundary is checked with a margin of 64 cycles,
       because the boundary is not visible at the ports.
   * - Logical failure rate check
     - The windowed and whole-history decoders fail on almost the same shots
       (8 of 286 shots differ at d = 5), so the factor-of-1.5 check can only
       find a gross windowing fault.
   * - CI time
     - ``bash .ci/run`` took 31 min 23 s on an 8-core machine that also ran
       other jobs, and 47 min 30 s for the final RTL while a synthesis ran
       beside it for its first 33 minutes, far above the aim of ten minutes. Every top-level test
       runs in both simulators, the register testbench and the top-level
       testbench each need a Verilator build per variant of the ten-decoder
       design, and the mutants run at the same time as the tests.
   * - Link receiver request timing
     - The specification does not fix the cycle at which a replay request or
       an erasure follows a round tick, so the link testbench accepts a
       window of up to 96 cycles and treats a request for a round whose
       packet is on the link near the tick as optional.
