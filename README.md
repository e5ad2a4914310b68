# Pescara-QEC

Pescara-QEC is an ASIC block that decodes the syndrome stream of up to eight
rotated surface-code patches with union-find, in spatially and temporally
parallel windows, and tracks the Pauli frame of every patch. It is written in
SystemVerilog for one 480 MHz clock on ASAP7. Variant A (`SURGERY_EN=1`) adds
lattice surgery between neighbouring tiles; variant B (`SURGERY_EN=0`) is the
quantum-memory build without merges.

This release holds the specification and seven of the ten units, each tested
at unit level. The detector builder, the window scheduler, the frame and
outcome unit and the top level are not built yet, so the block cannot yet be
driven end to end. The status table below says what exists and what it was
tested with.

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
| adjacency generator `psc_adj_gen` | built | `adj_gen` (every node at every odd d against edges derived from stabilizer supports) |
| union-find engine `psc_uf_engine`, peeling unit `psc_peel`, tile decoder `psc_tile_decoder` | built, tile windows only | `decoder_windows`, `decoder_faults`, `decoder_mutant` (bit for bit against the reference model) |
| command and layout controller `psc_cmd_ctrl` | built | `cmd_ctrl_a`, `cmd_ctrl_b`, `cmd_far_round` |
| link receiver `psc_link_rx` | built | `link_directed` (each counterexample of the protocol model as a case), `link_random` |
| window store `psc_win_store`, without the seam store | built | `store_directed`, `store_random` |
| health and CSR unit `psc_health_csr` | built | `health_csr_a`, `health_csr_b`, `health_csr_soak` |
| detector builder, window scheduler, frame and outcome unit, seam decoders, top level | not built | |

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
- SECDED on the node tables. An uncorrectable word stops the window, which
  releases nothing and can be dispatched again. A clear pass over the touched
  words between windows and a full sweep after reset, abort or restart.
- Command checks against the projected tile state in both variants, per-tile
  timed queues and the layout table with its shadow record.
- Syndrome intake at line rate with a 128-bit-per-cycle CRC-32, the
  current-round timer anchored to the stream, replay requests, retries and
  erasure at the deadline, following the replay protocol that was
  model-checked in Murphi.
- Window store banks with SECDED on every word, a fixed-priority arbiter and a
  scrubber whose write-back a functional write cancels.
- The AXI4-Lite register file with counters, the fault log and the hold
  output.

## Build and test

You need Verilator 5.052, slang, Python 3 with NumPy, the team simulator and
the synthesis tool on the `PATH`; `tools/README.rst` lists the versions and
which tool runs each step.

```
make ci            # lint, test, elab and mutants: the test command of CI
make test          # unit tests in the simulator and in Verilator, plus script tests
make lint          # Verilator -Wall and slang, variants A and B
make elab          # synthesis read: no latch, loop, undriven or multiply driven net
make mutants       # planted one-line faults, each applied to a copy of rtl/
make perf-decoder  # engine time at d = 13, p = 0.1 % (outside CI)
make ler           # logical failure rates of the reference decoders (outside CI)
make model         # Murphi models of the replay protocol (outside CI, needs rumur)
```

`bash .ci/run` runs `make ci` the way CI does.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| engine time per graph per window, d = 13, p = 0.1 %, 1,000 windows | p99 below 3,000 cycles | p99 1,137, mean 605, max 1,564 (simulator); p99 1,115 (Verilator) | `make perf-decoder` |
| logical failure rate, whole-history over windowed, p = 0.5 % | within a factor of 1.5 | d = 5: 0.972 (60,000 shots); d = 7: 1.009 (120,000 shots) | `make ler` |
| replay protocol model checks | no violation | messages model 5,216,408 states, pipeline model 4,909,294 states, both pass | `make model` |
| mutants of the units in CI (deliberate one-line faults, 3 per built unit) | all killed | 21 of 21 killed | `make mutants` |

The other targets of the requirements (backlog, reaction time, recovery)
need the top level and have not been measured.

## Documents

- `doc/architecture.rst`: the microarchitecture.
- `doc/decoding.rst`: lattice conventions, graphs and the decoding rules with
  every tie-break.
- `doc/interface.rst`: ports, packets, commands, results and registers.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/known_issues.rst`: the one list of missing features and known weaknesses.
