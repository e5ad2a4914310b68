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
   * - merges, splits, seam windows and seam store
     - Not built. In variant A the command controller checks and queues MERGE
       and SPLIT, but the builder does not rewire the graphs, the adjacency
       generator ties its seam outputs to zero, the decode core produces one
       cut parity per graph rather than one per layout segment, and no seam
       decoder or seam store exists. An accepted MERGE keeps its result slot
       and never gets its OUTCOME, so a later MEASURE or FENCE of its tiles
       never leaves either. Send no MERGE to this release.
   * - frame offset bits
     - The frame unit keeps no offset bits yet. They matter only for merges
       on an east or south edge.
   * - rebuild of a window after an uncorrectable detector-ring word
     - The builder has no rebuild path. Until it has, such a window ends as
       an aborted window, its frame is untrusted, and
       ``FAULT_RING_UNCORRECTABLE`` and ``FAULT_WINDOW_ABORT`` are logged.
   * - recovery tests at the top level
     - No top-level test erases a round, injects an SRAM upset or heralds an
       erasure. ``top_aborts`` drives every window past a hard deadline of one
       round, but no test aborts a window in the decoder or checks the timing
       of the hold output. The recovery target of the requirements has not
       been measured.
   * - SymbiYosys proofs, the pnr, synth and coverage targets
     - Not written.
   * - full register set at the top level
     - Only the reset values, ``CTRL.START``, ``STATUS``, ``CURRENT_ROUND``,
       ``ENGINE_CYCLES_MAX``, the packet, window and command counters, and in
       ``top_aborts`` ``DEADLINES``, ``UNTRUSTED`` and the fault log are
       checked at the top level. Register changes while traffic runs are not
       tested.
   * - The reference model's builder for an erased allocation round
     - The model substitutes zeros for the other type at A + 1, where the
       specification now moves that type's bottom boundary to A + 2. The
       generator never erases round A, so no test depends on it.
   * - backlog and reaction-time targets
     - They need merges and have not been measured.

Weaknesses found by tests and reasoning
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - Engine time with erased rounds
     - Each erased round adds about 2,500 cycles per graph, because every node
       of the erased layer joins its neighbours through zero-weight edges and
       the union unit performs one union at a time (about 8 cycles each). At
       d = 13, p = 0.1 % with 5 % of rounds erased the decoder testbench saw a
       p99 of 14,123 cycles, more than twice the 6,240-cycle window period.
       Two unions in flight would roughly halve it.
   * - Touched-list overflow
     - The touched list holds 336 words. A window with an erased round often
       overflows it, and the clear pass then sweeps all 4,096 words, adding
       4,096 cycles before the next job.
   * - Node tables and peeling queue
     - A corrected single-bit error in a node table word is neither counted nor
       written back. The peeling queue uses 35-bit entries in 39-bit words and
       carries four interleaved parity bits instead of SECDED; a parity error
       restarts the window. The queue takes two 2,048 x 39 macros per graph.
   * - Timer after a long gap
     - The timer anchor only moves the current round forward. If the stream
       stops long enough for the free-running timer to get two rounds ahead
       (about 50,000 rounds at 20 ppm), no packet anchors it again and you
       must reset the block. The protocol model keeps this case as an expected
       violation.
   * - Command controller timing
     - A trial synthesis on the slow corner met 480 MHz in variant B and missed
       by 16 ps in variant A, on the path from the promote register to the
       queue write enables. It was not run in CI and no fix is in yet.
   * - Node-table ECC events
     - The ECC counters count the window store banks only. The node tables and
       peeling queues of the decoders report no corrected or uncorrectable
       event to the health unit.
   * - Link receiver live range across a patch change
     - With MEASURE at M and ALLOC at M + 1, the link receiver treats the tile
       as live only for the old patch until round M is built. If packet M is
       lost or corrupted, the packets of the new patch that arrive before M is
       built are dropped as stray and may be erased at their deadline. Found
       by review (P5 of the review table), not by a test.
   * - Scheduler area
     - The scheduler keeps up to 32 windows per tile, each with its own
       deadline comparators, because deadlines of windows from patches of
       different distances do not fall due in queue order. A design that
       compares only the oldest window of each patch would be several times
       smaller.
   * - Reset-value hard deadline at small distances
     - A window aborted in the decoder costs a 4,096-cycle table sweep, more
       than the d-round window period at d up to 7, so the window after it
       has little time left before its own hard deadline.
   * - Raw-event port stalled by a tile two patches ahead
     - The frame unit keeps one pending ALLOC and readout per tile. A tile
       that completes a whole second patch while its first patch's final
       window still decodes makes the shared event port wait. While it waits,
       another tile whose new ALLOC is stuck behind it can have its first
       commit of that patch applied and then cleared by the late ALLOC. This
       needs two patches of at least two rounds inside one final window's
       decode time and has not been seen in a test.
   * - Late flag of a patch not yet started
     - A window of a two-round patch whose ALLOC round waits until it is
       erased is late from A + 4 but is known to the scheduler only once
       round A is built, about two rounds later, so hold rises late in that
       case.
   * - Counter saturation
     - The 32-bit saturation of the counters cannot be reached from the unit's
       ports in a test of normal length, so only the bound checker's
       assertion covers it.
   * - Logical failure rate check
     - The windowed and whole-history decoders fail on almost the same shots
       (8 of 286 shots differ at d = 5), so the factor-of-1.5 check can only
       find a gross windowing fault.
   * - SRAM macro model
     - The platform's simulation model of the 2,048 x 39 macro is not used.
       The RAM wrapper has its own behavioural model, and the macro branch of
       the wrapper has been neither linted nor simulated.
   * - Link receiver request timing
     - The specification does not fix the cycle at which a replay request or
       an erasure follows a round tick, so the link testbench accepts a
       window of up to 96 cycles and treats a request for a round whose
       packet is on the link near the tick as optional.
