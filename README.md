# Forsythia-TF

Forsythia-TF is a Level-1 track trigger for one sector of a drift chamber with six superlayers of six
layers. It takes one hit frame per 32 cycles on six 64-bit lanes, finds superlayer segments by shift-and-sum,
pairs them into region segments, links them through a road table and fits each road with a linear fit. Drift
times sent in the lane frames refine each segment's position to 1/16 of a cell before the fit. Every
frame leaves as one status record and up to 16 track records on a 64-bit AXI4-Stream port, at one fixed
latency. Sectors form a ring: each block sends the region segments of its two edge bands to its neighbours
on share ports and links its own inner segments also against the neighbours' bands, so tracks that cross a
sector edge are found by the sector that owns their inner segment. In two-frame mode the segment search of
each frame runs on the hits of that frame and the one before, so tracks whose drift times spread their hits
over a frame boundary are found, and a track that the previous frame reported is not reported again.
Registers and tables are reached over AXI4-Lite. The design is hand-written SystemVerilog for one 480 MHz
clock in ASAP7.

This is release 1.2, which adds segment sharing with the neighbouring sectors and which the BUILD register
gives as major version 1, minor version 2. Its open items are listed in `doc/known_issues.rst`.

```
 lanes x6 --> lane_rx x6 --> aligner --> hit_window --> wire_mask --> noise_filter --> seg_finder x6
                                |        (kept frame, union)                                 |
                                |                                                      suppressor x6
                                | entry lists                                                v
                                |              send x2 <-- share_tx <-- bands -- region_pairer x3
                                |                             | deadlines                    |
                                |           receive x2 --> share_rx x2                       v
                                |                             | halos                    compactor
                                |                             v                              |
                                +-------> drift_refine     road_linker <---------------------+
                                               |               |         (lists to both)
                                   corrections v               v
 AXI4-Stream <-- out_fifo <-- record_fmt <--- track_fitter <---+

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
- Segment sharing with the two neighbouring sectors: a CRC-checked three-beat packet of each edge band per
  frame, two packet buffers per receive port matched by frame number, a halo per frame with its state in the
  status record, and road windows that reach 8 positions past each edge in the road bank's relative mode.
- Hit time windows spanning two frames: the raw hits of the previous frame kept in flops and joined to the
  frame's own when their numbers follow, new region segments kept first at the compactor, and every matched
  segment marked, so that a match on segments that the previous frame used is a repeat and is not reported.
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
| The same with segment sharing on and both neighbours' packets arriving exactly K = 12 cycles after the block's own, both builds | one value, at most 160 cycles | 152 cycles on all 40 frames of each build | `make test TESTS=test_share` (`test_share_latency_caps`) |
| The tightest frames: released 40 and 38 cycles after their anchors, with an input-loss gap record, 16 matches from the last two inner segments, caps reached and packets at K, both builds | on time, latency 152 | 152 cycles, no frame late | `make test TESTS=test_share_latency` (`test_share_latency_worst`) |
| Tracks crossing a sector edge reported, ring of three small-build blocks, 360 events of three crossing tracks, tracks whose region segments are kept in their sectors and whose windows reach at most 8 positions past the edge | at least 99%, none reported twice | 99.63% (1,076 of 1,080), none reported by two blocks | `make test TESTS=ring BUILD=small` (`test_ring_crossing`) |
| RMS error of a segment's layer-0 position, 1,002 generated tracks with a drift time on every hit | refined at most half the unrefined (cell) figure | 0.1037 cell refined against 0.2889 cell (ratio 0.36) | `make test TESTS=test_drift` (`test_drift_resolution`) |
| The same on the small build | refined at most half the unrefined figure | 0.0785 cell against 0.2855 cell (ratio 0.27) | `make test TESTS=test_drift BUILD=small` (`test_drift_resolution`) |
| RMS error of the track codes against the generator's truth, 1,002 generated tracks with a drift time on every hit, refinement off and on (momentum in MeV, polar and azimuth in 0.01 degree) | refined below unrefined for every code | 66.45 to 57.80, 5.91 to 2.17, 120.06 to 41.39 | `make test TESTS=test_drift_codes` |
| The same on the small build | refined below unrefined for every code | 175.11 to 157.05, 11.21 to 1.95, 118.30 to 23.78 | `make test TESTS=test_drift_codes BUILD=small` |
| Segment misses, 5,000 tracks per superlayer, 5% per-layer inefficiency, threshold 4 | within the binomial 99% interval around 11.15, which is 4 to 21 | 10, 9, 11, 10, 6, 10 | `make test TESTS=test_segments` (`test_efficiency`) |
| Segment efficiency with 10% of one superlayer's wires dead and masked | within 1% of the clean run | 0.9984 against 0.9984 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Fake segments per frame in that superlayer | printed | 0.384 with dead wires, 0.028 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Tracks with both superlayer segments found that a region segment keeps, stereo wires skewed by 6 degrees, 1,200 tracks | at least 99% | 0.9992 (1,196 of 1,197) | `make test TESTS=test_pairing` |
| The same on the small build | at least 99% | 1.0000 (1,197 of 1,197) | `make test TESTS=test_pairing BUILD=small` |
| Fake region segments per frame in that run | printed | 0.000 in both builds | `make test TESTS=test_pairing` |
| Recovery after a CRC error or a lane loss | bit-exact within 4 frames of the lane's first good frame | met | `make test TESTS=test_lanes` |
| Regression, top-level and unit tests, both builds | every test passes | 211 passed, 0 failed, with one test marked as an expected failure (a listed known issue) | `make test` |
| Reference model self-tests | every test passes | 96 passed | `make test-model` |
| Line and branch coverage of `rtl/` | 90% each | 99.8% (3,321 of 3,326) of lines, 99.7% (2,212 of 2,218) of branches | `make coverage` |
| Proofs of frame-order conservation, of the receiver's overrun rule and of the share receive rule | every task passes | 8 of 8: aligner unbounded (its anchor check bounded at 40 cycles), output FIFO bounded at 14 cycles, share receive port unbounded and bounded at 32 cycles | `make formal` |
| Layout of the small build, unit by unit, at 480 MHz, ports timed against the propagated clock | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to the RTL | met by all 20 units on the release 1.2 logic, the worst setup +257.4 ps (fitter, WC) and hold +7.7 ps (aligner, BC) | `make pnr` |
| Layout of the whole small build at 480 MHz, release 1.2 logic, ports timed against the propagated clock | the same, proved unit by unit | met: every net routed, no DRC violation, worst setup +218.0 ps (WC), worst hold +7.4 ps (BC), 54 minutes, 12.1 GB | `make pnr PNR_UNIT=fsy_top` |
| Setup slack at 480 MHz, slow corner (ASAP7 RVT SS), synthesized netlist with ideal clock | no negative slack | worst +15.5 ps, TNS 0, 1,562,803 cells, 285,963 flip-flops, 311,368 um2 with 31 RAM macros | `make synth` |
| The same on the small build | no negative slack | worst +131.6 ps, TNS 0, 882,077 cells, 168,072 flip-flops, 219,314 um2 with 31 RAM macros | `make synth BUILD=small` |
| Synthesized netlist equal to the RTL | proved | release 1.2: every unit of the small build, routed and proved with `make pnr`. Release 1.1: every unit and parameter set of both builds and the top against its units, 32 proofs a build. `make equiv-units` was not run on release 1.2 | `make pnr`, `make equiv-units` |
| Synthesized small build from an unknown start | every control output known after reset | met, share send valids included | `make gatelevel` (`test_reset_from_unknown`) |
| Synthesized small build, frames to records | bit-exact with the model | met: 4 frames with 6 tracks bit-exact at latency 152, sharing and refinement off, in 3,248 s of simulation | `make gatelevel` (`test_tracks_gate_level`) |
| Mutation table, 56 deliberate one-line bugs (15 on the lines of segment sharing) | each killed, at most two waived | 52 killed, 2 proved equivalent, 2 waived (M49 and M54, reasons in `doc/mutants.rst`) | `make mutants` |
| Whole of CI on 2 cores | about half an hour | 50 minutes, 219 passed, 0 failed (over the aim, listed) | `.ci/run` |

Every figure in the table above that CI checks was measured by one run of `.ci/run` on the release 1.2 RTL, in
a fresh clone of commit c9f8f4f with an empty HOME, held to 2 cores, which took 3,003 s (50 minutes) with a
load average of 1 to 6 on the 8-core machine. That is more than the half hour that CI aims at: its
checks take 5,672 CPU seconds, so two cores need 47 minutes even with no idle cycle. The regression grew to
211 tests with segment sharing, the coverage run to the sharing cases and the tightest-frame tests, and the
mutation table to 56 rows. The test runner now builds Verilator's runtime once for every coverage model, which
took the coverage run of the release 1.1 RTL from 1,277 to 1,053 CPU seconds, a mutation row starts as soon as
its own test has passed on the unchanged RTL, and the proofs start longest first, but that is not enough. Synthesis, layout, equivalence and
the gate-level tests run outside CI. The synthesis and layout figures, and the gate-level tests, were measured
on the RTL of commit 106ebde, which differs from the release only in the BUILD register's minor version, with
4 synthesis threads. `make synth` took 928 s for the large build and 318 s for the small one. `.ci/run`
prints each check's CPU time (user and system, children included), and that run gave these:

| Check | CPU seconds | Measured by |
| --- | --- | --- |
| Lint, both builds | 25 | `make lint` |
| Elaboration, both builds | 11 | `make elab` |
| Regression, 211 tests | 2,132 | `make test` |
| Model self-tests | 36 | `make test-model` |
| Proofs, 8 tasks, beside the regression | 788 | `make formal` |
| Mutation table, 56 rows, beside the coverage | 1,163 | `make mutants` |
| Coverage, beside the mutation table | 1,518 | `make coverage` |

## Layout

`make pnr` lays out each unit of the small build on its own at 480 MHz, with the port delays of `syn/fsy.sdc`,
and times the routed and extracted layout at the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC,
0.77 V, 25 C) of ASAP7. A unit that `fsy_top` instantiates several times is laid out once. The register block
is laid out as the four modules that `fsy_top` instantiates (`fsy_axil_slave`, `fsy_regs`, `fsy_scrubber` and
`fsy_spy`), and the two-register reset synchronizer is not laid out. `make pnr PNR_UNIT=fsy_top` lays out
the whole small build with the same settings and constraints, and its row closes the table.

The table gives one `make pnr` run of every unit and of the whole small build, all on the RTL of commit
106ebde, which holds the release 1.2 logic before the BUILD register's minor version was raised. Slack is in
ps, and the cell count includes the buffers that placement, clock tree and hold repair add. Run times are
wall-clock times of the layout flow with 2 threads a unit (4 for `fsy_top`) on the 8-core development
machine, with other runs beside them.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Run time (s) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: |
| `fsy_lane_rx` | 1,889 | 0 | 300 | 45.3% | 329.0 | 10.5 | 1186.6 | 10.5 | 0 | 0 | proved | 83 |
| `fsy_aligner` | 123,534 | 0 | 17,715 | 42.8% | 392.4 | 24.1 | 1144.0 | 7.7 | 0 | 0 | proved | 584 |
| `fsy_wire_mask` | 144,675 | 0 | 20,561 | 44.3% | 527.0 | 15.2 | 1054.3 | 17.1 | 0 | 0 | proved | 792 |
| `fsy_noise_filter` | 82,732 | 0 | 9,976 | 18.2% | 689.4 | 18.8 | 1130.2 | 10.6 | 0 | 0 | proved | 348 |
| `fsy_shift_table` | 4,801 | 0 | 684 | 47.6% | 898.3 | 43.0 | 1249.0 | 26.5 | 0 | 0 | proved | 94 |
| `fsy_seg_finder` | 21,642 | 0 | 2,604 | 45.7% | 863.8 | 18.6 | 1273.8 | 10.4 | 0 | 0 | proved | 219 |
| `fsy_suppressor` | 20,916 | 0 | 2,755 | 46.0% | 1084.3 | 32.0 | 1342.6 | 14.2 | 0 | 0 | proved | 152 |
| `fsy_region_pairer` | 59,138 | 0 | 6,963 | 45.6% | 542.7 | 33.2 | 1076.3 | 15.1 | 0 | 0 | proved | 330 |
| `fsy_compactor` | 67,712 | 0 | 7,275 | 30.7% | 403.1 | 29.1 | 1010.8 | 14.0 | 0 | 0 | proved | 563 |
| `fsy_drift_refine` | 57,469 | 0 | 7,059 | 43.2% | 528.8 | 28.8 | 1080.3 | 11.0 | 0 | 0 | proved | 257 |
| `fsy_share_tx` | 4,954 | 0 | 709 | 45.3% | 1133.3 | 29.8 | 1376.3 | 16.1 | 0 | 0 | proved | 79 |
| `fsy_share_rx` | 4,385 | 0 | 673 | 43.7% | 1113.2 | 9.0 | 1447.8 | 11.2 | 0 | 0 | proved | 100 |
| `fsy_road_linker` | 30,901 | 8 | 31,562 | 40.5% | 757.2 | 28.2 | 1182.1 | 8.5 | 0 | 0 | proved | 352 |
| `fsy_track_fitter` | 27,753 | 11 | 41,236 | 40.5% | 257.4 | 18.9 | 1068.4 | 7.8 | 0 | 0 | proved | 402 |
| `fsy_record_fmt` | 42,006 | 0 | 5,918 | 41.3% | 446.2 | 44.5 | 1039.2 | 13.9 | 0 | 0 | proved | 185 |
| `fsy_out_fifo` | 8,190 | 6 | 17,915 | 40.6% | 438.3 | 44.8 | 1021.5 | 10.1 | 0 | 0 | proved | 127 |
| `fsy_axil_slave` | 656 | 0 | 89 | 53.7% | 952.2 | 29.6 | 1075.4 | 19.2 | 0 | 0 | proved | 77 |
| `fsy_regs` | 30,305 | 0 | 4,320 | 42.8% | 565.8 | 9.9 | 1080.2 | 8.9 | 0 | 0 | proved | 267 |
| `fsy_scrubber` | 562 | 0 | 77 | 48.7% | 1044.0 | 38.1 | 1320.0 | 20.4 | 0 | 0 | proved | 74 |
| `fsy_spy` | 20,452 | 6 | 16,601 | 42.7% | 339.2 | 11.8 | 928.3 | 8.2 | 0 | 0 | proved | 229 |
| `fsy_top` (whole small build) | 973,321 | 31 | 228,833 | 41.5% | 218.0 | 21.0 | 940.9 | 7.4 | 0 | 0 | by unit | 2,896 |

The whole small build's synthesis gave 882,077 cells and 168,072 flip-flops, and the layout took 54 minutes of
wall-clock time with 4 threads, of which synthesis took 318 s and the layout flow 2,896 s (floorplan 5
minutes, placement 15, clock tree 7, global routing 4, detailed routing 7, and fill, GDS merge and final
report 7). Its peak memory was 12.1 GB, in detailed routing, with a load average of 8 to 19 on the 8 cores.
The routed netlist was not proved equal to the RTL as a whole, because a build is proved unit by unit.

The aligner, wire mask, noise filter, region pairer and compactor have more than 40,000 cells after
synthesis. They are laid out whole, because none has a size parameter and none splits into sub-units below
40,000 cells (the aligner's lane buffers alone have about 49,000). The refinement unit and the record
formatter pass 40,000 cells with the buffers of layout and are laid out whole as well. The noise filter and the
compactor get a core utilization of 15% and 25% in place of 40%, so that the die edge holds all of their ports.

Every port delay of `syn/fsy.sdc` counts, in layout, from the clock's arrival at one register of the unit
(for `fsy_top` the first lane receiver's `beat_q[0]`), with separate minimum and maximum delays. Before the
clock tree that arrival is 0, and after it the port paths see the propagated arrival at each corner, as the
registers of the unit before and after do inside the block. The whole build's ports saw 514 to 541 ps at
WC and 320 to 336 ps at BC. A port is therefore timed within the tree's skew of the other registers, not
against its earliest and latest arrival. `scripts/pnr_report.py` fails a unit whose ports are still timed
against an ideal clock. The sign-off hook also writes the worst hold path into the noise filter and the wire
mask, whose inputs missed hold in earlier unit layouts with an ideal port clock (`6_signoff_hold_<corner>_<instance>.rpt`):

| Instance | Hold WC | Hold BC |
| --- | ---: | ---: |
| `u_noise_filter` | 52.3 | 12.9 |
| `u_wire_mask` | 53.9 | 13.6 |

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
| `make test TESTS=name` | One test module, named with or without its `test_` prefix (`name::test` or `name::first,second` runs only those tests of it) |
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
