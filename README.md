# Forsythia-TF

Forsythia-TF is a Level-1 track trigger for one sector of a drift chamber with six superlayers of six
layers. It takes one hit frame per 32 cycles on six 64-bit lanes, finds superlayer segments by shift-and-sum,
pairs them into region segments, links them through a road table and fits each road with a linear fit. Every
frame leaves as one status record and up to 16 track records on a 64-bit AXI4-Stream port, at one fixed
latency. Registers and tables are reached over AXI4-Lite. The design is hand-written SystemVerilog for one
480 MHz clock in ASAP7.

```
 lanes x6 --> lane_rx x6 --> aligner --> wire_mask --> noise_filter --> seg_finder x6 --> suppressor x6
                                                                                             |
 AXI4-Stream <-- out_fifo <-- record_fmt <-- track_fitter <-- road_linker <-- compactor <-- region_pairer x3
                                                 |                |
 AXI4-Lite --> axil_slave --> regs --+-- config bus to shift table, masks, roads, coefficients, spy
                                     +-- counters, error log, interrupt, scrubber, spy buffer
```

## Features

- Lane receivers with CRC-32 check, frame-number continuity, cadence check, time-out and resynchronization.
- Sector frame assembly over an 8-cycle skew window with zero-fill and a status code per lane.
- Double-buffered dead and hot wire masks, with dead wires credited as hits up to a programmable limit.
- Noise filter with programmable bleed width and layer minimum.
- Segment finder with a run-time table of 16 slope patterns (8 in the small build), one pattern per cycle.
- Neighbour suppression, region pairing over 16 phi offsets, 8 region segments kept per region.
- Road linker over two SECDED-protected banks of 8,192 roads, one wide read per inner segment.
- Linear track fit from 1,024 SECDED-protected coefficient classes, rounded and saturated to 16 bits.
- Hitless bank swaps, background scrubbing, error log, interrupt and a spy buffer for one frame.
- A 64-frame output FIFO that drops whole frames and reports every dropped or lost frame in a gap record.
- Two builds from one source: large (256 wires per layer) and small (128 wires per layer).

The interface specification is `doc/interface.rst`, the architecture guide `doc/architecture.rst`, the
verification plan `doc/verification.rst`, the review table `doc/design_review.rst` and the open items
`doc/known_issues.rst`. The C register header is `sw/fsy_regs.h`. Which tool runs each step, and the tools'
versions, are in `tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the large build with seed 1 unless the row
says otherwise. The targets are the requirements' figures.

| Quantity | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last input beat to last output beat, 8 segments per region and 16 tracks per frame at one frame per 32 cycles | one value, at most 160 cycles | 152 cycles on all 48 frames | `make test TESTS=test_tracks` (`test_latency_caps`) |
| Segment misses, 5,000 tracks per superlayer, 5% per-layer inefficiency, threshold 4 | within the binomial 99% interval around 11.15, which is 4 to 21 | 10, 9, 11, 10, 6, 10 | `make test TESTS=test_segments` (`test_efficiency`) |
| Segment efficiency with 10% of one superlayer's wires dead and masked | within 1% of the clean run | 0.9984 against 0.9984 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Fake segments per frame in that superlayer | printed | 0.384 with dead wires, 0.028 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Tracks with both superlayer segments found that a region segment keeps, stereo wires skewed by 6 degrees, 1,200 tracks | at least 99% | 0.9992 (1,196 of 1,197) | `make test TESTS=test_pairing` |
| The same on the small build | at least 99% | 1.0000 (1,197 of 1,197) | `make test TESTS=test_pairing BUILD=small` |
| Fake region segments per frame in that run | printed | 0.000 in both builds | `make test TESTS=test_pairing` |
| Recovery after a CRC error or a lane loss | bit-exact within 4 frames of the lane's first good frame | met | `make test TESTS=test_lanes` |
| Regression, top-level and unit tests, both builds | every test passes | 78 passed, 0 failed | `make test` |
| Line and branch coverage of `rtl/` | 90% each | 99.9% of lines, 99.8% of branches | `make coverage` |
| Proofs of frame-order conservation | every task passes | 5 of 5: aligner unbounded (its anchor check bounded at 40 cycles), output FIFO bounded at 14 cycles | `make formal` |
| Layout of the small build, unit by unit, at 480 MHz | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to the RTL | 13 of 17 units met; the wire mask, noise filter, suppressor and spy buffer miss hold (worst -296 ps) | `make pnr` |
| Setup slack at 480 MHz, slow corner (ASAP7 RVT SS), synthesized netlist with ideal clock | no negative slack | worst +30.2 ps, 1,424,011 cells, 262,320 flip-flops, 290,473 um2 with 29 RAM macros | `make synth` |
| The same on the small build | no negative slack | worst +76.3 ps, 765,192 cells, 144,840 flip-flops, 199,628 um2 | `make synth BUILD=small` |
| Mutation table, 30 deliberate one-line bugs | each killed, at most two waived | 29 killed, 1 proved equivalent | `make mutants` |

The table gives each check's CPU time (user and system, children included), measured by timing its make
target with two jobs on the development machine. The proofs were timed on an earlier commit, whose aligner
had two frame buffers a lane. `.ci/run` prints the same figure for every check it runs, and it runs the
proofs beside the simulations, so about 3,700 CPU seconds should take about half an hour on a 2-core
machine. The whole of `.ci/run` has not been timed on a 2-core machine.

| Check | CPU seconds | Measured by |
| --- | --- | --- |
| Lint, both builds | 32 | `make lint` |
| Elaboration, both builds | 10 | `make elab` |
| Regression, 103 tests | 919 | `make test JOBS=2` |
| Proofs, 5 tasks | 1,370 | `make formal JOBS=2` |
| Mutation table, 30 rows | 577 | `make mutants MUTANT_JOBS=2` |
| Coverage | 808 | `make coverage JOBS=2` |

## Layout

`make pnr` lays out each unit of the small build on its own at 480 MHz, with the port delays of `syn/fsy.sdc`,
and times the routed and extracted layout at the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC,
0.77 V, 25 C) of ASAP7. A unit that `fsy_top` instantiates several times is laid out once. The register block
is laid out as the four modules that `fsy_top` instantiates (`fsy_axil_slave`, `fsy_regs`, `fsy_scrubber` and
`fsy_spy`), and the two-register reset synchronizer is not laid out. The whole small build has not been laid
out.

The table gives the last `make pnr` run of each unit. Slack is in ps, and the cell count includes the buffers
that placement, clock tree and hold repair add. Run times are wall-clock times of the layout flow with 4 threads
on a shared 8-core machine.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Run time (s) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: |
| `fsy_lane_rx` | 2,131 | 0 | 318 | 48.0% | 182.6 | 24.9 | 915.8 | 15.2 | 0 | 0 | proved | 63 |
| `fsy_aligner` | 112,856 | 0 | 14,630 | 50.6% | 314.5 | 32.1 | 1020.6 | 2.7 | 0 | 0 | proved | 556 |
| `fsy_wire_mask` | 209,262 | 0 | 26,506 | 57.0% | 344.6 | -155.1 | 1018.6 | -102.8 | 0 | 0 | proved | 346 |
| `fsy_noise_filter` | 121,124 | 0 | 13,997 | 25.5% | 593.0 | -296.1 | 1131.6 | -165.0 | 0 | 0 | proved | 798 |
| `fsy_shift_table` | 1,657 | 0 | 233 | 48.5% | 1006.1 | 14.4 | 1322.2 | 10.0 | 0 | 0 | proved | 58 |
| `fsy_seg_finder` | 29,652 | 0 | 3,275 | 57.5% | 753.7 | 43.9 | 1214.1 | 10.5 | 0 | 0 | proved | 100 |
| `fsy_suppressor` | 30,385 | 0 | 3,534 | 59.1% | 906.6 | -103.1 | 1263.5 | -57.7 | 0 | 0 | proved | 178 |
| `fsy_region_pairer` | 85,700 | 0 | 9,312 | 61.0% | 538.7 | 58.4 | 1115.1 | 15.2 | 0 | 0 | proved | 497 |
| `fsy_compactor` | 69,298 | 0 | 7,501 | 32.3% | 214.2 | 54.8 | 956.4 | 13.8 | 0 | 0 | proved | 545 |
| `fsy_road_linker` | 28,581 | 8 | 31,041 | 41.0% | 728.8 | 40.6 | 1209.1 | 7.9 | 0 | 0 | proved | 294 |
| `fsy_track_fitter` | 23,544 | 11 | 40,569 | 40.8% | 335.7 | 38.8 | 991.1 | 7.5 | 0 | 0 | proved | 115 |
| `fsy_record_fmt` | 48,563 | 0 | 6,387 | 45.4% | 334.6 | 54.4 | 1013.0 | 13.8 | 0 | 0 | proved | 240 |
| `fsy_out_fifo` | 10,632 | 6 | 18,104 | 41.1% | 215.3 | 47.5 | 924.0 | 11.3 | 0 | 0 | proved | 93 |
| `fsy_axil_slave` | 835 | 0 | 104 | 62.8% | 782.6 | 17.2 | 988.7 | 13.7 | 0 | 0 | proved | 50 |
| `fsy_regs` | 30,968 | 0 | 4,153 | 45.1% | 372.4 | 42.4 | 1026.9 | 6.9 | 0 | 0 | proved | 232 |
| `fsy_scrubber` | 569 | 0 | 78 | 49.0% | 1088.4 | 3.6 | 1345.0 | 5.5 | 0 | 0 | proved | 54 |
| `fsy_spy` | 18,966 | 4 | 13,210 | 33.1% | 153.5 | -37.0 | 871.5 | -65.9 | 0 | 0 | proved | 242 |

The aligner, wire mask, noise filter, region pairer and compactor have more than 40,000 cells after
synthesis. They are laid out whole, because none has a size parameter and none splits into sub-units below
40,000 cells (the aligner's lane buffers alone have about 49,000). The noise filter and the compactor get a core
utilization of 15% and 25% in place of 40%, so that the die edge holds all of their ports.

Units with many input ports that feed registers or RAMs through a few gates miss hold. The constraints launch
an input at the ideal clock edge plus 40 ps, while the capturing register sits behind 150 ps to 350 ps of
clock tree. Hold repair stops at its buffer limit with thousands of ends still short, and a second run of the
spy buffer at 30% utilization and a placement density of 0.45 did not close it either. Its row in the table is
that second run. The first, at the settings of `syn/config.mk`, missed hold by 36 ps at WC and 53 ps at BC.
Inside the block these inputs come from registers behind the same clock tree, but no layout has shown that.

## Running the checks

You need Verilator, slang, Verible and the team's simulation, synthesis, layout
and equivalence tools on PATH, and Python 3.11 with the packages that
`.ci/run` installs. Run every command from the repository root. Results and
logs go to `build/`, which git ignores.

| Command | What it checks |
| --- | --- |
| `make lint elab test formal mutants coverage` | The full set of checks that CI runs, in that order |
| `make lint` | Verilator `-Wall` and slang on the large and the small build |
| `make elab` | The elaboration check on both builds, refusing latches, loops and undriven or multiply driven nets |
| `make test` | Every cocotb test module on the simulator, on the large build and on the small build where a module asks for it |
| `make test TESTS=name` | One test module, named with or without its `test_` prefix |
| `make test BUILD=small` | Only the modules that run on the small build |
| `make test SIM=verilator` | The same modules under Verilator |
| `make test SEED=n` | Another seed for the random initial state and for cocotb |
| `make format-check` | The Verible format of the RTL |
| `make mutants` | Every row of the mutation table in `doc/mutants.rst`, each a deliberate bug applied to a copy of the RTL (`UNITS=` picks units, `make mutants-draw` adds rows) |
| `make synth` | Synthesis of the large build at the slow corner (`BUILD=small` for the small build, `SYNTH_TOP=` for one unit), into `build/synth/<build>/<top>/` with the netlist and `report.txt`. It fails on negative setup slack, a latch, an unmapped cell, a black box other than the RAM macros and a report it cannot read (see `tools/README.rst`) |
| `make pnr` | Layout of every unit of the small build with the stock OpenROAD flow and the settings in `syn/`, outside CI, into `build/pnr/<unit>/` (`PNR_UNIT=` for one unit), with `FLOW_HOME` set to the flow's `flow` folder. Each unit is synthesized, placed and routed, and its routed netlist is proved equal to the RTL. `scripts/pnr_report.py` prints one line a unit and fails on a missing or unreadable report, negative setup or hold slack at the slow (WC) or fast (BC) corner, a router DRC violation, an unrouted net and a failed equivalence proof |
| `make formal` | Every proof in `formal/`, with each task's outcome and depth; an undecided proof fails (see the guide "Proofs and coverage") |
| `make coverage` | The module runs that reach some line or branch arm that no other run reaches (`COVERAGE_TESTS` on the large build and `COVERAGE_TESTS_SMALL` on the small build) under Verilator with line coverage, then line and branch coverage of `rtl/` against the 90% target, with the exclusions in `dv/coverage_exclusions.txt`. A test that fails under Verilator fails the check |
| `.ci/run` | What CI runs, after installing the Python packages |

`make test` prints one line a module as it runs and ends with the line
`N passed, N failed`. A module fails when a test fails, when the simulator
reports an error or a failed assertion, and when it writes no results. A test
marked `expect_fail=True` (a listed known issue) counts as passed while it
fails and as failed once it passes, and a line above the last says how many
such tests failed as expected. Each module's line also gives its CPU time.

A top-level test module is `dv/tests/test_*.py` and runs on `fsy_top`. A unit
test module is `dv/unit/<unit>/test_*.py`. The first word of the file
`dv/unit/<unit>/toplevel` names its toplevel, and SystemVerilog files in that
folder join the sources. A module runs on the large build unless it sets
`BUILDS = ["large", "small"]` at module level, and `TOPLEVEL = "name"` there
overrides the toplevel. Tests find `dv/tb/` and `dv/model/` on their Python path
and the build name in the environment variable `FSY_BUILD`.
