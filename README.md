# Pescara-QEC

Pescara-QEC is an ASIC block that decodes the syndrome stream of up to eight
rotated surface-code patches with union-find, in spatially and temporally
parallel windows, and tracks the Pauli frame of every patch. It is written in
SystemVerilog for one 480 MHz clock on ASAP7. Variant A (`SURGERY_EN=1`) adds
lattice surgery between neighbouring tiles; variant B (`SURGERY_EN=0`) is the
quantum-memory build without merges.

This release decodes static patches and, in variant A, merges and splits end
to end through the top level `psc_top`: allocation, syndrome rounds with
replays of corrupted packets, windowed decoding of tiles and seams, frames,
merge and readout outcomes, split byproducts, FRAME and FENCE replies and
every command check, with the recovery paths of the requirements: replayed
and erased rounds, SECDED and scrubbing on every window and state RAM, tile
and seam windows rebuilt from the raw ring and decoded again after an
uncorrectable word, and deadlines that raise hold or abort a window. Some
parts are weak, miss their figures or wait for the RTL to follow a corrected
rule; `doc/known_issues.rst` lists them.

## Block diagram

```
 syndrome 128b ─▶ link receiver ─▶ window store (raw log, detector ring, SECDED, scrubber)
 replay 32b   ◀──┘       │                 │              ▲
                         ▼                 ▼              │
                 detector builder ◀── layout table ◀── command controller ◀─ command 64b
                         │                                    │
                         ▼                                    ▼
                 window scheduler ─▶ tile decoders x8 ─▶ frame and outcome unit ─▶ result 64b
                                     (+2 seam decoders in A)        │
 csr AXI4-Lite ◀▶ health and CSR unit ─▶ hold_logical_clock_o ◀─────┘
```

Each tile decoder is the union-find engine, two peeling units and the
adjacency generator behind one job interface.

## Status

| unit | RTL | tested by |
|---|---|---|
| package, RAM, reset and SECDED wrappers | built | `secded` |
| adjacency generator `psc_adj_gen` | built, with merged rounds | `adj_gen` (every node at every odd d against edges derived from stabilizer supports, and directed merge cases) |
| union-find engine `psc_uf_engine`, peeling unit `psc_peel`, tile decoder `psc_tile_decoder` | built, with merged rounds and the seam-edge rank | `decoder_windows`, `decoder_faults` (node-table, row, queue, detector-word and touched-list upsets, aborts), `decoder_mutant`, `decoder_merge` (bit for bit against the reference model, with the seam owner's word read of partner windows) |
| command and layout controller `psc_cmd_ctrl` | built, with the later patches of each tile for the link receiver | `cmd_ctrl_a`, `cmd_ctrl_b`, `cmd_far_round`, `cmd_merges_a`, `cmd_merges_b`, `cmd_merge_no_split_a`, `cmd_merge_no_split_b` |
| link receiver `psc_link_rx` | built, live rounds across a patch change | `link_directed` (each counterexample of the protocol model as a case, and `patch_change`), `link_random` |
| window store `psc_win_store` with the seam store | built | `store_directed`, `store_random`, `store_seam` |
| health and CSR unit `psc_health_csr` | built | `health_csr_a`, `health_csr_b`, `health_csr_soak` |
| detector builder `psc_det_build` | built, with merged rounds, erased allocation rounds and rebuilds that meet uncorrectable raw words; one row-forming module `psc_det_row` for the lane and the rebuild | top-level tests |
| window scheduler `psc_win_sched` | built, tile and seam windows, seam-window rebuilds | top-level tests; formal proof of commit order |
| frame and outcome unit `psc_frame_out` | built in intake, frame state and outcome stages, with per-tile park queues and replacement of repeated raw events | top-level tests; `frame_park` (park queue against a reference queue across the round wrap, filled to its depth); formal proof that frame updates are neither lost nor duplicated |
| seam decoders `psc_seam_decoder` | built (variant A) | top-level merge tests (seam commit records against the model) |
| top level `psc_top` | built, both variants | `top_static_a`, `top_static_b`, `top_eight_d13`, `top_realloc`, `top_alloc_behind_wait`, `top_frame_exact`, `top_slots`, `top_aborts`, `top_reset`, `top_random_init`, `top_smoke`, `top_mutant`, `top_park_end`, 26 merge tests (`top_merge_*`, `top_review_*`, `top_split_*`, `top_chain_commit_seam`, `top_seam_abort_pending`, `top_seam_late_owner`, `top_seam_tie_d3`, `top_backlog_short`), 35 recovery tests (`top_upset_*`, `top_*_double_*`, `top_replay_erased_*`, `top_missing_erased_*`, `top_herald_*`, `top_readout_erased_*`, `top_soft_late_*`, `top_hard_abort_*`, `top_split_erased`, `top_restart_*`, `top_recovery_short_*`), 19 tests of the release fixes (`top_alloc_erased_*`, `top_live_change_*`, `top_wait_others`, `top_late_unstarted`, `top_seam_soft`, `top_rebuild_header`, `top_rebuild_before`, `top_seam_rebuild`, `top_rebuild_readout`, `top_rebuild_pair`, `top_rebuild_pair_readout`, `top_seam_pair`, `top_seam_pair_owner`, `top_rebuild_alloc_pair`, `top_rebuild_alloc_erased`), 6 tests written for coverage (`top_replay_full_a`, `top_queue_double_a`, `top_restart_all_a`, `top_restart_all_b`, `top_rebuild_lanes_a`, `top_rebuild_lanes_b`) 5 frame unit tests (`top_split_erased_pair`, `top_later_split_lost`, `top_kept_range_tail`, `top_park_backlog`, and `top_park_ring_abort`, which fails as Known issues states), 3 tests of concurrent long merges (`top_long_merges_three`, `top_long_merges_four`, `top_long_merges_noise`), 3 tests of windows behind an undecided window (`top_undecided_hold`, `top_undecided_abort`, `top_undecided_seam`), 3 tests of patches whose first rounds are lost (`top_lost_start_d3`, `top_lost_start_d5`, `top_lost_start_d5_long`), 2 tests of windows of a patch that commit before its ALLOC takes effect (`top_held_merge_start`, `top_held_final_window`), 5 tests of window deadlines behind a readout, a span end, a seam partner's unqueued window and a seam owner that has not built S (`top_queued_measure_b`, `top_queued_measure_d5`, `top_span_end_late`, `top_seam_unqueued_late`, `top_seam_owner_wait`), and 14 register tests (`top_regs_*`, among them `top_regs_merges_a`, `top_regs_eight_b`, `top_regs_park_a` and `top_regs_realloc_a`, which run the model's scenarios through the register testbench) |

The top-level tests drive the ports with models of the readout front end
(packets from the NumPy noise generator, backpressure, corrupted first
transmissions answered by replays) and of the control processor, and compare
every result word and every tile and seam window's commit record with the
Python reference model. They run in the team simulator and in Verilator. The
merge tests cover the five corner cases of the requirements, merges on every
edge at d = 3, 5 and 13, noiseless merges, and the review cases of
`doc/design_review.rst`. The recovery tests inject single- and double-bit
upsets into the simulation models of every RAM kind, corrupt, drop and erase
packets, and check the ECC counters and fault records as well. The register
tests (`tb_top_regs`) drive the AXI4-Lite port of the top level with a
testbench of their own. Both benches instantiate one harness
(`dv/tb/psc_tb_top_harness.sv`) that holds the block, the two models, the
upset injector and the commit-record taps. The reference model checks its packets and the outcomes of
noiseless merges against a stabilizer tableau simulation of its own, and
`test_seam_replay` replays every single fault around a ZZ and an XX merge at
d = 3 (and at d = 5 in `make model-full`) against a logical tableau: every
determined outcome is right and every frame agrees with the truth up to a stabilizer of the logical state.
A checker bound to the top level (`dv/tb/psc_top_cover.sv`) holds the cover
points of the test plan, `doc/test_plan.rst`.

The register header `sw/psc_regs.h` is checked against the register map of
the interface specification and the package by `regs`. The lattice
conventions are checked by a stabilizer simulation (`lattice`), and the
reference model has tests of its own (`model`).

## Features that work

- Decoding of tile windows of both graphs concurrently at every odd distance
  from 3 to 13: synchronous half-edge growth, union by size, path compression,
  canonical peeling, commit filtering, carry rows and cut parities, heralded
  erasures and erased rounds at zero weight, time boundaries at allocation and
  readout.
- SECDED on the node tables, peeling queues, detector words and touched
  lists; corrected node words are written back, and every corrected and
  uncorrectable event of every RAM is counted. An uncorrectable node, queue or
  detector word stops the window, which releases nothing and is dispatched
  again; an uncorrectable touched-list word makes the clear pass sweep the
  whole table. A clear pass over the touched words and noted upset
  words between windows, also after an error or abort; a full sweep only
  after reset or an overflowed list.
- Windows restarted after an uncorrectable detector-ring word: the builder
  rebuilds their rows from the raw ring with the layer tags of the raw rows,
  also across a merge and a split, for tile windows and for seam windows. A
  rebuild that meets an uncorrectable raw word erases that round, derives the
  layer tags again and sends the round's raw event again, which replaces the
  earlier one in the frame unit. A round whose two headers are both lost is
  erased the same way where the rounds around it fix its layout, and
  otherwise the rebuild fails and the window is aborted with its fault
  record; a rebuild stops, and fails, before it writes a slot that may hold
  the round 64 later.
- Erased first rounds of a patch: the other type's reference and the
  allocation event move to the first round that arrived, and a patch whose
  every round before its first merge or readout is erased gets an untrusted
  frame and `FAULT_ALLOC_ERASED`. Windows that end before the allocation
  event commit without waiting for it: the frame unit holds their parities
  and applies them with the ALLOC.
- Command checks against the projected tile state in both variants, per-tile
  timed queues and the layout table with its shadow record.
- Syndrome intake at line rate with a 128-bit-per-cycle CRC-32, the
  current-round timer anchored to the stream and realigned after a gap,
  replay requests, retries and erasure at the deadline, following the replay
  protocol that was model-checked in Murphi.
- Window store banks with SECDED on every word, a fixed-priority arbiter and a
  scrubber whose write-back a functional write cancels.
- The AXI4-Lite register file with counters, the fault log and the hold
  output.
- Static patches at every odd distance from 3 to 13 on all eight tiles at
  once: detector rows built by one lane per tile in a single pass of 12 reads
  and 17 writes,
  allocation and readout time boundaries, windows planned and dispatched in
  order with soft and hard deadlines, also for a window whose extent is not
  yet decided and for every window behind it, frames from the cut parities, readout
  outcomes, FRAME and FENCE replies, and the 32-slot result FIFO with the
  specified result order.
- A tile allocated again in the round after its readout, with the new
  patch's packets accepted from its ALLOC round even while the old patch's
  readout round is still being replayed. One tile that runs patches ahead
  never delays another tile's raw events.
- Merges and splits in variant A, up to four at once, one tile merged back to
  back with two different neighbours: layout changes at the exact round,
  seam words and seam events from the builder, seam and outcome-cut edges in
  tile windows with crossings into a seam store with SECDED, windows planned
  so that a commit region ends at every split, seam windows on two seam
  decoders, either of which takes the next window of any merge with that
  merge's carry row, with the deadlines of every seam window of a merge
  counted from its own L, merge outcomes with offsets
  and east and south frame bits that follow every split's closure parities,
  split byproducts kept pending with their rounds, and merges that end at E
  without their SPLIT. Tile windows root a cluster by the seam-edge rank of
  the decoding rules, so every single fault around a merge at d = 3 gives
  the right outcome.
- SymbiYosys proofs on a small configuration (two tiles, d = 3): every
  tile-round commits once and in order, layout changes only at round
  boundaries, and frame updates are neither lost nor duplicated, each by
  induction; the union step's chain bound and cluster parity by a bounded
  check of 20 cycles. The architecture chapter (Formal proofs) gives their
  scope.

## Build and test

You need Verilator 5.052, slang, Python 3 with NumPy, the team simulator and
the synthesis tool on the `PATH`, and SymbiYosys and eqy with Yosys, yices and ABC for
the proofs; `tools/README.rst` lists the versions and which tool runs each step.

```
make ci            # lint, test, elab, mutants, coverage and formal: the test command of CI
make test          # the CI gate's runs: unit tests in both simulators, top-level tests in Verilator
make test-all      # every test in the simulator and in Verilator (outside CI)
make test-top      # the top-level tests alone, in both simulators
make lint          # Verilator -Wall and slang, variants A and B
make elab          # synthesis read: no latch, loop, undriven or multiply driven net
make mutants       # planted one-line faults, each applied to a copy of rtl/
make mutant-proofs # eqy equivalence of the waived mutant M024 (outside CI)
make coverage      # line, branch and cover-point counts of the CI Verilator runs
make formal        # SymbiYosys proofs on the small configuration
make perf-decoder  # engine time at d = 13, p = 0.1 % (outside CI)
make ler           # logical failure rates of the reference decoders (outside CI)
make model         # Murphi models of the replay protocol (outside CI, needs rumur)
make model-full    # single-fault sweeps of merges in the reference model (outside CI)
make known         # known failing tests, reported without failing (doc/known_issues.rst)
make test-top_backlog   # 2,000 rounds, eight tiles, four merges at a time (outside CI)
make test-top_recovery  # 2,000 rounds with corrupted packets and RAM upsets, both variants (outside CI)
make synth         # synthesis of both variants on ASAP7 at 480 MHz (outside CI)
make synth-unit    # synthesis of one unit alone, SYNTH_UNIT=psc_tile_decoder by default
make gate-reset    # netlists of B, then A, from X: control outputs known after reset (outside CI)
make gate-top      # top_smoke's case on the netlist of A (outside CI)
make pnr-unit      # layout of one unit to routed wires, PNR_UNIT=psc_health_csr by default (outside CI)
make pnr-eq-unit   # equivalence check of that unit's routed netlist against its RTL (outside CI)
make pnr-eq        # the check's self-test, then the equivalence check of every routed unit (outside CI)
make pnr           # layout and equivalence check of every unit, gate-reset and gate-top (outside CI)
```

`make ci` runs everything under one make, so `make -j N ci` runs at most N
jobs at once, Verilator's C++ compiles and the mutant runs included. In the
CI gate the unit tests run in both simulators, and the top-level tests run
in Verilator, which ran `top_static_a` in 58 CPU seconds against the
simulator's 707 once its model was built (one model per variant and
testbench, about 450 CPU seconds each).
The simulator also runs `top_smoke`, `top_random_init` and the tests that
the mutants run against (`top_mutant`, `top_aborts`, `top_park_end`,
`top_detector_double_a`). `make test-all` runs every test in both.

`bash .ci/run` runs `make ci` the way CI does.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| engine time per graph per window, d = 13, p = 0.1 %, 1,000 windows | p99 below 3,000 cycles | p99 1,125, mean 610, max 1,506 (simulator); p99 1,104 (Verilator) | `make perf-decoder` |
| engine time per graph per window, same with 1 % of rounds erased | none stated | p99 4,561, mean 1,102, max 6,113 (simulator); p99 4,543 (Verilator) | `make perf-decoder` |
| logical failure rate, whole-history over windowed, p = 0.5 % | within a factor of 1.5 | d = 5: 0.972 (60,000 shots); d = 7: 1.009 (120,000 shots) | `make ler` |
| replay protocol model checks | no violation | messages model 1,475,718 states (127 s under load), pipeline model 4,909,294 states, drift models with gaps, all pass | `make model` |
| engine time per graph at the top level, eight tiles at d = 13, p = 0.1 %, 240 graphs | p99 below 3,000 cycles | p99 1,072, mean 578, max 1,161 (both simulators) | `make test-top_eight_d13` |
| syndrome port stalls, eight tiles at d = 13, one round per 480 cycles | none | 0 stall cycles | `make test-top_eight_d13` |
| hold output, eight tiles at d = 13, p = 0.1 %, four overlapping merges, 300 rounds | never asserted | never asserted (0 rising edges) | `make test-top_backlog_short` |
| reaction time from the packet of round E + d to the OUTCOME, same run, 32 merges | at most 3,840 cycles | mean 1,733, max 3,470 cycles (simulator); mean 1,738, max 3,477 (Verilator) | `make test-top_backlog_short` |
| seam engine time per graph, same run, 128 graphs | none stated | p99 939, mean 228, max 1,289 cycles | `make test-top_backlog_short` |
| hold output, the same over 1,995 rounds, 276 merges | never asserted | never asserted (0 rising edges), in Verilator at the commit before this release's changes; not run again since | `make test-top_backlog` |
| reaction time, same run | at most 3,840 cycles | mean 1,791, max 3,425 cycles over 276 merges, same run | `make test-top_backlog` |
| recovery: 1,995 rounds, eight tiles, 1 % of packets corrupted, random single-bit upsets in every RAM kind, variant A with four merges at a time and B without | no frame update lost, every affected round replayed or erased | both variants pass in the simulator: in each, 146 corrupted packets, every one replayed, none erased; single-bit upset reads 117 (A) and 112 (B), each counted; every frame and outcome equal to the model's; hold never asserted; engine time p99 1,145 (A) and 1,115 (B); reaction time max 2,851 cycles over 276 merges (A). Measured before the last changes of the frame unit, the scrubber and the touched list, not run again since | `make test-top_recovery` |
| restart cost in the decoder, done record to job ready, d = 3 to 13 (seed 1) | none stated | after a node-table or detector-word error mean 40.4, max 229 cycles; after a row error mean 9, max 10; after an abort mean 1,027, max 4,100 where the test's planted upsets overflow the upset notes and force the sweep (seed 1; the table upsets now include detector words, and the clear pass writes one cycle later) | `make test-decoder_faults` |
| mutants of the ten units in CI (deliberate one-line faults, 3 or more per unit; 2 in the union-find engine and the frame unit, whose lines of M004 and M035 are gone) | all killed, at most two waived | 29 of 30 killed; M024 survives and is waived with its reason in `dv/mutants/waivers.tsv` (an equivalence proof by eqy, `make mutant-proofs`, did not finish in 40 minutes) | `make mutants` |
| single faults around a merge and split, d = 3 and 5, ZZ and XX | every determined outcome right | 3,940 faults, 0 wrong outcomes, 0 frames off by a logical | `make model-full` (model test `test_seam_replay`; `make test` runs the 1,392 faults at d = 3) |
| formal proofs, two tiles at d = 3 | the five properties of the requirements | commit order, layout changes at round boundaries and frame updates proved by k-induction (depth 6, 6 and 4); chain bound and cluster parity checked on the union stage for 20 cycles only, not proved | `make formal` |
| line and branch coverage of the RTL over the CI Verilator runs | 90 % of lines and of branches | lines 98.9 %, branch points 98.6 % over 179 Verilator runs, each source line or branch point counted once over its instances; every unit at 95 % or more of both; all 63 cover points of the test plan hit. Counted once per instance, 83.2 % of branch points (`doc/known_issues.rst`) | `make coverage` |
| CI time, `bash .ci/run` on 8 cores, empty HOME | 30 minutes on 8 cores, 200 CPU minutes | 37 min 47 s (`make ci` 2,267 s) and 297.9 CPU minutes (288.1 user, 9.8 system, from the run's `times` line), in a clean clone of commit a282956 with an empty HOME on an otherwise idle machine; every target passed. Both figures miss (`doc/known_issues.rst`, CI time) | `bash .ci/run` |

## Synthesis

`make synth` synthesizes `psc_top` flat for ASAP7 at the slow corner (SS,
RVT) at 480 MHz (2,083 ps), with every 39-bit RAM whose depth is a multiple of
2,048 words on the platform's `fakeram7_2048x39` macros, every RAM of up to
256 words of up to 32 bits on a `fakeram7_256x32` and every RAM of up to 128
words of 33 to 64 bits on a `fakeram7_128x64`, and prints worst
slack, total negative slack, cell area, macro count and the worst path of each
unit. The slack is the synthesis tool's timing of the netlist with an ideal
clock and before buffering. The layout section gives the units after routing.
The figures below are of commit 4dedc6e. The one later RTL commit, fff157e,
moved the round compare and the merge slot numbering of several units into the
package without a change of logic, and was not synthesized or laid out again.

| variant | cells (registers) | cell area, of which macros | macros | worst slack | total negative slack | layout estimate of the tool |
|---|---|---|---|---|---|---|
| A | 1,187,162 (235,829) | 621,277 um2, 446,407 um2 | 129 x 2048x39, 20 x 256x32, 20 x 128x64 | -154.8 ps | -19,496 ps | met, 8 ps to spare |
| B | 904,353 (183,980) | 493,282 um2, 359,809 um2 | 104 x 2048x39, 16 x 256x32, 16 x 128x64 | -98.1 ps | -365 ps | met, 4 ps to spare |

Worst path of each unit that misses, from the same runs:

| variant | unit | slack | logic depth | path |
|---|---|---|---|---|
| A | scheduler | -154.8 ps | 33 | seam job queue entry's valid flag to an entry's lookup bank (`u_seam_sched.valid_q` to `bank_last_q`) |
| A | frame unit | -38.6 ps | 22 | merge unit's folded flag to its outcome value (`folded_q` to `value_q`) |
| B | decoders | -98.1 ps | 20 | union-find graph's parked push count to its word mask (`u_parked.push_count_q` to `words_q`) |
| B | scheduler | -5.8 ps | 30 | current round to a tile window's deadline compare (`round_q` to `u_deadline.elapsed_far_q`) |

Every other unit meets the clock in both variants (link receiver +49.5 and
+38.9 ps, command controller +35.0 and +132.6 ps, builder +48.0 and +4.2 ps,
window store +177.8 and +16.6 ps, decoders +17.6 ps in A, frame unit +91.2 ps
in B). Both variants miss 480 MHz before placement, and A misses it by more
than the -85.5 ps that the tree before this release's changes gave. The paths
that this release's changes added or lengthened (the frame unit's hold queue
drain, the row reader's word mask, the tile scheduler's span rule, its
READOUT tag compare, the builder's rebuild slot check and the link receiver's
scan) were mended in the RTL and no longer show. The seam scheduler path of A
showed at -141.8 ps in a run of this release's tree before the seam scheduler
was changed, and at -9.9 ps in another, so the result of the tool moves by
more than 100 ps between runs of nearly the same text; `doc/known_issues.rst`
(Timing at 480 MHz) gives the attempts. The tool's layout estimate, which
adds wires, the clock tree and buffers and repairs the nets of high fan-out,
met the clock in both, but it is not a sign-off figure. This release's
changes added 14,369 registers to A (221,460 before).
`tools/README.rst` names the tool and its options.

## Layout

`psc_top` has over a million cells, so `make pnr` lays it out unit by unit,
as the requirements allow for a block past 40,000 cells. Each of the nine
units in `PNR_UNITS` is synthesized alone, as `make synth-unit` does, and
taken through the stock OpenROAD-flow-scripts on ASAP7 to detailed routing,
one layout at a time. Every unit uses the same layout settings,
`syn/config.mk`, and the same constraints, `syn/psc_unit.sdc`. The flow
repairs timing at the slow corner. The routed design is then extracted once
and timed on its wires with propagated clocks at the slow corner (SS,
0.63 V, 100 C) and the fast one (FF, 0.77 V, 25 C).

The clock is 480 MHz (2,083 ps) at both corners. Every input but the clock
has a maximum delay of 400 ps and a minimum of 20 ps, and every output a
maximum of 400 ps and a minimum of -15 ps, which stand for the other unit's
register and the wire between them. The reset input is timed as a data input,
so the recovery and removal checks of every register count in the setup and
hold slack, with the reset tree that the flow builds.

`make pnr-unit` fails on an unrouted net, a violation left by the router,
negative setup or hold slack at either corner, a gap in the constraints, or a
report that is missing or cannot be parsed. `make pnr-eq-unit` then proves the
routed netlist equal to the unit's RTL, with the RAM macros compared at their
pins and the registers of the reference free to start in any state, and
passes only on a proof. `make pnr-eq` runs a self-test first, in which an
output buffer of one routed netlist is turned into an inverter and must be
found unequal. `tools/README.rst` names the tools and options.

The table gives the results of the layouts, the equivalence proofs and the
self-test of `make pnr`, which found the changed netlist unequal. Every
target of `make pnr` was run on this release's RTL, in several make calls
rather than one, so that the first six units could be laid out while the
tile scheduler still changed: `psc_health_csr`, `psc_cmd_ctrl`,
`psc_link_rx`, `psc_frame_out`, `psc_det_build` and `psc_win_store`, and the
self-test, at commit 75387e6, and `psc_win_sched`, `psc_seam_decoder` and
`psc_tile_decoder` at commit 4dedc6e. The only RTL files that differ between
the two commits are the tile scheduler and its checker, which none of the
first six units contains. Commit fff157e, after both, was not laid out (see
the synthesis section). The units have their default parameters, which are
those of variant A. Slacks are in ps, and the layout time and memory are those
of the flow on four threads, on a machine shared with other jobs.

| unit | cells (macros) | routed nets | router DRC | setup, slow | hold, slow | setup, fast | hold, fast | equivalence | layout time, memory |
|---|---|---|---|---|---|---|---|---|---|
| `psc_health_csr` | 11,089 | 11,695 of 11,695 | 0 | 577.7 | 46.0 | 1,149.4 | 13.9 | equal, 5 s | 45 s, 0.3 GB |
| `psc_cmd_ctrl` | 32,133 | 32,478 of 32,478 | 0 | 660.6 | 62.6 | 1,248.0 | 28.9 | equal, 11 s | 95 s, 0.7 GB |
| `psc_link_rx` | 100,180 | 104,324 of 104,324 | 0 | 189.1 | 62.7 | 991.3 | 26.6 | equal, 54 s | 239 s, 1.5 GB |
| `psc_frame_out` | 179,734 | 180,641 of 180,641 | 0 | 59.0 | 69.3 | 928.1 | 29.2 | equal, 110 s | 382 s, 2.6 GB |
| `psc_win_sched` | 216,894 | 232,918 of 232,918 | 0 | 62.0 | 50.5 | 756.8 | 21.2 | equal, 190 s | 388 s, 3.2 GB |
| `psc_det_build` | 138,000 | 141,705 of 141,705 | 0 | 68.3 | 59.2 | 724.9 | 23.1 | equal, 41 s | 393 s, 2.2 GB |
| `psc_win_store` | 34,788 (9) | 36,450 of 36,450 | 0 | 194.7 | 61.3 | 757.8 | 6.4 | equal, 9 s | 110 s, 1.0 GB |
| `psc_seam_decoder` | 64,389 (16) | 65,317 of 65,317 | 0 | 30.2 | 65.0 | 927.2 | 14.5 | equal, 66 s | 227 s, 1.5 GB |
| `psc_tile_decoder` | 76,059 (16) | 76,917 of 76,917 | 0 | 367.1 | 58.3 | 1,080.5 | 16.7 | equal, 79 s | 142 s, 1.6 GB |

Every unit is routed with no violation and meets setup and hold at both
corners, and every routed netlist was proved equal to its RTL. The cells
exclude fillers, taps and decaps. The reset's recovery and removal checks are
part of these setup and hold figures. The frame unit has 179,734 cells, against
127,548 before this release's changes to its hold queue.

These runs do not cover the top. The wires and clock tree between the units,
the reset synchronizer, the three event mergers and the top's own logic
have not been laid out, and the port delays are budgets, not measured
wires. Variant B has not been laid out. The flow stops at routing, so there
is no fill, GDS or sign-off DRC and LVS. `doc/known_issues.rst` lists these
gaps. No ECO or metal change was made, and the tree holds no script for one.

## Netlist simulation

`make gate-reset` and `make gate-top` simulate the netlist that `make synth`
writes, with the platform's cell models and the testbench's macro models,
in the simulator's four-state mode and without cell delays, so every register
and RAM word starts as X. Both synthesize the variant first when its netlist
is out of date, and `GATE_NETLIST_A` or `GATE_NETLIST_B` names a netlist made
elsewhere. `tools/README.rst` gives the options and the checks.

`make gate-reset` holds the reset for 10 cycles, releases it and runs 4,500
cycles with idle inputs, through the RAM sweep and the opening of the ports.
It fails on one X or Z bit in any of the twelve valid, ready, hold and
response-code outputs, sampled between edges from the second edge of the
reset on. A self-test runs first and passes only when a run with
`hold_logical_clock_o` forced to X in cycle 20 fails on exactly that sample.
`make gate-top` runs the `top_smoke` case with the testbench built without
its taps on RTL names (`PSC_TB_NETLIST`). Every check at the ports runs:
result words, FRAME replies, register reads, counters, port timing after
reset and the stream assertions. The commit records, the engine times, the
RAM upset injector, the cover points and the checkers bound into the RTL do
not run on the netlist, and the bench refuses a case that needs them.

| run | cells, as `make synth` counts them | result | wall clock, peak memory |
|---|---|---|---|
| `gate-reset`, B | 904,353 | self-test passes; 54,096 checks pass, every control output known, no assertion fails | 58 s, 1.9 GB |
| `gate-reset`, A | 1,187,162 | self-test passes; 54,096 checks pass, no assertion fails | 76 s, 2.7 GB |
| `gate-top`, A, `smoke_a.vec` | 1,187,162 | 2,178 checks at the ports pass, no assertion fails | 39 s, 3.1 GB |

These runs used the netlists of the synthesis section's `make synth` (commit
4dedc6e), on a machine shared with other jobs. The cells run without delays,
so no timing is checked.

## Documents

- `doc/architecture.rst`: the microarchitecture.
- `doc/decoding.rst`: lattice conventions, graphs and the decoding rules with
  every tie-break.
- `doc/interface.rst`: ports, packets, commands, results and registers.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/known_issues.rst`: the one list of missing features and known weaknesses.
