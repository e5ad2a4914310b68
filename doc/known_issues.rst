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
   * - merge on a south or east edge after a split of the other type
     - A split closes the tile's facing stabilizers with the seam readouts and
       so changes the product of that graph's stabilizers, which the offset
       bit does not follow. A tile that is XX-merged on its south edge after
       a ZZ merge, or ZZ-merged on its east edge after an XX merge, gets a
       wrong outcome about half the time, also without noise (review M15).
       Byproducts are also not folded into the east X and south Z frame bits.
       The reference model has the same rule, so the top-level tests agree
       with the design. The model's tableau check keeps the case as an
       expected failure.
   * - the same pair merged again at E + 1
     - The timelike edge of the facing nodes between E and E + 1 belongs to
       neither merge's seam window (review M11).
   * - a MERGE without its SPLIT
     - Decoding ends at E, but the projected state keeps the merge open, so
       the tiles stay busy until a SPLIT is accepted (review M14).
   * - reaction time with four merges splitting in one round
     - ``top_backlog_short`` measured 4,115 cycles from the packet of round
       E + d to the OUTCOME, above the 3,840 of the requirements. The tile
       windows that end at E committed within 1,123 cycles; the rest went to
       the seam windows of four merges that split in the same round, queued
       on two seam decoders with seam engine times up to 1,557 cycles per
       graph. No attempt to shorten it has been made. The test runs in the
       ``known`` target and stays out of the CI gate.
   * - seam window deadline reference
     - The scheduler counts a seam window's deadlines from the newest queued
       window of each tile once that window commits far enough, not from the
       tile window that commits the seam window's last round, so a deadline
       can come later than specified.
   * - single faults near a seam
     - The reference model's sweep of every single fault at d = 3 and 5
       (``make model-full``) gives the right outcome for all of them, but 5
       to 18 faults per sweep leave a frame or byproduct that differs from the
       tableau simulation: a tile defect equally far from a seam edge and a
       boundary goes to the boundary by the canonical order, and the seam
       window then matches the rest to the opposite boundary.
   * - model against its own simulated truth
     - In ``split_chain`` (generator seed 59) and ``merge_east_edge`` (seed
       43) every merge outcome of tile 1 differs from the tableau's value,
       while other seeds and the noiseless runs agree. The design agrees with
       the model there. The cause has not been found.
   * - erased rounds A and A + 1 together
     - The builder then sends the allocation event erased with parity 0, the
       frame unit sets the committed-through round to A - 2, and the offset
       of the other graph is not known.
   * - rebuild of merged rounds
     - No window is rebuilt yet (see below), and the seam store claims a word
       on every build pulse of a round, so a future rebuild must not pulse
       again.
   * - seam store ECC events
     - The seam store reports its corrected and uncorrectable events through
       bank 0's event outputs, in cycles where bank 0 has none, behind a
       4-bit pending counter that nothing checks for overflow.
   * - top-level merge tests
     - Each merge scenario runs on one seed, in variant A only. The 2,000-round
       backlog run (``make test-top_backlog``) is outside CI and its figures
       are not in the README unless it names them.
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
   * - SymbiYosys proofs, the pnr and coverage targets
     - Not written.
   * - full register set at the top level
     - Only the reset values, ``CTRL.START``, ``STATUS``, ``CURRENT_ROUND``,
       ``ENGINE_CYCLES_MAX``, the packet, window and command counters, and in
       ``top_aborts`` ``DEADLINES``, ``UNTRUSTED`` and the fault log are
       checked at the top level. Register changes while traffic runs are not
       tested.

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
   * - Timing at 480 MHz
     - ``make synth`` (slow corner, ideal clock, before placement) misses the
       clock in variant A by 371 ps. The worst paths per unit are in the link
       receiver (-371 ps, release base to scan round, after two attempts),
       the tile decoders (-262 ps, node-table write data into the macro), the
       scheduler (-110 ps, planned first round to the span's
       last round, after two attempts) and the frame unit (-93 ps, merge
       record to the result order, not attempted). The synthesis tool's own
       layout estimate meets the clock with 39 ps to spare, which is not a
       sign-off figure. Variant B misses by 244 ps (tile decoders -244 ps,
       link receiver -156 ps, scheduler -94 ps). These figures were measured
       before one attempt on the decoders' path, which now encodes the
       stage-3 node word a cycle early: a synthesis of the tile decoder alone
       moved that path from -20 ps to +579 ps, and its worst path is now the
       defect word read (-63 ps). The whole top has not been synthesized
       again since. No placement has been run.
   * - Area of the defect words
     - About a third of the registers are the decoders' 128 x 32 defect word
       arrays, kept in flops. A register file or macro would be smaller.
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
   * - CI time
     - ``bash .ci/run`` took 16 min 20 s on an 8-core machine, above the aim of
       ten minutes. The Verilator build of the top-level testbench with ten
       decoders and the merge tests in both simulators take most of it.
   * - Link receiver request timing
     - The specification does not fix the cycle at which a replay request or
       an erasure follows a round tick, so the link testbench accepts a
       window of up to 96 cycles and treats a request for a round whose
       packet is on the link near the tick as optional.
