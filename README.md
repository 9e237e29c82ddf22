# Forsythia-TF

Forsythia-TF is a Level-1 track trigger for one sector of a drift chamber with six superlayers of six layers.
It takes one hit frame per 32 cycles on six 64-bit lanes, finds superlayer segments by shift-and-sum, pairs
them into region segments, links them through a road table and fits each road with a linear fit. Drift times
sent in the lane frames refine each segment's position to 1/16 of a cell before the fit. A table looked up by
the fitted polar and azimuth codes then removes the projection error from each polar code, and every track is
matched with the calorimeter clusters of its frame, which arrive on a seventh lane. Every frame leaves as one
packet of a status record, up to 16 track records, a match beat and a trailer on a 64-bit AXI4-Stream port, at
one fixed latency. Sectors form a ring: each block sends the region segments of its two edge bands to its
neighbours on share ports and links its own inner segments also against the neighbours' bands, so tracks that
cross a sector edge are found by the sector that owns their inner segment. In two-frame mode the segment
search of each frame runs on the hits of that frame and the one before, so tracks whose drift times spread
their hits over a frame boundary are found, and a track that the previous frame reported is not reported
again. Registers and tables are reached over AXI4-Lite. The design is hand-written SystemVerilog for one
480 MHz clock in ASAP7.

This is release 1.5, which the BUILD register gives as major version 1, minor version 5. It adds the
calorimeter cluster matching. The calorimeter trigger sends each frame's 16 clusters on a seventh lane in the
hit lanes' frame format. A cluster receiver keeps good cluster frames in four buffers matched by frame number
and copies the frame's clusters, qualified under its own `E_MIN`, at the frame's halo deadline. A matching unit
after the polar-angle refinement predicts each track's position at the calorimeter face from its refined codes
and an entry of a prediction table chosen by charge and momentum bin, and picks the nearest qualifying cluster
in the entry's window. The frame packet gains a match beat with each track's cluster index, and the trailer
gives the frame's cluster state, the count of qualifying clusters and the matched mask. A frame packet is now
4 + n beats and the latency is 157 cycles in every mode. With `CALO_CTRL` at its reset value every record is
what release 1.4 gives apart from the match beat, which is then zero. The open items are listed in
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
                                  ^              |
                                  +- calo_match <+
                                        ^  clusters at the halo deadline
 cluster lane --> calo_rx (4 buffers) --+

 AXI4-Lite --> axil_slave --> regs --+-- config bus to shift table, masks, roads, coefficients, spy,
                                     |   refinement table and bin words, prediction table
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
- Calorimeter cluster matching: a seventh lane with the hit lanes' receiver rules, four cluster buffers
  matched by frame number, the clusters of each frame copied at its halo deadline and qualified under the
  frame's `E_MIN`, a prediction table of 2 banks x 32 entries by charge and momentum bin swapped with the
  roads, 16 clusters compared in parallel and the nearest in the window picked, one track a cycle.
- Hitless bank swaps, background scrubbing, error log, interrupt and a spy buffer for one frame, the
  frame's clusters included.
- Frame packets of a status record, up to 16 track records, a match beat and a trailer beat that carries the
  frame's refinement and matching enables, uncorrectable refinement errors, cluster state and matched mask, at
  most 20 beats, with TLAST on the trailer.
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
refinement and the cluster matching the figures set in the verification plan (`doc/verification.rst`), since
the requirements give none for them.

The track generator has two geometries. In the plain geometry the axial images of a track follow its polar
angle θ. In the projected geometry they follow atan(tan θ cos φ), as the axial superlayers see a track at
azimuth φ, while the truth stays θ. The polar resolution rows use the projected geometry. The other rows with
generated tracks keep the plain geometry in which they were first measured, and the segment and pairing rows
draw superlayer and region images directly, without a polar angle.

| Quantity | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last input beat to last output beat, 8 segments per region and 16 tracks per frame at one frame per 32 cycles | one value, at most 160 cycles | 157 cycles on all 48 frames | `make test TESTS=test_tracks` (`test_latency_caps`) |
| The same with six time beats on every lane frame (32 beats, no idle cycle) and drift refinement on, both builds | one value, at most 160 cycles | 157 cycles on all 48 frames of each build | `make test TESTS=test_drift` (`test_drift_full_rate`) |
| The same with segment sharing on and both neighbours' packets arriving exactly K = 12 cycles after the block's own, both builds | one value, at most 160 cycles | 157 cycles on all 40 frames of each build | `make test TESTS=test_share` (`test_share_latency_caps`) |
| The same with two-frame mode and sharing on, a union in every frame after the first, both builds | one value, at most 160 cycles | 157 cycles on all 40 frames of each build, 39 unions | `make test TESTS=test_window` (`test_window_latency_caps`) |
| The same with every mode on: six time beats on every lane frame and drift refinement, sharing with packets at K = 12, two-frame mode and the polar-angle refinement with a random word in every bin, both builds | one value, at most 160 cycles | 157 cycles on all 40 frames of each build, 39 unions, all 640 polar codes changed by the refinement | `make test TESTS=test_polar` (`test_polar_latency_all_modes`) |
| The tightest frames: released 40 and 38 cycles after their anchors, with an input-loss gap record, 16 matches from the last two inner segments, caps reached and packets at K, both builds, two-frame mode off and on | one value, at most 160 cycles, no frame late | 157 cycles, no frame late | `make test TESTS="test_share_latency test_window"` (`test_share_latency_worst`, `test_window_latency_worst`) |
| The same tightest frames with the polar-angle refinement on, both builds, two-frame mode off and on | one value, at most 160 cycles, no frame late | 157 cycles, no frame late, polar codes changed by the refinement and every trailer with the enable set | `make test TESTS=test_polar` (`test_polar_latency_share_worst`, `test_polar_latency_window_worst`, and `test_polar_latency_all_modes_worst` with drift refinement and time beats on as well) |
| Latency with every mode on as above and the cluster matching with 16 qualifying clusters and 16 matched tracks a frame, one frame per 32 cycles, both builds | one value, at most 160 cycles | 157 cycles on all 40 frames of each build, 640 tracks matched | `make test TESTS=test_calo` (`test_calo_latency_all_modes`) |
| Latency with cluster frames from 32 cycles before the anchor up to the cluster deadline and one cycle past it, both builds | one value, at most 160 cycles | 157 cycles on all 36 frames of each build, clusters up to the deadline used, the late one counted in CALO_LATE | `make test TESTS=test_calo` (`test_calo_latency_cluster_timing`) |
| The tightest frames with the polar-angle refinement and the matching on, two-frame mode off and on, and with every mode on, both builds | one value, at most 160 cycles, no frame late | 157 cycles, no frame late, every track matched | `make test TESTS=test_calo` (`test_calo_latency_share_worst`, `test_calo_latency_window_worst`, `test_calo_latency_all_modes_worst`) |
| Tracks matched to their own calorimeter cluster, 1,400 generated tracks of the projected geometry in 700 frames with noise clusters at least 2 degrees (polar) or 6 degrees (azimuth) apart, drift and polar-angle refinement on, prediction table fitted on another seed, counted over reported tracks whose own cluster qualifies | at least 99% to the own cluster, at most 1% to another | 99.76% (1,226 of 1,229), none to another. Tracks whose cluster was dropped matching noise: none of 126 (0.81 expected from the cluster density) | `make test TESTS=test_calo` (`test_calo_matching`) |
| The same on the small build | the same | 99.68% (1,262 of 1,266), none to another. Dropped: none of 127 (0.54 expected) | `make test TESTS=test_calo BUILD=small` (`test_calo_matching`) |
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
| Regression, top-level and unit tests, both builds | every test passes | 528 passed, 0 failed, of which `test_polar_resolution` on the large build is the listed expected failure | `make test` |
| Reference model self-tests | every test passes | 211 passed | `make test-model` |
| Line and branch coverage of `rtl/` | 90% each | 99.8% (4,596 of 4,605) of lines, 99.7% (3,467 of 3,478) of branches | `make coverage` |
| Proofs of frame-order conservation, of the receiver's overrun rule, of the share receive rule, of the union rule and of the cluster buffer rules | every task passes | 13 of 13: aligner unbounded (its anchor check bounded at 40 cycles), output FIFO bounded at 14 cycles, share receive port unbounded and bounded at 32 cycles, hit window unbounded, cluster receiver unbounded and bounded at 40 cycles | `make formal` |
| Mutation table, 112 deliberate one-line bugs (15 on the two-frame lines, 11 on the polar-angle refinement's lines, 4 on the fitter's carry-save products, 14 on the cluster matching's lines, 11 on the lines of the AXI4-Lite slave, the register file's channel paths and the lane receiver's buffer placement, and 1 in the share receive port's kept deadlines, written with the test that kills it) | each killed, at most two waived | 107 killed, 3 proved equivalent (M14, M40 and M92), 2 waived (M49 and M54, reasons in `doc/mutants.rst`) | `make mutants` |
| Whole of CI on 8 cores | about half an hour | 833 s (14 minutes), 536 passed, 0 failed | `.ci/run` |
| Setup slack at 480 MHz, slow corner (ASAP7 RVT SS), synthesized netlist with ideal clock | no negative slack (aim: at least 100 ps, and a layout estimate that is not negative) | worst +29.7 ps (a region pairer's phase into its candidate register), TNS 0, 1,831,765 cells, 334,546 flip-flops, 353,142 um2 with 32 RAM macros. The 100 ps aim is not met and the layout estimate is -42.4 ps, a listed miss in `doc/known_issues.rst` | `make synth` |
| The same on the small build | no negative slack | worst +129.9 ps (the matching unit's distance tree), TNS 0, layout estimate +13.8 ps, 1,065,556 cells, 201,894 flip-flops, 248,945 um2 with 32 RAM macros | `make synth BUILD=small` |
| Reset release from the synchronizer to every reset pin, synthesized netlist with its reset nets buffered by a model tree (fan-out 16, no wires) and an ideal clock | no negative recovery or removal slack | large: recovery +1,650.2 ps at WC, removal +85.7 ps at BC, 117,568 reset pins. Small: +1,649.3 ps and +76.5 ps, 70,437 pins. Removal against a real clock tree is a check not run for the large build (`doc/known_issues.rst`) | `make synth`, `make synth BUILD=small` |
| Synthesized netlist equal to the RTL | proved | every unit and parameter set of both builds and the top against its units, 39 proofs a build, none open or undecided (on commit 240a59a; the lane receiver's later change was proved in its layout) | `make equiv-units`, `make equiv` |
| Layout of the small build, unit by unit, at 480 MHz, ports timed against the propagated clock | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to the RTL | met by all 24 units, the lane receiver, AXI4-Lite slave and register file laid out again on the current RTL, the worst setup +268.4 ps (spy, WC) and hold +6.3 ps (fitter, WC) | `make pnr` |
| Layout of the large build, unit by unit, the same way | the same | met by all 24 units, the same three laid out again, the worst setup +94.9 ps (compactor, WC) and hold +4.2 ps (noise filter, WC) | `make pnr BUILD=large` |
| Layout of the whole small build at 480 MHz, ports timed against the propagated clock | the same, proved unit by unit | met on commit e409403: every net routed, no DRC violation, worst setup +364.7 ps (WC) and hold +8.1 ps (BC), 880 s of layout flow, 14.3 GB | `make pnr PNR_UNIT=fsy_top` |
| Synthesized small build from an unknown start | every control output known after reset | met, every control output known 10 ns into reset | `make gatelevel` (`test_reset_from_unknown`) |
| Synthesized small build, frames to records | bit-exact with the model | met on the netlist of commit e409403: 6 frames, a pair of them forming unions in two-frame mode, 10 tracks and 2 repeats, 10 polar codes changed by the refinement, every packet with its match beat and trailer bit-exact at latency 157, in 1,275 s of simulation | `make gatelevel` (`test_tracks_gate_level`) |

Every figure in the table above that CI checks was measured by one run of `.ci/run` in a fresh clone of commit
a855473 with an empty HOME on the 8-core development machine, which took 833 s. Synthesis, equivalence, layout and the gate-level tests run
outside CI, with the synthesis tool on 4 threads, the equivalence tool on 2 and the layout flow on 4, with other
runs beside them. Synthesis ran on commit e409403, whose RTL differs from the current only in the lane
receiver's placed flag (see Layout). The rows of the unit layouts are described under Layout.
`make synth` took 222 s of synthesis and 361 s of reset release timing for the large build (11.7 GB at its peak, in the reset release timing) and 128 s and 193 s for the small one, on a loaded
machine. `.ci/run` prints each check's CPU time (user and system, children included), and that run gave these:

| Check | CPU seconds | Measured by |
| --- | --- | --- |
| Lint, both builds | 25 | `make lint` |
| Elaboration, both builds | 7 | `make elab` |
| Regression, 528 tests | 2,538 | `make test` |
| Model self-tests | 32 | `make test-model` |
| Proofs, 13 tasks, beside the regression | 658 | `make formal` |
| Mutation table, 112 rows, beside the coverage | 1,685 | `make mutants` |
| Coverage, beside the mutation table | 991 | `make coverage` |

## Layout

`make pnr` lays out each unit of the small build on its own at 480 MHz, with the port delays of `syn/fsy.sdc`,
and times the routed and extracted layout at the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC,
0.77 V, 0 C) of ASAP7. A unit that `fsy_top` instantiates several times is laid out once. The register block
is laid out as the four modules that `fsy_top` instantiates (`fsy_axil_slave`, `fsy_regs`, `fsy_scrubber` and
`fsy_spy`), and the two-register reset synchronizer is not laid out. `make pnr PNR_UNIT=fsy_top` lays out
the whole small build with the same settings and constraints, and its row closes the table. `make pnr
BUILD=large` lays out every unit of the large build in the same way, with the same configuration, constraints
and sign-off.

The table gives the `make pnr` runs of the current logic for the lane receiver, the AXI4-Lite slave and the
register file (commit 2a2b554 for the lane receiver, fb07484 for the other two, whose RTL has not changed
since), and of commit e409403 for the whole small build. The other units that release 1.5 added or changed
(the cluster receiver, the matching unit, the aligner, the record formatter, the output FIFO, the scrubber and
the spy) were laid out on commit 5bdea1d, and the rest are the release 1.4 runs on commit 83ed159 (the
fitter's netlist is the same as that of bf64505, on which it was laid out). Their RTL is unchanged since, so
they were not laid out again. Slack is in ps, and the cell count
includes the buffers that placement, clock tree and hold repair add. Run times are wall-clock times of the
layout flow with 4 threads on the 8-core development machine, with up to six other runs beside them (a load
of up to 27), so they are not a measure of the layout effort. Peak memory is that of the flow's largest stage.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Run time (s) | Peak (GB) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: |
| `fsy_lane_rx` | 1,891 | 0 | 295 | 45.5% | 1036.5 | 11.8 | 1320.8 | 10.9 | 0 | 0 | proved | 21 | 0.4 |
| `fsy_aligner` | 124,378 | 0 | 17,839 | 42.8% | 410.1 | 15.9 | 1162.8 | 7.6 | 0 | 0 | proved | 369 | 1.8 |
| `fsy_hit_window` | 42,145 | 0 | 5,923 | 47.8% | 591.1 | 20.9 | 1079.3 | 15.8 | 0 | 0 | proved | 175 | 0.8 |
| `fsy_wire_mask` | 143,548 | 0 | 20,476 | 44.1% | 503.8 | 22.2 | 1052.9 | 17.4 | 0 | 0 | proved | 403 | 2.4 |
| `fsy_noise_filter` | 83,950 | 0 | 10,121 | 18.5% | 616.9 | 11.6 | 1105.6 | 7.1 | 0 | 0 | proved | 351 | 1.8 |
| `fsy_shift_table` | 4,801 | 0 | 684 | 47.6% | 898.3 | 43.0 | 1249.0 | 26.5 | 0 | 0 | proved | 78 | 0.4 |
| `fsy_seg_finder` | 21,741 | 0 | 2,612 | 45.6% | 859.0 | 32.2 | 1247.5 | 13.3 | 0 | 0 | proved | 167 | 0.5 |
| `fsy_suppressor` | 20,923 | 0 | 2,758 | 45.8% | 1052.0 | 27.9 | 1332.5 | 13.8 | 0 | 0 | proved | 114 | 0.5 |
| `fsy_region_pairer` | 61,116 | 0 | 7,483 | 45.2% | 737.3 | 33.4 | 1165.9 | 15.9 | 0 | 0 | proved | 326 | 1.1 |
| `fsy_compactor` | 109,105 | 0 | 12,120 | 28.6% | 411.3 | 29.3 | 1002.2 | 13.1 | 0 | 0 | proved | 1,165 | 2.2 |
| `fsy_drift_refine` | 67,937 | 0 | 8,360 | 43.0% | 604.1 | 30.3 | 1116.9 | 9.4 | 0 | 0 | proved | 261 | 1.2 |
| `fsy_share_tx` | 4,960 | 0 | 713 | 45.1% | 1157.3 | 34.1 | 1379.3 | 14.7 | 0 | 0 | proved | 92 | 0.4 |
| `fsy_share_rx` | 4,548 | 0 | 683 | 43.8% | 1107.5 | 11.1 | 1483.8 | 9.8 | 0 | 0 | proved | 45 | 0.4 |
| `fsy_road_linker` | 58,688 | 8 | 34,598 | 40.6% | 660.0 | 27.8 | 1141.1 | 8.6 | 0 | 0 | proved | 192 | 1.2 |
| `fsy_track_fitter` | 23,987 | 11 | 40,767 | 40.4% | 701.0 | 6.3 | 1066.4 | 6.9 | 0 | 0 | proved | 152 | 0.8 |
| `fsy_polar_refine` | 6,226 | 1 | 4,466 | 12.6% | 582.7 | 10.8 | 1120.0 | 6.5 | 0 | 0 | proved | 66 | 0.5 |
| `fsy_calo_rx` | 22,131 | 0 | 3,318 | 43.0% | 764.2 | 11.2 | 1301.1 | 9.5 | 0 | 0 | proved | 299 | 0.5 |
| `fsy_calo_match` | 47,917 | 0 | 7,236 | 42.0% | 604.5 | 25.7 | 1234.5 | 7.2 | 0 | 0 | proved | 202 | 0.9 |
| `fsy_record_fmt` | 46,135 | 0 | 6,518 | 41.5% | 361.6 | 41.8 | 981.3 | 13.8 | 0 | 0 | proved | 132 | 0.8 |
| `fsy_out_fifo` | 8,145 | 6 | 17,912 | 40.6% | 460.4 | 42.8 | 1032.7 | 10.1 | 0 | 0 | proved | 275 | 0.5 |
| `fsy_axil_slave` | 648 | 0 | 87 | 55.1% | 1067.6 | 37.3 | 1127.5 | 18.2 | 0 | 0 | proved | 19 | 0.4 |
| `fsy_regs` | 34,224 | 0 | 4,839 | 42.7% | 539.8 | 12.4 | 996.4 | 7.8 | 0 | 0 | proved | 44 | 0.7 |
| `fsy_scrubber` | 761 | 0 | 105 | 48.3% | 1085.1 | 37.0 | 1339.7 | 19.0 | 0 | 0 | proved | 117 | 0.4 |
| `fsy_spy` | 24,490 | 6 | 17,147 | 42.8% | 268.4 | 23.0 | 956.6 | 8.3 | 0 | 0 | proved | 174 | 1.0 |
| `fsy_top` (whole small build) | 1,183,121 | 32 | 260,744 | 41.7% | 364.7 | 23.4 | 1049.1 | 8.1 | 0 | 0 | by unit | 880 | 14.3 |

The whole small build's synthesis gave 1,065,556 cells and 201,894 flip-flops. Its layout took 880 s of layout
flow with 4 threads and peaked at 14.3 GB (`make pnr PNR_UNIT=fsy_top`, from the flow's stage log). It meets
every target, with hold at BC +8.1 ps. Its reset net is timed from the synchronizer to every reset pin with
the layout's own trees. The routed netlist was not proved equal to the RTL as a whole, because a build is
proved unit by unit. The whole small build was laid out before the lane receiver's last change (commit
2a2b554, which clears its placed flag when a frame ends and adds an assertion), and that change was laid out
and proved in the unit's own layouts.

The aligner, wire mask, noise filter, region pairer and compactor have more than 40,000 cells after
synthesis in both builds, and so do the large build's hit window, drift refinement unit, road linker and record
formatter. The small build's drift refinement unit, hit window and record formatter and the large build's
suppressor and segment finder pass 40,000 cells with the buffers of layout. Every one of them is laid out whole
and meets the layout's targets whole. Only the road linker splits into sub-units below 40,000 cells (its road
store, its marks and the rest), and the others have no size parameter that would take them below it. A unit whose ports the die edge of a 40% core cannot hold gets a lower
core utilization (`syn/config.mk`): in the small build the noise filter 15% and the compactor 25%, in the large
build the noise filter 8%, the hit window 18%, the compactor 25%, the wire mask 30% and the region pairer 32%.
The polar-angle refinement unit gets 12% in both builds, so that its core is tall enough for the store's RAM
macro with its halo.

Every port delay of `syn/fsy.sdc` counts, in layout, from the clock's arrival at one register of the unit
(for `fsy_top` the first lane receiver's `beat_q[0]`), with separate minimum and maximum delays. Before the
clock tree that arrival is 0, and after it the port paths see the propagated arrival at each corner, as the
registers of the unit before and after do inside the block. The whole build's ports saw 735 to 772 ps at
WC and 433 to 454 ps at BC (`make pnr PNR_UNIT=fsy_top`). A port is therefore timed within the tree's skew of
the other registers, not against its earliest and latest arrival. `scripts/pnr_report.py` fails a unit whose
ports are still timed against an ideal clock. The sign-off hook also writes the worst hold path into the
noise filter and the wire mask, whose inputs missed hold in earlier unit layouts with an ideal port clock
(`6_signoff_hold_<corner>_<instance>.rpt`), and the same run gave these:

| Instance | Hold WC | Hold BC |
| --- | ---: | ---: |
| `u_noise_filter` | 53.1 | 13.2 |
| `u_wire_mask` | 58.0 | 16.0 |

### Large build

The large build's table gives its `make pnr BUILD=large` runs on the same RTL as the small build's table
(the current logic for the lane receiver, the AXI4-Lite slave and the register file, commit 5bdea1d for the other units that the cluster matching added or changed, commit 83ed159 for the others, the
fitter laid out on bf64505 with the same netlist), in the same terms. Every unit meets every target. The thinnest margins are the noise filter's hold of +4.2 ps at WC and the compactor's setup of
+94.9 ps at WC, both on paths from input ports. The ports saw the propagated clock at 21 to 560 ps at WC and BC,
depending on the unit's size.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence | Run time (s) | Peak (GB) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: |
| `fsy_lane_rx` | 1,871 | 0 | 294 | 45.4% | 1076.1 | 12.2 | 1342.3 | 11.2 | 0 | 0 | proved | 19 | 0.4 |
| `fsy_aligner` | 197,697 | 0 | 28,296 | 42.8% | 419.3 | 14.9 | 1182.2 | 8.3 | 0 | 0 | proved | 310 | 2.7 |
| `fsy_hit_window` | 83,643 | 0 | 11,770 | 21.6% | 631.8 | 10.4 | 1095.3 | 10.7 | 0 | 0 | proved | 313 | 1.4 |
| `fsy_wire_mask` | 293,835 | 0 | 41,643 | 33.6% | 326.5 | 24.7 | 918.8 | 17.7 | 0 | 0 | proved | 736 | 5.0 |
| `fsy_noise_filter` | 190,632 | 0 | 22,271 | 10.8% | 356.4 | 4.2 | 936.9 | 7.3 | 0 | 0 | proved | 352 | 2.7 |
| `fsy_shift_table` | 8,740 | 0 | 1,256 | 47.4% | 960.9 | 48.2 | 1280.3 | 28.0 | 0 | 0 | proved | 114 | 0.4 |
| `fsy_seg_finder` | 43,316 | 0 | 5,156 | 45.5% | 756.7 | 29.3 | 1180.4 | 13.6 | 0 | 0 | proved | 169 | 0.8 |
| `fsy_suppressor` | 41,627 | 0 | 5,447 | 45.9% | 942.4 | 29.9 | 1287.4 | 14.1 | 0 | 0 | proved | 241 | 0.7 |
| `fsy_region_pairer` | 122,570 | 0 | 14,944 | 36.4% | 668.2 | 23.2 | 1129.8 | 12.6 | 0 | 0 | proved | 408 | 2.0 |
| `fsy_compactor` | 229,647 | 0 | 24,954 | 29.7% | 94.9 | 26.8 | 769.9 | 13.2 | 0 | 0 | proved | 2,193 | 4.3 |
| `fsy_drift_refine` | 70,720 | 0 | 8,649 | 43.0% | 533.8 | 32.1 | 1089.3 | 10.6 | 0 | 0 | proved | 264 | 1.2 |
| `fsy_share_tx` | 4,960 | 0 | 713 | 45.1% | 1157.3 | 34.1 | 1379.3 | 14.7 | 0 | 0 | proved | 91 | 0.4 |
| `fsy_share_rx` | 4,548 | 0 | 683 | 43.8% | 1107.5 | 11.1 | 1483.8 | 9.8 | 0 | 0 | proved | 103 | 0.4 |
| `fsy_road_linker` | 53,924 | 8 | 34,171 | 40.6% | 668.3 | 29.6 | 1137.7 | 10.9 | 0 | 0 | proved | 214 | 1.2 |
| `fsy_track_fitter` | 23,987 | 11 | 40,767 | 40.4% | 701.0 | 6.3 | 1066.4 | 6.9 | 0 | 0 | proved | 185 | 0.8 |
| `fsy_polar_refine` | 6,226 | 1 | 4,466 | 12.6% | 582.7 | 10.8 | 1120.0 | 6.5 | 0 | 0 | proved | 112 | 0.5 |
| `fsy_calo_rx` | 22,131 | 0 | 3,318 | 43.0% | 764.2 | 11.2 | 1301.1 | 9.5 | 0 | 0 | proved | 127 | 0.5 |
| `fsy_calo_match` | 47,917 | 0 | 7,236 | 42.0% | 604.5 | 25.7 | 1234.5 | 7.2 | 0 | 0 | proved | 246 | 0.9 |
| `fsy_record_fmt` | 46,135 | 0 | 6,518 | 41.5% | 361.6 | 41.8 | 981.3 | 13.8 | 0 | 0 | proved | 183 | 0.8 |
| `fsy_out_fifo` | 8,145 | 6 | 17,912 | 40.6% | 460.4 | 42.8 | 1032.7 | 10.1 | 0 | 0 | proved | 90 | 0.5 |
| `fsy_axil_slave` | 648 | 0 | 87 | 55.1% | 1067.6 | 37.3 | 1127.5 | 18.2 | 0 | 0 | proved | 20 | 0.4 |
| `fsy_regs` | 34,049 | 0 | 4,848 | 42.7% | 592.6 | 10.7 | 987.9 | 8.3 | 0 | 0 | proved | 49 | 0.7 |
| `fsy_scrubber` | 769 | 0 | 106 | 47.6% | 1065.9 | 34.6 | 1329.5 | 19.1 | 0 | 0 | proved | 59 | 0.4 |
| `fsy_spy` | 32,971 | 6 | 17,928 | 43.8% | 362.9 | 14.2 | 994.9 | 8.9 | 0 | 0 | proved | 209 | 1.0 |

The whole large build is not laid out. Its synthesis gives 1,828,595 cells, 1.71 times the small build's
1,072,140, and the small build's layout peaked at 14.2 GB, so the large build's projects to about 24 GB, more
than the development machine's memory (see `doc/known_issues.rst`).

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
| `make pnr` | Layout of every unit of the small build (`BUILD=large` for the large build) with the stock OpenROAD flow and the settings in `syn/`, outside CI, into `build/pnr/<build>/<unit>/` (`PNR_UNIT=` for one unit, `PNR_UNIT=fsy_top` for the whole build), with `FLOW_HOME` set to the flow's `flow` folder. Each unit is synthesized, placed and routed, and its routed netlist is proved equal to the RTL. `scripts/pnr_report.py` prints one line a unit and fails on a missing or unreadable report, negative setup or hold slack at the slow (WC) or fast (BC) corner, a router DRC violation, an unrouted net and a failed equivalence proof |
| `make equiv BUILD=b SYNTH_TOP=m` | Synthesis of one unit and a proof that its netlist (or `EQUIV_NETLIST=`, such as a routed netlist) equals its RTL |
| `make equiv-units` | Every unit of a build (`BUILD=large` or `small`) synthesized and proved on its own, then the top against its units as black boxes |
| `make gatelevel` | The small build's synthesized netlist on the simulator with the cell models, from an unknown start: control outputs known after reset, and frames of tracks bit-exact with the model (outside CI, about half an hour) |
| `make test-model` | The reference model's own tests |
| `make formal` | Every proof in `formal/`, with each task's outcome and depth; an undecided proof fails (see the guide "Proofs and coverage") |
| `make coverage` | The module runs that reach some line or branch arm that no other run reaches, and `test_calo_basic`, the one that sends cluster frames to the block (`COVERAGE_TESTS` on the large build and `COVERAGE_TESTS_SMALL` on the small build), under Verilator with line coverage, then line and branch coverage of `rtl/` against the 90% target, with the exclusions in `dv/coverage_exclusions.txt`. A test that fails under Verilator fails the check |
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
