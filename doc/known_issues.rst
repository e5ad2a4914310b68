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
   * - top level ``psc_top`` and every end-to-end test
     - The detector builder, the window scheduler and the frame and outcome
       unit are not written, so no path from packets to result words exists.
       No top-level test, coverage, formal or synthesis target exists yet.
   * - detector builder, window scheduler, frame and outcome unit
     - Specified in the architecture and interface specifications, not built.
       The rules of the second review that live in these units (frame offset
       bits, pending splits kept with their rounds, untrusted outcome for an
       erased readout or split round) are specified only.
   * - merges, splits, seam windows and seam store
     - Not built. The adjacency generator ties its seam outputs to zero, and
       the decode core produces one cut parity per graph rather than one per
       layout segment.
   * - connections between the built units
     - The link receiver, window store, command controller, health unit and
       decode core are each tested alone. None is connected to another, so
       their port timing against each other is unchecked.
   * - seam store and the store's builder port
     - The window store has no seam store. Its builder port was defined by the
       store and must be matched by the builder when it is written.
   * - SymbiYosys proofs, the pnr, synth and coverage targets
     - Not written. They need the top level.
   * - The reference model's builder for an erased allocation round
     - The model substitutes zeros for the other type at A + 1, where the
       specification now moves that type's bottom boundary to A + 2. The
       generator never erases round A, so no test depends on it.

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
   * - Result and event counting
     - The health unit counts one event per counter per cycle. Corrected and
       uncorrectable SRAM errors of several banks in one cycle must be
       serialized by the top level, which does not exist yet.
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
