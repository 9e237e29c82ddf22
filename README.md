# Forsythia-TF

Forsythia-TF is a Level-1 track trigger for one sector of a drift chamber with six superlayers of six
layers. It takes one hit frame per 32 cycles on six 64-bit lanes, finds superlayer segments by shift-and-sum,
pairs them into region segments, links them through a road table and fits each road with a linear fit. Drift
times sent in the lane frames refine each segment's position to 1/16 of a cell before the fit. Every
frame leaves as one status record and up to 16 track records on a 64-bit AXI4-Stream port, at one fixed
latency. Registers and tables are reached over AXI4-Lite. The design is hand-written SystemVerilog for one
480 MHz clock in ASAP7.

This is release 1.1, which adds drift-time refinement and which the BUILD register gives as major version 1,
minor version 1. Its open items are listed in `doc/known_issues.rst`.

```
 lanes x6 --> lane_rx x6 --> aligner --> wire_mask --> noise_filter --> seg_finder x6 --> suppressor x6
                                |                                                            |
                                | entry lists                                                v
                                +-----------------------> drift_refine <-- compactor <-- region_pairer x3
                                                              |                |
                                                  corrections v                v
 AXI4-Stream <-- out_fifo <-- record_fmt <--------------- track_fitter <-- road_linker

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
- Optional time beats in each lane frame, with up to 24 drift-time entries, checked by the CRC.
- Drift-time refinement of both superlayer segments of every kept region segment, from programmable nominal
  crossings and a distance table, beside the road linker so that it adds no latency.
- Linear track fit from 1,024 SECDED-protected coefficient classes on offsets in 1/16 cell, rounded and
  saturated to 16 bits.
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
| The same with six time beats on every lane frame (32 beats, no idle cycle) and refinement on, both builds | one value, at most 160 cycles | 152 cycles on all 48 frames of each build | `make test TESTS=test_drift` (`test_drift_full_rate`) |
| RMS error of a segment's layer-0 position, 1,002 generated tracks with a drift time on every hit | refined at most half the unrefined (cell) figure | 0.1037 cell refined against 0.2889 cell (ratio 0.36) | `make test TESTS=test_drift` (`test_drift_resolution`) |
| The same on the small build | refined at most half the unrefined figure | 0.0785 cell against 0.2855 cell (ratio 0.27) | `make test TESTS=test_drift BUILD=small` (`test_drift_resolution`) |
| Segment misses, 5,000 tracks per superlayer, 5% per-layer inefficiency, threshold 4 | within the binomial 99% interval around 11.15, which is 4 to 21 | 10, 9, 11, 10, 6, 10 | `make test TESTS=test_segments` (`test_efficiency`) |
| Segment efficiency with 10% of one superlayer's wires dead and masked | within 1% of the clean run | 0.9984 against 0.9984 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Fake segments per frame in that superlayer | printed | 0.384 with dead wires, 0.028 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Tracks with both superlayer segments found that a region segment keeps, stereo wires skewed by 6 degrees, 1,200 tracks | at least 99% | 0.9992 (1,196 of 1,197) | `make test TESTS=test_pairing` |
| The same on the small build | at least 99% | 1.0000 (1,197 of 1,197) | `make test TESTS=test_pairing BUILD=small` |
| Fake region segments per frame in that run | printed | 0.000 in both builds | `make test TESTS=test_pairing` |
| Recovery after a CRC error or a lane loss | bit-exact within 4 frames of the lane's first good frame | met | `make test TESTS=test_lanes` |
| Regression, top-level and unit tests, both builds | every test passes | 158 passed, 0 failed | `make test` |
| Reference model self-tests | every test passes | 73 passed | `make test-model` |
| Line and branch coverage of `rtl/` | 90% each | 99.9% (2,894 of 2,897) of lines, 99.8% (1,847 of 1,851) of branches | `make coverage` |
| Proofs of frame-order conservation and of the receiver's overrun rule | every task passes | 5 of 5: aligner unbounded (its anchor check bounded at 40 cycles), output FIFO bounded at 14 cycles | `make formal` |
| Layout of the small build, unit by unit, at 480 MHz | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to the RTL | 16 of 18 units met, the 9 new and changed units on the release 1.1 RTL; the noise filter and the wire mask miss hold at input ports in their release 1.0 layouts (best -241 ps and -143 ps at WC), every unit routed with no DRC violation and proved equal | `make pnr` |
| Layout of the whole small build at 480 MHz, release 1.0 logic | the same, proved unit by unit | met: every net routed, no DRC violation, worst setup +139.9 ps (WC), worst hold +0.7 ps (BC), ports timed against an ideal clock | `make pnr PNR_UNIT=fsy_top` |
| Setup slack at 480 MHz, slow corner (ASAP7 RVT SS), synthesized netlist with ideal clock | no negative slack | worst +31.9 ps, TNS 0, 1,536,967 cells, 282,657 flip-flops, 308,262 um2 with 31 RAM macros | `make synth` |
| The same on the small build | no negative slack | worst +109.6 ps, TNS 0, 869,565 cells, 164,686 flip-flops, 216,883 um2 with 31 RAM macros | `make synth BUILD=small` |
| Synthesized netlist equal to the RTL | proved | release 1.1: every routed unit of the small build that was laid out again, proved with `make pnr`; release 1.0: every unit and parameter set of both builds and the top against its units. `make equiv-units` was not run on release 1.1 | `make pnr`, `make equiv-units` |
| Synthesized small build from an unknown start | every control output known after reset | met | `make gatelevel` (`test_reset_from_unknown`) |
| Synthesized small build, frames to records | bit-exact with the model | met: 4 frames with 6 tracks bit-exact at latency 152, with time beats and refinement off, in 2,125 s of simulation | `make gatelevel` (`test_tracks_gate_level`) |
| Mutation table, 42 deliberate one-line bugs (12 on the lines of drift-time refinement) | each killed, at most two waived | 40 killed, 2 proved equivalent | `make mutants` |
| Whole of CI on 2 cores | about half an hour | 39 minutes, 166 passed, 0 failed | `.ci/run` |

Every figure in the table above that CI checks was measured by one run of `.ci/run` on the release 1.1 RTL, in
a fresh clone with an empty HOME, held to 2 cores, which took 39 minutes. That is more than the half hour that
CI aims at, because the regression grew to 158 tests and the mutation table to 42 rows. Synthesis, layout,
equivalence and the gate-level tests run outside CI. The synthesis and layout figures were measured on the
release 1.1 RTL before the refinement unit's range assertion was written as two compares, a change that
synthesis drops with the assertion, and `make synth` took 456 seconds for the large build and 164 for the
small one with 6 threads. The gate-level tests ran on a small-build netlist synthesized from the release 1.1
RTL. `.ci/run` prints each check's CPU time (user and system, children included), and that run gave these:

| Check | CPU seconds | Measured by |
| --- | --- | --- |
| Lint, both builds | 33 | `make lint` |
| Elaboration, both builds | 10 | `make elab` |
| Regression, 158 tests | 1,692 | `make test` |
| Model self-tests | 23 | `make test-model` |
| Proofs, 5 tasks, beside the regression | 869 | `make formal` |
| Mutation table, 42 rows | 809 | `make mutants` |
| Coverage | 1,095 | `make coverage` |

## Layout

`make pnr` lays out each unit of the small build on its own at 480 MHz, with the port delays of `syn/fsy.sdc`,
and times the routed and extracted layout at the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC,
0.77 V, 25 C) of ASAP7. A unit that `fsy_top` instantiates several times is laid out once. The register block
is laid out as the four modules that `fsy_top` instantiates (`fsy_axil_slave`, `fsy_regs`, `fsy_scrubber` and
`fsy_spy`), and the two-register reset synchronizer is not laid out. `make pnr PNR_UNIT=fsy_top` lays out
the whole small build with the same settings and constraints, and its row closes the table.

The table gives one `make pnr` run of every unit and constraints. The last column names the release whose
RTL was laid out. The units that drift-time refinement added or changed were laid out again on the release
1.1 RTL. The other units changed only in the width of the frame control they pass on (one bit for the
refinement enable) and were not laid out again. Slack is in ps, and the cell count includes the buffers that
placement, clock tree and hold repair add. Run times are wall-clock times of the layout flow with 1 to 3
threads on a shared 8-core machine, which for the release 1.1 rows was heavily loaded.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Run time (s) | RTL |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: | --- |
| `fsy_lane_rx` | 2,144 | 0 | 321 | 48.5% | 335.2 | 30.8 | 1189.9 | 10.4 | 0 | 0 | proved | 114 | 1.1 |
| `fsy_aligner` | 158,141 | 0 | 20,689 | 50.3% | 320.3 | 38.5 | 1021.0 | 6.7 | 0 | 0 | proved | 497 | 1.1 |
| `fsy_wire_mask` | 210,291 | 0 | 26,528 | 57.2% | 437.3 | -142.6 | 1062.8 | -93.8 | 0 | 0 | proved | 568 | 1.0 |
| `fsy_noise_filter` | 120,573 | 0 | 13,934 | 25.5% | 491.5 | -241.3 | 1082.9 | -140.9 | 0 | 0 | proved | 353 | 1.0 |
| `fsy_shift_table` | 4,938 | 0 | 695 | 48.3% | 962.7 | 46.1 | 1291.2 | 20.6 | 0 | 0 | proved | 128 | 1.1 |
| `fsy_seg_finder` | 29,709 | 0 | 3,285 | 57.7% | 844.5 | 48.1 | 1241.5 | 13.2 | 0 | 0 | proved | 154 | 1.0 |
| `fsy_suppressor` | 29,618 | 0 | 3,445 | 57.6% | 920.2 | 45.3 | 1282.1 | 9.6 | 0 | 0 | proved | 139 | 1.0 |
| `fsy_region_pairer` | 86,241 | 0 | 9,264 | 60.7% | 524.1 | 53.5 | 1103.5 | 14.0 | 0 | 0 | proved | 427 | 1.0 |
| `fsy_compactor` | 72,027 | 0 | 7,655 | 32.5% | 373.2 | 56.8 | 1038.6 | 15.7 | 0 | 0 | proved | 636 | 1.0 |
| `fsy_drift_refine` | 76,681 | 0 | 8,920 | 54.6% | 282.2 | 45.1 | 968.5 | 10.5 | 0 | 0 | proved | 595 | 1.1 |
| `fsy_road_linker` | 30,369 | 8 | 31,356 | 41.1% | 798.3 | 41.5 | 1233.2 | 8.5 | 0 | 0 | proved | 476 | 1.1 |
| `fsy_track_fitter` | 32,657 | 11 | 41,691 | 40.9% | 348.0 | 32.6 | 979.0 | 7.5 | 0 | 0 | proved | 240 | 1.1 |
| `fsy_record_fmt` | 48,757 | 0 | 6,438 | 45.1% | 394.2 | 55.5 | 1032.3 | 14.5 | 0 | 0 | proved | 346 | 1.1 |
| `fsy_out_fifo` | 8,959 | 6 | 17,977 | 40.8% | 503.1 | 45.2 | 1062.1 | 10.1 | 0 | 0 | proved | 143 | 1.0 |
| `fsy_axil_slave` | 835 | 0 | 104 | 62.8% | 782.6 | 17.2 | 988.7 | 13.7 | 0 | 0 | proved | 82 | 1.0 |
| `fsy_regs` | 30,874 | 0 | 4,221 | 44.9% | 449.6 | 40.8 | 1054.1 | 8.1 | 0 | 0 | proved | 113 | 1.1 |
| `fsy_scrubber` | 569 | 0 | 78 | 49.0% | 1088.4 | 3.6 | 1345.0 | 5.5 | 0 | 0 | proved | 68 | 1.0 |
| `fsy_spy` | 26,528 | 6 | 17,086 | 44.2% | 7.3 | 40.3 | 825.8 | 1.6 | 0 | 0 | proved | 1,206 | 1.1 |
| `fsy_top` (whole small build) | 850,616 | 29 | 208,575 | 41.6% | 139.9 | 29.6 | 875.8 | 0.7 | 0 | 0 | by unit | 5,167 | 1.0 |

The whole small build was laid out once, on the RTL of commit 9846f7b, which holds the release 1.0 logic with
the new ports of drift-time refinement tied off. Synthesis gave 764,904 cells and 144,999 flip-flops, and the
clock tree, repair and 13,593 hold buffers brought the layout to the count above. The run took 90 minutes
of wall-clock time with 4 threads, of which synthesis took 213 s and the layout flow 5,167 s (placement 23
minutes, clock tree 16, global routing 11, detailed routing 18, and fill, final report and GDS 13). Its peak
memory was 10.4 GB, in detailed routing. Other engineers' simulator regressions, Verilator runs, formal
proofs, a synthesis of the large build (7.8 GB) and unit layouts ran beside it, with a load average of up to
46 on the 8 cores, so the flow got about 1.2 cores on average. The routed netlist was not proved equal to the
RTL, because a build is proved unit by unit (`make equiv-units`). Note that in this run the port clock kept
a latency of 0 from the clock tree on, against a tree arrival of about 690 ps at the registers, so the ports
of `fsy_top` were timed against an ideal clock.

The aligner, wire mask, noise filter, region pairer and compactor have more than 40,000 cells after
synthesis. They are laid out whole, because none has a size parameter and none splits into sub-units below
40,000 cells (the aligner's lane buffers alone have about 49,000). The noise filter and the compactor get a core
utilization of 15% and 25% in place of 40%, so that the die edge holds all of their ports.

The port delays are given against a virtual clock that layout aligns with the clock tree's arrival at the
unit's registers, since inside the block every port is driven or read by registers behind the same tree. With
the ports timed against an ideal clock instead, four units missed hold. The noise filter and the wire mask
still miss hold on input ports that reach a register through no logic, because their input registers are
spread over a large die and hold repair stops with the rows beside them full. Both are listed in
`doc/known_issues.rst` with the best figure of two runs. In the whole layout these inputs are driven by the
registers of the unit before, and every register of both units meets hold at WC and BC. The sign-off hook
writes the worst hold path into each of them (`6_signoff_hold_<corner>_<instance>.rpt`), and `make pnr`
prints it:

| Instance | Hold WC | Hold BC | Worst path at BC |
| --- | ---: | ---: | --- |
| `u_noise_filter` | 55.2 | 8.9 | `u_wire_mask/dead_q[329]` to `u_noise_filter/dead_q[329]` |
| `u_wire_mask` | 56.8 | 12.9 | `u_aligner/ctl_q[41]` to `u_wire_mask/ctl_q[41]` |

## Running the checks

You need Verilator, slang, Verible and the team's simulation, synthesis, layout
and equivalence tools on PATH, and Python 3.11 with the packages that
`.ci/run` installs. Run every command from the repository root. Results and
logs go to `build/`, which git ignores.

| Command | What it checks |
| --- | --- |
| `make lint elab test test-model formal mutants coverage` | The full set of checks that CI runs |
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
| `make equiv BUILD=b SYNTH_TOP=m` | Synthesis of one unit and a proof that its netlist (or `EQUIV_NETLIST=`, such as a routed netlist) equals its RTL |
| `make equiv-units` | Every unit of a build (`BUILD=large` or `small`) synthesized and proved on its own, then the top against its units as black boxes |
| `make gatelevel` | The small build's synthesized netlist on the simulator with the cell models, from an unknown start: control outputs known after reset, and frames of tracks bit-exact with the model (outside CI, about an hour) |
| `make test-model` | The reference model's own tests |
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
