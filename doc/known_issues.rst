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
   * - Layout of the top
     - ``make pnr`` lays out the nine units of ``PNR_UNITS`` alone, because
       ``psc_top`` has over a million cells. The wires and clock tree
       between the units, the reset synchronizer, the three event mergers
       and the top's own logic have not been laid out, and the 400 ps port
       budgets of each unit have not been checked against real wires.
   * - Layout of variant B
     - The units are laid out with their default parameters, which are
       those of variant A. Variant B has not been laid out or proved.
   * - Layout past routing
     - The flow stops after detailed routing. Fill, GDS, and sign-off DRC
       and LVS have not been run, so the only DRC figure is the router's.

Failing tests
-------------

A test that fails for a known reason is listed in ``TOP_KNOWN_FAILING`` and
here, stays out of the test gate, and runs in ``make known``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_park_ring_abort``
     - The bench requires that the syndrome port never stalls, and the block
       holds ``syn_tready_o`` low for 102 cycles (93 in the Verilator run)
       in round 84, while the link receiver aborts tile 1's window 20..26
       for a reused raw slot. Its WINDOW_ABORT record reaches the health unit
       5 cycles before the stall ends. Every other check of the test
       passes in both simulators: results, commit records, the seam window's
       abort at its ring limit and both fault records. The interface
       specification allows the block to stall the port, and the test sets
       HARD_DEADLINE to 255 rounds, outside the occupancy rule under which
       the ring never aborts a window, so whether the bench's check or the
       link receiver should change is open.

Weaknesses found by tests and reasoning
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - Repeated raw events
     - ``top_rebuild_readout`` and ``top_rebuild_pair_readout`` repeat a
       readout event, ``top_rebuild_alloc_pair`` and
       ``top_rebuild_alloc_erased`` an allocation event and
       ``top_seam_pair_owner`` a merge start. In each, the bench's upset
       report shows the lost raw word read only after the restarting read of
       the detector ring, so the rebuild met it, and the frame unit's
       replacement cover points were hit in their Verilator runs. No test
       repeats a split
       round. A repeated split round is replaced only before its byproduct is
       folded. The fold waits for the seam window that ends the merge, and
       the bound checker asserts that no repeated split comes after it, but no
       test or proof shows that a rebuild of the owner's window always comes
       first. The reference model still refuses a lost raw word in a window
       that holds a merged round, a lost header pair at a merged round other
       than S, and a first window's rebuild other than the two that these
       tests use.
   * - Seam partner's erased S
     - In ``top_seam_pair`` the seam window's rebuild erases S in the
       partner's rows, but no checked result depends on it. The reference
       model gives the same seam commit records, tile commit records and
       results with and without the erasure, also with any one of 162
       planted errors in S or S + 1 that were tried (stabilizer flips and
       data errors of tile 1, seam qubit errors and seam stabilizer flips).
       The test shows that the rebuild met both headers lost (upset reads,
       fault log, erased round count), not that the rebuilt tag of S carries
       the right seam phase.
   * - First window with every round but the last erased
     - With the packets of rounds 12 to 24 of tile 2 (d = 7) dropped and the
       default hard deadline of 14 rounds, the windows 12..25 and 19..32 were
       both aborted (``WINDOW_ABORT`` records) without any upset, in a probe
       run of the stimulus of ``top_rebuild_alloc_erased`` in Verilator. The
       first decode can start only when round 24 is erased at 30. With
       ``HARD_DEADLINE`` at 32 rounds, where these windows commit, the
       longest engine time was 3,151 cycles per graph, against 762 in
       ``top_rebuild_pair``. The reference model does not predict aborts
       that depend on decode time, so ``top_rebuild_alloc_erased`` sets
       ``HARD_DEADLINE`` to 32 rounds. These aborts do not come from the frame
       unit's wait for the allocation event. The window 12..25 holds round
       25, so the builder sends that event when it builds round 25, before
       any window of the tile can end, and the same probe in the simulator
       gives the same two aborts with and without the frame unit's hold of
       early commit records. Whether the default deadline should hold such
       a window was not examined further.
   * - Erased readout round in the reference model
     - When the readout packet of round M never arrives, the model still
       builds the readout layer from the readouts that the front end measured,
       where an erased round should hold zero detector bits and weigh its
       timelike edges at zero. ``top_readout_erased_a`` and ``_b`` pass, so
       either the design builds that layer the same way or their seeds show no
       difference. This was found by reading the model and was not examined
       further. The rebuild in ``top_rebuild_readout`` erases the layer in the
       model.
   * - Scope of the formal proofs
     - The proofs run on the small configuration of two tiles, distance 3
       and four layers. The frame proof covers variant B only, so the
       byproduct and closure folds of variant A are checked only by
       simulation. The commit-order proof says nothing about the first window
       of a patch, whose first round comes from the builder. The chain bound
       and the cluster parity of the union-find engine are not proved, as the
       next line says.
   * - Union-find formal checks
     - Neither check proves the chain bound or the cluster parity.
       ``make formal-uf_union`` checks them on the union stage and the node
       table pipeline for 20 cycles from any legal forest whose clusters lie
       among nodes 0 to 3, which takes in one union but not a fused record of
       several edges or a second union. It runs in ``make formal`` as a
       bounded check. With eight nodes the solver did not get past 11 cycles
       in 5 minutes. k-induction at depth 24 fails and ABC ``pdr`` was
       undecided after 18 minutes, because the forest rules do not hold while
       a union writes the table and no lemmas tie the unions in flight to it. ``make formal-uf`` is a
       bounded model check of the whole engine from reset and does not
       finish. It did not get past 50 cycles within several minutes, a growth
       step after a union needs more than 59, and ABC ``pdr`` was undecided
       after 15 minutes, so it checks no state with a joined cluster. It stays
       out of ``make formal`` through ``FORMAL_KNOWN_FAILING``. On the product
       configuration the chain bound and the cluster parities are checked in
       simulation only.
   * - Coverage per instance
     - ``make coverage`` counts a line or a branch point as covered when any
       instance of its module takes it, and over the 179 Verilator runs of the
       CI gate the design RTL has 98.9 % of its lines and 98.6 % of its
       branch points covered, with every one of the 63 cover points of the
       test plan hit. Counted once for every instance under every testbench
       top and variant, 83.2 % of the branch points are taken (the report
       prints this figure too). The gap is mostly the design copies under the
       register testbench, which has no upset injector, so their rebuild and
       error paths stay untaken, and branches that a variant's parameter
       fixes. Earlier figures (77.7 % and 86.5 % of branches) came from the
       lcov trace, which lists Verilator's statement-block points as branches
       too, once per line of the block and per instance, so they are not
       comparable. No top-level test plants a double-bit upset in the
       detector words or a touched list; ``decoder_faults`` plants both in the
       decoder alone.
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
       4,096-cycle sweep, as does an uncorrectable touched-list word. The
       list's macro has room for 512 entries, which would cut those sweeps at
       no area, but the depth has not been raised or tested.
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
       back to back. The peeling queues, the detector words and the touched
       list have no scrubber: every word that they read was written in the
       same window.
   * - Peeling queue macros
     - The peeling queue stores 32-bit entries with SECDED, but still takes
       two 2,048 x 39 macros per graph, because one search can queue every
       node of a window's graph (2,184 at d = 13). Corrected queue words are
       counted but not written back, since every entry is read once.
   * - ECC events counted per read
     - A corrected word is counted on every read until it is written back, so
       one upset can count two or three times (peeling pop, walk and toggle,
       two reads of a node word before its write-back, or the growth and
       peeling reads of a detector word, which is not written back).
   * - Timer after a long gap
     - After a gap long enough for the timer to drift ``REPLAY_DEADLINE`` - 1
       or more rounds ahead (about 250,000 rounds at 20 ppm), the first rounds
       after the gap are erased before they arrive and dropped as late copies;
       the timer then realigns. A coasting timer can be held by a stale copy
       of a round until the next packet of the stream. A jump of the coasting
       timer can be larger than ``AHEAD_ROUNDS`` + 1; the command unit's
       handling of queued commands passed by such a jump was not checked.
   * - Timing at 480 MHz
     - ``make synth`` of this release's RTL misses the clock by 154.8 ps in
       variant A and by 98.1 ps in B (slow corner, ideal clock, before
       buffering). A is worse than the -85.5 ps that the tree before this
       release's scheduler, frame unit and decoder changes gave, and B is
       better than its -137.6 ps. The paths that miss are the seam
       scheduler's lookup bank load from an entry's valid flag (-154.8 ps
       in A), the frame unit's merge outcome value (-38.6 ps in A), the
       union-find graph's parked word mask from its push count (-98.1 ps in
       B) and the tile scheduler's deadline compare from the current round
       (-5.8 ps in B). The README's synthesis section gives the worst path
       of each unit. Runs of this release's tree before its last changes
       gave A -160.9, -333.2 and -97.2 ps and B -167.2, -182.1 and
       -231.7 ps, with the worst path each time in another unit. The seam
       scheduler's path showed at -141.8 ps and at -9.9 ps in two of them
       with the same seam scheduler RTL, so the tool's result moves by more
       than 100 ps between runs of nearly the same text, and a path that
       meets in one run can miss in the next. This release mended the paths
       that its own changes had added or lengthened, each measured by
       ``make synth-unit`` (the unit alone with the top's clock and port
       budgets, ``SYNTH_UNIT_PARAMS=SURGERY_EN=0`` for B): the frame unit's
       hold queue drain (rounds precomputed at the push, -149.4 ps to
       +200.8 ps in B alone), the tile scheduler's span rule (split into
       two stages) and its READOUT tag compare (registered a cycle ahead,
       +196.3 ps to +515.0 ps alone), the row reader's scan and peer
       selects (a one-hot pick from a register of the layers left,
       +351.5 ps to +879.7 ps alone), the builder's rebuild slot check
       (laps compared without a subtraction, -26.3 ps to +264.9 ps in B
       alone), the window store's queue count (stepped by a select) and the
       link receiver's scan (the empty slots rotated in the second stage).
       Earlier releases worked on every unit two times or more (the link
       receiver's stages and replay masks, the tile decoder's macros, row
       reader, clear pass, walk select, peeling tags and commit flags, the
       seam scheduler's one-hot grants and tile masks, the tile scheduler's
       committed round, link abort compare and one-hot head, the seam store
       and round timer, the window store's write data, the builder's newest
       round and the frame unit's counts, park queue and frame sample). The
       remaining paths, among them the seam scheduler's lookup bank and the
       parked word mask, were not worked on. The tool's layout estimate,
       which buffers and repairs nets of high fan-out, met the clock in
       every run (8 ps to spare in A, 4 ps in B). Laid out alone with the
       top's clock and port budgets, every unit of this release's RTL meets
       setup and hold at the slow and fast corners after routing (the
       README's layout section), the scheduler and both decoders included.
       The top has not been laid out whole.
   * - Scheduler area
     - The scheduler keeps up to 32 windows per tile, each with its own
       deadline comparators, because deadlines of windows from patches of
       different distances do not fall due in queue order. A redesign that
       compares only the oldest window of each distance class, reviewed and
       built on a branch, was larger (by 40 to 51 %) and not faster, and was
       not merged (design review, Review of a scheduler redesign). Offsets of
       a few bits in place of 24-bit rounds in the per-window compares were
       not tried.
   * - Window queue beyond the ring occupancy rule
     - A tile window enters its tile's queue of 32 windows at the latest in
       the round after its last layer, also before its rounds have arrived,
       so the queue holds every window from the oldest pending one up to the
       current round. Under the ring occupancy rule the oldest window reaches
       its hard deadline within 62 rounds of its first round, and the queue
       never fills. Beyond the rule, a tile whose packets stop arriving keeps
       its oldest window until its hard deadline or until the link receiver
       needs its raw slot for an erasure, which can be more than 62 rounds,
       and windows that commit only 2 rounds (d = 3 between close splits)
       could then fill the queue. The window due next then waits in the plan
       with its own deadline compare, the windows behind it have none until
       the queue has room, and the tile checker's queue room assertion fails.
       Found by reasoning, not reached by a test.
   * - Seam window behind an aborted one
     - ``top_undecided_seam`` aborts seam window 20..25 at 34 while seam
       window 23..28 has been late since 33, but tile 1's windows that wait
       for the same dropped round are late then too, so hold stays high
       through them even if the seam scheduler lets its own late flag drop.
       By reasoning from the deadline rules, a single merge cannot isolate
       this. A seam window that waits past its hard deadline for a tile's
       rows holds every later window of that tile back, and one of those is
       late at that boundary whenever the next seam window is. Only seam
       windows that wait for a seam decoder, behind other merges, could show
       it, and the model does not time the decoders. No test checks the seam
       scheduler's late flag alone.
   * - Deadline plan assumptions
     - The model's deadline plan does not time the decoders. It takes the
       round in which a window's last layer is built and the window before
       it has ended as the earliest round of its commit, and aborts the
       window only when that round is at or past L + HARD. The bench checks
       that every other window commits before the block's current round
       reaches L + HARD, and checks hold against the commit records as they
       come. A decode so slow that a window reaches its hard deadline, which
       the interface specification allows, therefore shows as a failure. The
       plan also assumes that a seam window waits for both tiles' rows of its
       last layer. Windows of erased rounds commit rounds after the plan's
       earliest round and close to their hard deadlines: in
       ``top_lost_start_d5``, where such a window takes up to 1,141 engine
       cycles per graph, window 11..20 of tile 0 commits in round 28 against
       the plan's 26 and its hard deadline of 30, and window 16..25 in 32
       against 28 and 35 (both simulators, seed 1).
   * - Restarted windows and hold
     - A window restarted after an uncorrectable word waits for its rebuild
       (390 to 720 cycles) and a clear pass of the decoder, so at small
       distances it can pass its soft deadline and raise
       ``hold_logical_clock_o``. The recovery tests allow hold in that case.
       Only an overflowed touched list or more than four upset words in one
       window cost the 4,096-cycle sweep.
   * - Park queue and fault register limits not tested
     - In ``top_park_backlog`` 16 ALLOC and readout events of one tile arrive
       while its first readout outcome waits, a quarter of a park queue, and
       no top-level test fills one (``frame_park`` does so on its own).
       ``top_park_ring_abort`` aborts a seam window at its ring limit and a
       tile window for a reused ring slot, but no test aborts a tile's final
       window that way. In ``top_split_erased_pair`` the two
       FAULT_SPLIT_ERASED records reach the health unit two cycles apart and
       FAULT_ALLOC_ERASED 41 cycles later, so an erased allocation that waits
       for the fault register behind a split record is not shown, and no
       cover point tells whether the second split record found the register
       busy. The held lost mark of a later patch (``top_later_split_lost``) and
       the kept range of a retired merge (``top_kept_range_tail``) are reached,
       as their cover points show.
   * - Merge sample from a window end of a later patch
     - A tile window end of a later patch whose rounds reach S, which arrives
       while the tile's earlier patch still waits for its readout outcome,
       samples the earlier patch's frame for the merge outcome. The outcome
       is marked untrusted for the lost window in any case. Found by
       reasoning, not tested.
   * - Port wait test
     - ``top_wait_others`` passed also on the design before the frame unit's
       per-tile park queues, whose head-of-line wait it was written for, so it
       does not show that wait as a failure. The event port no longer waits on
       a park queue at all. The old wait showed in the first
       merge's reaction time of 3,382 cycles (1,424 for the second), which
       still meets the requirement of 3,840, and no window of the other tiles
       is aborted. With the
       first patch of tile 0 at a noise rate of 1.8 % or 2 % instead of 1.6 %,
       windows of tiles 1, 2, 4, 5 and 6 from about round 44 on give no
       commit record on this design, but tile 0's decoder is then slow enough
       that the window of its second patch can miss its own deadline, which
       the model does not predict, so those rates are not used.
   * - Seam job queue full
     - A merge holds its seam job queue entry from round S at the latest
       until its last seam window has ended. Eight entries hold every merge
       only while each merge's last seam window ends before the next merge
       but one of its slot starts, at E + d + 2 at the earliest. The final
       seam window's L can be E + 2d - 1, so merges back to back on all four
       slots at d = 13, such as length-13 merges of the pairs (0,1), (2,3),
       (4,5) and (6,7) at 100, (0,4), (1,5), (2,6) and (3,7) at 114 and the
       first four again at 128, need up to 12 entries at round 128. The new
       merge's start then waits for a free entry, and its seam deadlines
       start only then. Its first seam window cannot turn late before
       S + d + 1, so this matters only when the older seam windows wait
       that long, but the bound checker's ``a_entry_free`` and
       ``a_start_taken`` assertions fail on it, so a test of this case
       would fail. Found in the design review (Review of timer-driven seam
       entries), not tested. Twelve entries would hold it, but the lookup turn of
       16 cycles and the late-flag bounds of the architecture chapter were
       worked out for eight.
   * - Commit region lookup
     - Each tile compares a round with the commit regions of its last 32
       queued windows, 32 subtractions of 24 bits per tile, to find a seam
       window's deadline reference. Its area has not been measured apart, and
       it is not among the scheduler's worst paths that ``make synth`` lists. A kept window
       that was written 2^24 rounds earlier matches the same round number
       again. That needs a tile that queued fewer than 32 windows in 2^24
       rounds (about 17 s at one round per microsecond) and then merged, and
       the tile checker's single-match assertion would report it. Found by
       reasoning.
   * - Lost header pair of unknown layout
     - A rebuild that meets a round with both headers lost derives its tag
       only where the rounds around it fix the layout (interface
       specification, section Rebuilt windows), and otherwise answers failed,
       so the window is aborted as for any other failed rebuild. This also
       aborts windows whose layout the layout records could still give, most
       often a lost pair on the last round of a tile window before the lane
       has built the next round. The rule that decides which pairs are
       derived was checked by reasoning only. No test loses a pair at E or
       loses one that makes the rebuild fail, so the abort path has not run
       and the checker's assertions on it have never been triggered.
   * - Rebuild stop path
     - A rebuild stops when the lane or the link may have reused the slot of
       its round. Only a seam window's rebuild can stop for that reason; any
       rebuild can fail at a lost header pair of unknown layout. No test stops a
       rebuild, so the stop path has run in no test. A rebuild's raw-ring
       write waits for a cycle in which the link does not write the bank. A
       probe of ``top_rebuild_header`` and ``top_seam_pair`` found 13 such
       writes in each, none of which had to wait, so the wait has not run in
       those tests either, and the other tests were not probed.
   * - Single faults near a seam
     - ``test_seam_replay`` replays every single fault in rounds S - 1 to
       E + 1 of a ZZ and an XX merge on the two logical qubits, at d = 3 in
       ``make test`` and also at d = 5 in ``make model-full``. Every determined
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
     - ``bash .ci/run`` took 2,267 s and 297.9 processor minutes in a clean
       clone on an idle 8-core machine, against the aims of 30 minutes and
       200 processor minutes, so it would not finish within 120 minutes on
       two cores. The same CI run of the tree before this release's changes
       was measured at 1,513 s and 172.6 processor minutes on another
       machine. On this machine ``top_static_a`` took the same processor
       time on both trees (Verilator compile 19 min 59 s and 19 min 53 s,
       run 273 s and 275 s), so the difference is the machine's, not the
       change's. The four top-level Verilator builds take 81 of the 121
       processor minutes of compiling, and no further cut was tried.
   * - Link receiver testbench speed in Verilator
     - The directed link cases take more processor time in Verilator than in
       the simulator. Run by hand with the arguments of
       ``make test-link_directed``, side by side on a busy machine, they took
       64.6 s against 43.0 s (184.5 s in Verilator before the testbench was
       reworked). Almost all of the rest is the receiver's own logic, mostly
       the replay unit's per-slot state of 8 tiles of 64 slots, which
       Verilator evaluates in full at every rising edge. The same testbench
       built with -O2 for the C++ compiler instead of Verilator's default
       -Os took 49.1 s in a later run.
   * - Link receiver request timing
     - The specification does not fix the cycle at which a replay request or
       an erasure follows a round tick, so the link testbench accepts a
       window of up to 96 cycles and treats a request for a round whose
       packet is on the link near the tick as optional.
   * - Reset recovery and removal timed per unit only
     - Synthesis treats the synchronized reset ``rst_n`` as an ideal net.
       The layout of each unit builds its own reset tree from the unit's
       reset input, with the 400 ps input budget, and meets recovery and
       removal at every register at both corners (``make pnr-unit``, whose
       setup and hold figures include these checks). The tree from the reset synchronizer to the units has not
       been laid out, so the release of reset at one edge across the whole
       top, which the cycle counts of the interface specification assume,
       rests on that budget.
   * - Routed netlists from reset
     - The equivalence check of a routed unit lets the registers of the
       reference start in whatever state matches the netlist, so it proves
       the logic, not the state after reset. The routed netlists have not
       been simulated, and ``make gate-reset`` runs only the netlist of
       ``make synth``.
   * - Netlist checks are zero-delay
     - The cell models run without their specify blocks, so the netlist
       runs check logic and X propagation, not timing.

