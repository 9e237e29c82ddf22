# Forsythia-TF

Forsythia-TF is a Level-1 track trigger for one sector of a drift chamber with six superlayers of six layers.
It takes one hit frame per 32 cycles on six 64-bit lanes, finds superlayer segments by shift-and-sum, pairs
them into region segments, links them through a road table and fits each road with a linear fit. Drift times
sent in the lane frames refine each segment's position to 1/16 of a cell before the fit. A table looked up by
the fitted polar and azimuth codes then removes the projection error from each polar code. Every frame leaves
as one packet of a status record, up to 16 track records and a trailer on a 64-bit AXI4-Stream port, at one
fixed latency. Sectors form a ring: each block sends the region segments of its two edge bands to its
neighbours on share ports and links its own inner segments also against the neighbours' bands, so tracks that
cross a sector edge are found by the sector that owns their inner segment. In two-frame mode the segment
search of each frame runs on the hits of that frame and the one before, so tracks whose drift times spread
their hits over a frame boundary are found, and a track that the previous frame reported is not reported
again. Registers and tables are reached over AXI4-Lite. The design is hand-written SystemVerilog for one
480 MHz clock in ASAP7.

This is release 1.4, which the BUILD register gives as major version 1, minor version 4. It adds the
polar-angle refinement. The axial superlayers see a track in projection onto the sector midplane, so the
fitted polar code carries an error that is even in the azimuth and that no linear fit can remove. A refinement
unit after the track fitter reads one SECDED-protected table word per track, from 1,024 words a bank indexed
by polar and azimuth bin, and adds a correction that is linear in azimuth within its bin. The table and its
bin word swap with the roads and coefficients, and `POLAR_CTRL` turns the refinement on. Release 1.4 also
closes every frame packet with a trailer beat, which carries the frame's refinement enable and a flag for an
uncorrectable refinement word, so a frame packet is now 3 + n beats and the latency is 156 cycles in every
mode. With the refinement off every track record is what release 1.3 gives. The open items are listed in
`doc/known_issues.rst`.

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
                                          track_fitter <-------+
                                               |
                                               v
 AXI4-Stream <-- out_fifo <-- record_fmt <-- polar_refine

 AXI4-Lite --> axil_slave --> regs --+-- config bus to shift table, masks, roads, coefficients, spy,
                                     |   refinement table and bin words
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
- Polar-angle refinement after the fit: one read per track of a SECDED-protected table of 1,024 words a bank
  (32 polar by 32 azimuth bins), with the bin bases and shifts in a bin word of each bank, a correction
  linear in azimuth within the bin, and the refined polar code saturated to 16 bits.
- Hitless bank swaps, background scrubbing, error log, interrupt and a spy buffer for one frame.
- Frame packets of a status record, up to 16 track records and a trailer beat that carries the frame's
  refinement enable and uncorrectable refinement errors, at most 19 beats, with TLAST on the trailer.
- A 64-frame output FIFO that holds 64 full frame packets besides 128 gap records, drops whole frames and
  reports every dropped or lost frame in a gap record.
- Two builds from one source: large (256 wires per layer) and small (128 wires per layer).

The interface specification is `doc/interface.rst`, the architecture guide `doc/architecture.rst`, the
verification plan `doc/verification.rst`, the review table `doc/design_review.rst` and the open items
`doc/known_issues.rst`. The C register header is `sw/fsy_regs.h`. Which tool runs each step, and the tools'
versions, are in `tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the large build with seed 1 unless the row
says otherwise. The targets are the requirements' figures, and for two-frame mode and the polar-angle
refinement the figures set in the verification plan (`doc/verification.rst`), since the requirements give
none for them.

The track generator has two geometries. In the plain geometry the axial images of a track follow its polar
angle θ. In the projected geometry they follow atan(tan θ cos φ), as the axial superlayers see a track at
azimuth φ, while the truth stays θ. The polar resolution rows use the projected geometry. The other rows with
generated tracks keep the plain geometry in which they were first measured, and the segment and pairing rows
draw superlayer and region images directly, without a polar angle.

| Quantity | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last input beat to last output beat, 8 segments per region and 16 tracks per frame at one frame per 32 cycles | one value, at most 160 cycles | 156 cycles on all 48 frames | `make test TESTS=test_tracks` (`test_latency_caps`) |
| The same with six time beats on every lane frame (32 beats, no idle cycle) and drift refinement on, both builds | one value, at most 160 cycles | 156 cycles on all 48 frames of each build | `make test TESTS=test_drift` (`test_drift_full_rate`) |
| The same with segment sharing on and both neighbours' packets arriving exactly K = 12 cycles after the block's own, both builds | one value, at most 160 cycles | 156 cycles on all 40 frames of each build | `make test TESTS=test_share` (`test_share_latency_caps`) |
| The same with two-frame mode and sharing on, a union in every frame after the first, both builds | one value, at most 160 cycles | 156 cycles on all 40 frames of each build, 39 unions | `make test TESTS=test_window` (`test_window_latency_caps`) |
| The same with every mode on: six time beats on every lane frame and drift refinement, sharing with packets at K = 12, two-frame mode and the polar-angle refinement with a random word in every bin, both builds | one value, at most 160 cycles | 156 cycles on all 40 frames of each build, 39 unions, all 640 polar codes changed by the refinement | `make test TESTS=test_polar` (`test_polar_latency_all_modes`) |
| The tightest frames: released 40 and 38 cycles after their anchors, with an input-loss gap record, 16 matches from the last two inner segments, caps reached and packets at K, both builds, two-frame mode off and on | one value, at most 160 cycles, no frame late | 156 cycles, no frame late | `make test TESTS="test_share_latency test_window"` (`test_share_latency_worst`, `test_window_latency_worst`) |
| The same tightest frames with the polar-angle refinement on, both builds, two-frame mode off and on | one value, at most 160 cycles, no frame late | 156 cycles, no frame late, polar codes changed by the refinement and every trailer with the enable set | `make test TESTS=test_polar` (`test_polar_latency_share_worst`, `test_polar_latency_window_worst`) |
| Tracks whose hits spread over two frames reported, 1,150 generated tracks at least 12 wires apart, two-frame mode on (D_pos 1, D_phi 2), counted over the tracks that the model reports when all their hits are in one frame | at least 99% reported, at most 1% reported in two frames | 99.42% (1,022 of 1,028), none in two frames. Mode off: 43.87% (451 of 1,028) | `make test TESTS=test_window` (`test_window_split_tracks`) |
| The same on the small build | the same | 99.43% (1,042 of 1,048), none in two frames. Mode off: 58.02% (608 of 1,048) | `make test TESTS=test_window BUILD=small` (`test_window_split_tracks`) |
| Fake tracks per frame in that run, mode on and off | printed | large 0.095 and 0.011, small 0.002 and 0.000 | `make test TESTS=test_window` (`test_window_split_tracks`) |
| Tracks wholly within one frame, five new tracks a frame, 1,000 tracks, two-frame mode on, both builds | at least 99% reported, at most 1% reported twice | 99.70% (997 of 1,000) on each build, none twice, no fake track. Mode off: 99.80% large, 99.70% small | `make test TESTS=test_window` (`test_window_new_tracks`) |
| Tracks crossing a sector edge reported, ring of three small-build blocks, 360 events of three crossing tracks, tracks whose region segments are kept in their sectors and whose windows reach at most 8 positions past the edge | at least 99%, none reported twice | 99.63% (1,076 of 1,080), none reported by two blocks | `make test TESTS=ring BUILD=small` (`test_ring_crossing`) |
| RMS error of a segment's layer-0 position, 1,002 generated tracks of the plain geometry with a drift time on every hit | refined at most half the unrefined (cell) figure | 0.1037 cell refined against 0.2889 cell (ratio 0.36) | `make test TESTS=test_drift` (`test_drift_resolution`) |
| The same on the small build | refined at most half the unrefined figure | 0.0785 cell against 0.2855 cell (ratio 0.27) | `make test TESTS=test_drift BUILD=small` (`test_drift_resolution`) |
| RMS error of the track codes against the generator's truth, 1,002 generated tracks of the plain geometry with a drift time on every hit, drift refinement off and on (momentum in MeV, polar and azimuth in 0.01 degree) | refined below unrefined for every code | 66.45 to 57.80, 5.91 to 2.17, 120.06 to 41.39 | `make test TESTS=test_drift_codes` |
| The same on the small build | refined below unrefined for every code | 175.11 to 157.05, 11.21 to 1.95, 118.30 to 23.78 | `make test TESTS=test_drift_codes BUILD=small` |
| RMS error of the polar code against the generator's truth, 1,002 generated tracks of the projected geometry with a drift time on every hit and drift refinement on, sent with the polar-angle refinement off and on, and the same tracks at azimuth 0 with it off (0.01 degree) | on at most half of off, and at most 1.5 times the azimuth-0 figure | off 56.81, on 3.58, azimuth 0 1.79. Half of off met (ratio 0.063). Not met against azimuth 0 (ratio 2.00), a listed miss in `doc/known_issues.rst` | `make test TESTS=test_polar` (`test_polar_resolution`) |
| The same on the small build | the same | off 57.34, on 2.72, azimuth 0 1.96. Met: ratios 0.047 and 1.38 | `make test TESTS=test_polar BUILD=small` (`test_polar_resolution`) |
| Segment misses, 5,000 tracks per superlayer, 5% per-layer inefficiency, threshold 4 | within the binomial 99% interval around 11.15, which is 4 to 21 | 10, 9, 11, 10, 6, 10 | `make test TESTS=test_segments` (`test_efficiency`) |
| Segment efficiency with 10% of one superlayer's wires dead and masked | within 1% of the clean run | 0.9984 against 0.9984 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Fake segments per frame in that superlayer | printed | 0.384 with dead wires, 0.028 clean | `make test TESTS=test_segments` (`test_dead_wires`) |
| Tracks with both superlayer segments found that a region segment keeps, stereo wires skewed by 6 degrees, 1,200 tracks | at least 99% | 0.9992 (1,196 of 1,197) | `make test TESTS=test_pairing` |
| The same on the small build | at least 99% | 1.0000 (1,197 of 1,197) | `make test TESTS=test_pairing BUILD=small` |
| Fake region segments per frame in that run | printed | 0.000 in both builds | `make test TESTS=test_pairing` |
| Recovery after a CRC error or a lane loss | bit-exact within 4 frames of the lane's first good frame | met | `make test TESTS=test_lanes` |
| Regression, top-level and unit tests, both builds | every test passes | LEAD: 321 passed, 0 failed | `make test` |
| Reference model self-tests | every test passes | LEAD: 130 passed | `make test-model` |
| Line and branch coverage of `rtl/` | 90% each | LEAD: 99.8% (3,576 of 3,583) of lines, 99.6% (2,469 of 2,479) of branches | `make coverage` |
| Proofs of frame-order conservation, of the receiver's overrun rule, of the share receive rule and of the union rule | every task passes | LEAD: 10 of 10: aligner unbounded (its anchor check bounded at 40 cycles), output FIFO bounded at 14 cycles, share receive port unbounded and bounded at 32 cycles, hit window unbounded | `make formal` |
| Mutation table, 77 deliberate one-line bugs (15 on the two-frame lines) | each killed, at most two waived | LEAD: 73 killed, 2 proved equivalent, 2 waived (M49 and M54, reasons in `doc/mutants.rst`) | `make mutants` |
| Whole of CI on 8 cores | about half an hour | LEAD: 530 s (9 minutes), 329 passed, 0 failed | `.ci/run` |
| Setup slack at 480 MHz, slow corner (ASAP7 RVT SS), synthesized netlist with ideal clock | no negative slack | LEAD: worst +20.2 ps (compactor), TNS 0, 1,708,998 cells, 308,500 flip-flops, 332,409 um2 with 31 RAM macros | `make synth` |
| The same on the small build | no negative slack | LEAD: worst +202.7 ps, TNS 0, 971,508 cells, 179,789 flip-flops, 231,754 um2 with 31 RAM macros | `make synth BUILD=small` |
| Synthesized netlist equal to the RTL | proved | LEAD: every unit and parameter set of both builds and the top against its units, 36 proofs a build | `make equiv-units`, `make equiv` |
| Layout of the small build, unit by unit, at 480 MHz, ports timed against the propagated clock | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to the RTL | LEAD: met by all 21 units, the worst setup +300.6 ps (fitter, WC) and hold +4.4 ps (noise filter, BC) | `make pnr` |
| Layout of the whole small build at 480 MHz, ports timed against the propagated clock | the same, proved unit by unit | LEAD: met: every net routed, no DRC violation, worst setup +209.3 ps (WC), worst hold +4.5 ps (BC), 50 minutes, 12.8 GB | `make pnr PNR_UNIT=fsy_top` |
| Synthesized small build from an unknown start | every control output known after reset | LEAD: met, share send valids included | `make gatelevel` (`test_reset_from_unknown`) |
| Synthesized small build, frames to records | bit-exact with the model | LEAD: met: 4 frames with two-frame mode off and a pair with it on, each forming a union, 10 tracks and 2 repeats, all bit-exact at latency 155, in 1,801 s of simulation | `make gatelevel` (`test_tracks_gate_level`) |

LEAD: Every figure in the table above that CI checks was measured by one run of `.ci/run` in a fresh clone of commit
02105b2 with an empty HOME on the 8-core development machine, with nothing else running, which took 530 s.
Synthesis, equivalence, layout and the gate-level tests run outside CI, with the synthesis and equivalence
tools on 4 threads and the layout flow on 4 threads, with other runs beside them. They ran on the RTL of
commit b2479cf, and the units laid out last on that of commit 17fb18a. Later commits add only assertions and
registers that only assertions read. The units whose assertions changed (the aligner, the refinement unit,
the hit window and the compactor) were synthesized and proved again on both builds on the final RTL
(`make synth SYNTH_TOP=<unit>` and `make equiv`), and the hit window's and the compactor's netlists came out
the same as those signed off. `make synth` took 669 s for the large build and 343 s for
the small one. `.ci/run` prints each check's CPU time (user and system, children included), and that run gave
these:

| Check | CPU seconds | Measured by |
| --- | --- | --- |
| Lint, both builds | LEAD: 21 | `make lint` |
| Elaboration, both builds | LEAD: 5 | `make elab` |
| Regression, 321 tests | LEAD: 1,289 | `make test` |
| Model self-tests | LEAD: 16 | `make test-model` |
| Proofs, 10 tasks, beside the regression | LEAD: 398 | `make formal` |
| Mutation table, 77 rows, beside the coverage | LEAD: 703 | `make mutants` |
| Coverage, beside the mutation table | LEAD: 749 | `make coverage` |

## Layout

`make pnr` lays out each unit of the small build on its own at 480 MHz, with the port delays of `syn/fsy.sdc`,
and times the routed and extracted layout at the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC,
0.77 V, 25 C) of ASAP7. A unit that `fsy_top` instantiates several times is laid out once. The register block
is laid out as the four modules that `fsy_top` instantiates (`fsy_axil_slave`, `fsy_regs`, `fsy_scrubber` and
`fsy_spy`), and the two-register reset synchronizer is not laid out. `make pnr PNR_UNIT=fsy_top` lays out
the whole small build with the same settings and constraints, and its row closes the table.

LEAD: The table gives the `make pnr` runs of the release 1.3 logic: the compactor, the register unit and the whole
small build on the RTL of commit b2479cf and every other unit on that of commit 17fb18a. Slack is in ps, and
the cell count includes the buffers that placement, clock tree and hold repair add. Run times are wall-clock
times of the layout flow with 4 threads on the 8-core development machine, with other runs beside them. A
unit whose netlist the layout tools had already laid out on this machine finished in well under its first
run's time, so the run times are not a measure of the layout effort.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Run time (s) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: |
| `fsy_lane_rx` | LEAD: 1,889 | 0 | 300 | 45.3% | 329.0 | 10.5 | 1186.6 | 10.5 | 0 | 0 | proved | 34 |
| `fsy_aligner` | LEAD: 123,599 | 0 | 17,725 | 42.7% | 383.5 | 13.6 | 1116.4 | 8.0 | 0 | 0 | proved | 120 |
| `fsy_hit_window` | LEAD: 41,717 | 0 | 5,858 | 47.4% | 602.8 | 22.5 | 1083.8 | 17.9 | 0 | 0 | proved | 77 |
| `fsy_wire_mask` | LEAD: 144,115 | 0 | 20,510 | 44.1% | 502.1 | 23.7 | 1050.1 | 17.5 | 0 | 0 | proved | 184 |
| `fsy_noise_filter` | LEAD: 83,965 | 0 | 10,042 | 18.3% | 739.9 | 6.1 | 1146.5 | 4.4 | 0 | 0 | proved | 117 |
| `fsy_shift_table` | LEAD: 4,801 | 0 | 684 | 47.6% | 898.3 | 43.0 | 1249.0 | 26.5 | 0 | 0 | proved | 31 |
| `fsy_seg_finder` | LEAD: 21,728 | 0 | 2,608 | 45.8% | 834.1 | 31.4 | 1225.9 | 13.0 | 0 | 0 | proved | 44 |
| `fsy_suppressor` | LEAD: 20,969 | 0 | 2,764 | 45.9% | 1071.0 | 30.5 | 1338.6 | 14.4 | 0 | 0 | proved | 43 |
| `fsy_region_pairer` | LEAD: 60,642 | 0 | 7,117 | 45.5% | 593.5 | 28.4 | 1099.6 | 14.5 | 0 | 0 | proved | 89 |
| `fsy_compactor` | LEAD: 109,723 | 0 | 12,165 | 28.8% | 391.3 | 52.9 | 1017.4 | 13.0 | 0 | 0 | proved | 604 |
| `fsy_drift_refine` | LEAD: 57,285 | 0 | 7,047 | 43.1% | 517.6 | 27.5 | 1086.3 | 11.3 | 0 | 0 | proved | 90 |
| `fsy_share_tx` | LEAD: 4,958 | 0 | 709 | 44.8% | 1112.6 | 15.9 | 1353.3 | 16.2 | 0 | 0 | proved | 37 |
| `fsy_share_rx` | LEAD: 4,558 | 0 | 684 | 43.9% | 1097.0 | 12.3 | 1484.2 | 11.0 | 0 | 0 | proved | 35 |
| `fsy_road_linker` | LEAD: 56,476 | 8 | 34,481 | 40.7% | 502.7 | 26.1 | 1102.6 | 10.5 | 0 | 0 | proved | 107 |
| `fsy_track_fitter` | LEAD: 28,099 | 11 | 41,318 | 40.5% | 300.6 | 9.3 | 977.6 | 8.1 | 0 | 0 | proved | 74 |
| `fsy_record_fmt` | LEAD: 42,155 | 0 | 5,936 | 41.4% | 518.6 | 44.9 | 1061.4 | 13.8 | 0 | 0 | proved | 70 |
| `fsy_out_fifo` | LEAD: 8,190 | 6 | 17,915 | 40.6% | 438.3 | 44.8 | 1021.5 | 10.1 | 0 | 0 | proved | 47 |
| `fsy_axil_slave` | LEAD: 656 | 0 | 89 | 53.7% | 952.2 | 29.6 | 1075.4 | 19.2 | 0 | 0 | proved | 29 |
| `fsy_regs` | LEAD: 30,970 | 0 | 4,414 | 42.5% | 594.8 | 8.9 | 1101.5 | 8.9 | 0 | 0 | proved | 207 |
| `fsy_scrubber` | LEAD: 562 | 0 | 77 | 48.7% | 1044.0 | 38.1 | 1320.0 | 20.4 | 0 | 0 | proved | 26 |
| `fsy_spy` | LEAD: 20,238 | 6 | 16,588 | 42.6% | 397.8 | 11.1 | 1009.6 | 8.7 | 0 | 0 | proved | 74 |
| `fsy_polar_refine` | LEAD: not yet in this table | | | | | | | | | | | |
| `fsy_top` (whole small build) | LEAD: 1,074,263 | 31 | 242,433 | 41.7% | 209.3 | 11.2 | 960.7 | 4.5 | 0 | 0 | by unit | 2,619 |

LEAD: The whole small build's synthesis gave 971,508 cells and 179,789 flip-flops, and the layout took 50 minutes of
wall-clock time with 4 threads, of which synthesis took 343 s and the layout flow 2,619 s (floorplan 3
minutes, placement 16, clock tree 9, global routing 5, detailed routing 4, and fill, GDS merge and final
report 5). Its peak memory was 12.8 GB, in detailed routing (`make pnr PNR_UNIT=fsy_top`, from the flow's
stage log). The routed netlist was not proved equal to the RTL as a whole, because a build is proved unit by
unit.

The aligner, wire mask, noise filter, region pairer and compactor have more than 40,000 cells after
synthesis. They are laid out whole, because none has a size parameter and none splits into sub-units below
40,000 cells. The refinement unit, the hit window and the record formatter pass 40,000 cells with the buffers
of layout and are laid out whole as well. The noise filter and the compactor get a core utilization of 15%
and 25% in place of 40%, so that the die edge holds all of their ports.

LEAD: Every port delay of `syn/fsy.sdc` counts, in layout, from the clock's arrival at one register of the unit
(for `fsy_top` the first lane receiver's `beat_q[0]`), with separate minimum and maximum delays. Before the
clock tree that arrival is 0, and after it the port paths see the propagated arrival at each corner, as the
registers of the unit before and after do inside the block. The whole build's ports saw 634 to 665 ps at
WC and 388 to 406 ps at BC (`make pnr PNR_UNIT=fsy_top`). A port is therefore timed within the tree's skew of
the other registers, not against its earliest and latest arrival. `scripts/pnr_report.py` fails a unit whose
ports are still timed against an ideal clock. The sign-off hook also writes the worst hold path into the
noise filter and the wire mask, whose inputs missed hold in earlier unit layouts with an ideal port clock
(`6_signoff_hold_<corner>_<instance>.rpt`), and the same run gave these:

| Instance | Hold WC | Hold BC |
| --- | ---: | ---: |
| `u_noise_filter` | LEAD: 49.2 | 15.4 |
| `u_wire_mask` | LEAD: 59.3 | 16.5 |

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
| `make gatelevel` | The small build's synthesized netlist on the simulator with the cell models, from an unknown start: control outputs known after reset, and frames of tracks bit-exact with the model (outside CI, about half an hour) |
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
