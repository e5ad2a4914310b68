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
   * - rebuild limits
     - A rebuild that newly erases a round (its raw row now reads
       uncorrectable) does not send that round's raw event again and does not
       derive the layer tags of later rounds again. A rebuild fails, and the
       window is aborted with ``FAULT_WINDOW_ABORT``, when the raw header of
       one of its rounds or a payload word of the row before the window reads
       uncorrectable. No test reaches these cases, and the reference model
       cannot predict them.
   * - erased rounds A and A + 1 together
     - The builder then sends the allocation event erased with parity 0, the
       frame unit sets the committed-through round to A - 2, and the offset
       of the other graph is not known.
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
   * - Commit region lookup
     - Each tile compares a round with the commit regions of its last 32
       queued windows, 32 subtractions of 24 bits per tile, to find a seam
       window's deadline reference. Neither its area nor its timing has been
       measured, because synthesis was not run on this change. A kept window
       that was written 2^24 rounds earlier matches the same round number
       again. That needs a tile that queued fewer than 32 windows in 2^24
       rounds (about 17 s at one round per microsecond) and then merged, and
       the tile checker's single-match assertion would report it. Found by
       reasoning.
   * - Seam rebuild near the ring limit
     - A seam window's rebuild starts only while the window is at least 4
       rounds from its abort for ring reuse, but it cannot be stopped once
       the builder has taken it. A rebuild that then runs for more than 4
       rounds, behind a builder lane busy with erased rounds at a short round
       period, could write a detector row after the builder has built the
       round 64 later into the same slot. Found by reasoning, not reached by a
       test.
   * - Seam window rebuild not tested at the top level
     - The rebuild of a seam window's tile rows has no top-level test in the
       repository yet. The recovery and merge tests pass with the port
       arbiter and seam scheduler assertions bound, but none of them makes a
       seam decoder read an uncorrectable tile word. One run by hand of
       ``merge_edges_d5`` with double-bit upsets in the round 22 row headers
       of tiles 0 and 1, placed 15,000 cycles after START so that only the
       seam window read them, restarted that seam window once, counted two
       uncorrectable reads and passed every check of the scenario, whose
       fault log is not checked. The timing of such an upset depends on the
       decoders' speed.
   * - Single faults near a seam
     - The reference model's sweep of every single fault at d = 3 and 5
       (``make model-full``) gives the right outcome for all of them, but 5
       to 18 faults per sweep leave a frame or byproduct that differs from the
       tableau simulation: a tile defect equally far from a seam edge and a
       boundary goes to the boundary by the canonical order, and the seam
       window then matches the rest to the opposite boundary.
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
       makes every outcome agree. A logical replay that takes random outcomes
       from the model and checks the determined ones was run once by hand and
       is not a test of the repository.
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
