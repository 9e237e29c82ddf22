Known issues
============

This list holds every test that fails, every target that is not met, every check that was not run and every
weakness found by a probe, a test or by reasoning. Each entry gives its reason. An entry leaves the list only
when the test that shows it passes or the item is built.

Failing tests and unmet targets
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - Reason
   * - The large build's refined polar resolution against the azimuth-0 figure
     - ``test_polar::test_polar_resolution`` (``make test TESTS=test_polar``) fails its limit of 1.5 on the
       large build and is marked as an expected failure there. With 1,002 projected tracks the polar code's
       RMS error is 56.81 (0.01 degree) with the refinement off, 3.58 with it on and 1.79 for the same tracks
       at azimuth 0, so the ratio is 2.00. The other two conditions hold: on is 0.063 of off, and the momentum
       and azimuth codes are the same on and off. The small build meets all three (57.34, 2.72 and 1.96,
       ratio 1.38). Every record of the run matches the model. The correction is looked up by the fitted
       azimuth code, whose own error (about 0.40 degree RMS in the large build, 0.24 in the small build)
       moves the correction by up to 0.18 degree per degree of azimuth near 40 degrees polar and 20 degrees
       azimuth. Two attempts were made in the table generators. The first is the shipped least-squares fit of
       ``V`` and ``S`` in each bin to 20,000 projected tracks. The second, a study with the model alone, tried
       shared and shrunk azimuth coefficients, other coefficient classes, 100,000 tracks for the refinement
       table and a nearest-neighbour mean of the correction over 96,527 tracks, which bounds every function
       of the two fitted codes at a ratio of 1.76. A table looked up with the true azimuth gives 1.13, so the
       limit needs a better azimuth code, which is a change of the drift-time refinement or of the fit and
       not of a table. Fitted nominal crossings gave the best figures of that study (2.74 on, ratio 1.68 on
       one seed and 2.21 on the test's seed), and coarser classes passed 1.5 only by making the azimuth-0
       figure worse, so neither was adopted.
   * - The large build's synthesis margin
     - The large build meets 480 MHz at the slow corner (``make synth``), but with a worst slack of +29.7 ps
       against the aim of 100 ps, and the synthesis report's layout estimate of the same netlist is -42.4 ps
       against the aim of no negative figure. The worst path runs in a region pairer, from its phase register
       (``g_region[0].u_region_pairer/phase_q[1]``) into its candidate register. The worst endpoint and its
       figure move by tens of picoseconds between netlists whose RTL differs far from it (the compactor's kind
       totals and the record formatter's result time have each been worst), so no single path sets the
       margin. Two attempts were made at release 1.4's margin: the first restructured the
       compactor's kind totals, the region pairer's bounds, the linker's offsets, the aligner's frame decision
       and close rule, the CRC, the drift refinement's lookup and the AXI4-Lite slave's address (+74.5 ps), the
       second formed the fitter's products as carry-save words (+93.6 ps). The figures use ideal clocks and wire
       loads by fan-out, and hold is not timed in synthesis. Every unit of the large build meets its layout on
       its own (``make pnr BUILD=large``), but the wires between units have not been laid out. The small build
       has +129.9 ps and an estimate of +13.8 ps.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Layout of the whole large build
     - Every unit of the large build is laid out on its own and meets every target (``make pnr BUILD=large``),
       but the whole build is not laid out. The whole small build was laid out on commit e409403
       (``make pnr PNR_UNIT=fsy_top``, which meets every target), with 1,065,556 cells after
       synthesis and a peak memory of 14.3 GB. The large build has 1,831,765 cells after
       synthesis (``make synth``), 1.71 times as many, so its layout projects to about 24 GB, more than the
       development machine's memory, with no swap. The setup of the wires between the large build's units is
       therefore timed only in synthesis (``make synth``, commit e409403), at the slow corner against an ideal
       clock with wires estimated by fan-out, and their hold is not timed. The same run times the reset release
       from the reset synchronizer (``u_reset_sync``), also against an ideal clock. Of the netlist's 235,140
       asynchronous set and reset pins, 117,568 are released by the synchronizer's net, 117,568 are tied off
       and 4 are the synchronizer's own. Synthesis leaves the reset net unbuffered and times its recovery at
       the slow corner with the net counted as buffered by its own estimate: the worst slack is +1,578.6 ps,
       to ``g_lane[5].u_lane_rx/gap_q[0]``. OpenSTA then gives that net of the synthesized netlist a tree of
       buffers (``BUFx4``, at most 16 loads each, 7,840 buffers in 4 levels, no wires) and times recovery and
       removal at both corners. The worst recovery slack is +1,650.2 ps at WC, to
       ``u_aligner/queued_cfg_q[6]``, and the worst removal slack is +85.7 ps at BC, from
       ``u_reset_sync/sync_q[1]`` to ``u_wire_mask/rsp_q[9]``.
   * - Removal of the large build's reset release against a clock tree
     - The removal check of the reset release (listed above) uses an ideal clock and a modelled reset tree,
       because the whole large build is not laid out. It leaves out the skew between the clock at the
       synchronizer and at each flip-flop, and the wires of both trees. The worst path arrives at 123.7 ps at
       BC: 41.6 ps from the synchronizer's clock through its inverter, and 82.1 ps in the four buffers of the
       modelled reset tree. It is required at 38.0 ps (20.0 ps of clock uncertainty and 18.0 ps of removal
       time), so its slack is 3.6 ps plus the reset tree's delay minus the clock's skew from the synchronizer
       to the flip-flop. With the model's 82.1 ps, a clock tree that delivers the clock to that flip-flop more
       than 85.7 ps later than to the synchronizer would fail the check, and so would any skew that exceeds the
       real reset tree's delay to the flip-flop by more than 3.6 ps. Recovery, with more than 1,500 ps to
       spare, does not depend on the trees in this way. The small build's whole layout times the same release
       with its real clock and reset trees.
   * - Whole-build runs on the delivered RTL
     - The synthesis of both builds (``make synth``, ``make synth BUILD=small``), the whole small build's layout
       (``make pnr PNR_UNIT=fsy_top``) and its gate-level run (``make gatelevel``) ran on commit e409403, and
       were not run again on the delivered RTL. The two differ only in the lane receiver (``fsy_lane_rx``),
       whose delivered RTL clears its placed flag when a frame ends and asserts that a frame holds a buffer
       only while its lane receives. That unit was synthesized, laid out and timed on both builds in its own
       layouts (``make pnr PNR_UNIT=fsy_lane_rx``, and the same with ``BUILD=large``), and its routed netlist
       was proved equal to its RTL, so the change is checked in its unit but not in a whole-build netlist,
       layout or gate-level simulation.
   * - Equivalence of a whole build's netlist
     - Both builds are proved unit by unit (``make equiv-units``), with the top proved against its units as
       black boxes. This covers each unit's own netlist, not the single netlist that ``make synth`` writes
       for a whole build, whose modules are optimized across their borders. A flat proof of the small build
       gave no answer within its budget of 3,600 seconds.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Close tracks pair with the wrong stereo segment
     - The pairer keeps the candidate with the highest sum, so with six tracks a region whose images lie only
       four or more wires apart it often takes the neighbouring track's stereo segment. The model keeps about
       93% of such tracks at every slope tolerance, with about 1.2 fake region segments a frame.
       ``test_pairing`` spaces its tracks 12 wires apart and meets the 99% figure.
   * - The pairing figure rests on the generator's geometry
     - Stereo layer 0 lies six layers beyond axial layer 0, the regions sit at 80, 100 and 120 cells, azimuths
       span 20 degrees either side and slopes are uniform. Other geometry can change the figure. One track in
       1,197 is lost in the large build when a noise hit moves its axial segment nine patterns away, which the
       model predicts.
   * - The small build has no slope test at the default tolerance
     - With 8 slope patterns a tolerance of 7 accepts every pair of slopes, so the small build pairs on the phi
       offset and the region minimum alone.
   * - Some stimuli use whole-wire stereo images
     - The cap and spy tests and the tied-pattern cases shift the stereo image by whole wires with the axial
       slope, so they do not exercise real stereo images.
   * - The refinement's sign comes from the pattern's mean crossing
     - A correction takes its side of the wire from the sign of the pattern's nominal crossing in the
       reference layer. A track that crosses that layer on the other side of the wire gets a correction of the
       wrong sign, up to two drift distances off. Layers whose nominal crossing is near zero are the most
       exposed, and the fixed reference order 2, 3, 1, 4, 0, 5 does not prefer the layer whose side is surest.
       The model shares this, so the tests do not see it.
   * - The resolution figure rests on the generator
     - Every timed hit gets the bin nearest to its straight track's exact distance from the wire, with no
       drift-time smearing, and noise hits get random bins. ``test_drift_resolution`` measures the
       layer-0 estimate ``w + c / 16`` of the specification, which is also the position the fit takes.
   * - The track code figures rest on the generator and the code units
     - ``test_drift_codes`` measures refined over unrefined RMS of 0.870, 0.368 and 0.345 (momentum, polar,
       azimuth) in the large build and 0.897, 0.174 and 0.201 in the small build, on one generator seed, with
       tables fitted to the same generator. The momentum of the fastest tracks needs more gain than a 16-bit
       coefficient gives at the tables' unit of 2 MeV, so part of its error stays with refinement. The
       specification gives no code units; they are the table generator's choice.
   * - The large build's tightest frame is on time with one cycle to spare
     - A frame released 40 cycles after its anchor (after a time-out close), with an input-loss gap record
       and 16 matches from the last two inner segments, has its fitter done two cycles before the formatter
       launches it by the schedule budget of L = 157. ``test_share_latency_worst`` and
       ``test_window_latency_worst`` run this frame on both builds, without and with two-frame mode, and it
       is on time, also with the polar-angle refinement on (``test_polar_latency_share_worst`` and
       ``test_polar_latency_window_worst``) and with every mode on
       (``test_polar_latency_all_modes_worst``), and with the cluster matching on as well
       (``test_calo::test_calo_latency_share_worst``, ``test_calo_latency_window_worst`` and
       ``test_calo_latency_all_modes_worst``). A second cycle added between the compactor and the formatter
       would make it late. The bound of the refinement and the matching on the launch lies 7 cycles before
       the budget's launch for this frame. The small build has 9 cycles to spare.
   * - The crossing figure holds for sparse events
     - The ring test's 99.63% is measured on events whose tracks lie at least 12 wires apart. With denser
       events crossing tracks near an edge merge into one segment or take each other's road window, and the
       model reports about 73% of crossing tracks at 8 tracks an event with 75% crossing.
   * - Share counter events are timed by the design
     - The specification times a share counter's count from its event but does not give the cycle of the
       event after the port's beat. The receive ports count good, bad, late and replaced packets three cycles
       after the deciding beat is at the port, and missing halos with the halo. The tests read the share
       counters after traffic.
   * - The model reads share beats only within its run
     - The model runs the receive ports up to the later of its last deadline and the last lane beat plus twice
       the lane time-out and the skew window, and ignores share beats after that. A test that drives a packet
       later gets a counter mismatch when the block counts it, but a fault that also leaves it uncounted would
       not be seen. The model does not flag such beats.
   * - A header missed behind an overrun
     - A header that finds two completions waiting is judged two cycles later, and the two beats after it are
       taken as its hit beats. When it proves an overrun, a good header among those two beats is missed,
       where the specification would start a frame on it. Within the input contract those beats can only be
       hit data that happens to carry the header marker and the lane's id. Found by reasoning, not by a test.
   * - A lane that completes again while its completion waits in a queued window
     - The specification keeps at most one queued window and opens no window until its hand-over (Sector
       frame assembly, Queued window), and the aligner covers both cases beside a queued window
       (``HeldBesideQueued`` and ``QueuedLaneCompletesAgain``). In the large build a lane frame of at least 26
       beats cannot end before a queued window's hand-over, so a lane cannot complete again there. In the
       small build it needs a skew of 14 cycles, outside the input contract. ``test_queued_lane_again`` drives
       that skew and reaches the case, with a header in the hand-over cycle that overruns, and matches the
       model. Searches of the model found no lane timing within the contract that reaches it in the small
       build, but that is not proved.
   * - Two-frame mode raises the fake track rate
     - A union doubles the hits that the search sees. ``test_window_split_tracks`` reports 0.095 tracks a frame
       that no generated track owns with the mode on, against 0.011 with it off, in the large build (0.002
       against 0.000 in the small build). The records match the model, and the specification sets no limit.
   * - The two-frame efficiency figures have a small margin and rest on the generator
     - ``test_window_split_tracks`` reports 99.42% of 1,028 split tracks in the large build and 99.43% of 1,048
       in the small build, 6 tracks each from the 99% limit. Tracks are at least 12 wires apart, every hit's
       drift time is its distance over half a cell times one frame with no smearing, and the figures are
       counted over the tracks that the model reports when all their hits are in one frame. At D_pos = 1 and
       D_phi = 2 no track was reported in two frames.
   * - The new-track runs carry little noise
     - ``test_window_new_tracks`` adds noise at 0.002 a wire, which gives no fake track in either mode, so its
       fake rate says little. Its slot layouts are directed: tracks two frames apart get stereo shifts of
       opposite sign, because a new track on the wires of a track that the previous frame marked again is
       suppressed as the specification states (``test_window_cases::test_window_new_track_suppressed``).
   * - The seen stage's tight case is tested with dead-wire segments
     - ``test_window_floor_last_inner`` reaches releases 24 cycles apart only after lanes 2 to 5 time out, so
       its middle and outer segments come from dead wires credited as hits, and its H3 case covers the inner
       region's own data.
   * - The compactor and the hit window are large
     - The old-segment test nearly doubles the compactor (182,879 cells and 5,907 flip-flops in the large
       build with ``make synth SYNTH_TOP=fsy_compactor``, against 105,175 and 2,786 in release 1.2), about 15%
       of it in the 3,072 phi-window look-ups. The hit window adds 18,538 flip-flops in the large build (9,322
       in the small build) for the kept frame and the union register. Neither was made smaller.
   * - The road linker passes the split guide
     - ``fsy_road_linker.sv`` holds about 657 lines of logic after the marks moved into ``fsy_link_marks.sv``,
       past the guide of about 600 lines a file.
   * - Two strobe offsets are typed in the unit testbenches
     - ``dv/tb/unit_schedule.py`` places unit strobes from the package's schedule constants, except the
       release 8 cycles after the anchor and the pairers' done 7 cycles after the suppressors' done, which
       are typed in. A change of either unit's timing must be carried there.
   * - Spy reads between a freeze and the next judgement are checked against the specification
     - The model judges a frame at its release and the block at its summary, so ``test_spy`` compares the
       reads between a freeze and the judgement of the next frame that an arm or request reaches with the
       specification's outcome, timed from the model's FIFO entry cycles with 10 cycles to spare, and all
       other spy reads with the model.
   * - The full scrub pass is run at interval 1
     - ``test_scrub_full_pass`` runs at interval 1, not at the reset interval of 16, which would take about
       12 ms of simulated time.
   * - The stress run's limits
     - FIFO_SEC and SPY_SEC are checked within bounds, and counters read during traffic are checked within a
       window of 160 cycles behind to 8 cycles ahead of the model. Scrub, FIFO and spy log entries are
       compared as a set, because the cycle in which they are formed is not seen at the ports. Table words in
       rows that the scrubber can reach during the run get no upset that frames read, because a frame that
       reads a word around its scrub may or may not count it. The double-bit FIFO and spy upsets assume the
       data bits at the bottom of a codeword, and the FIFO's double-bit rows are found by that assumption as
       stored words whose low 32 bits hold the number of a frame not yet sent.
       Invariant findings that name only frames of the hold in which every frame skips a number are left
       out. There a drop run that a frame joins while the gap places are full spans numbers that input-loss
       records also name, and a merged record can cover a frame that a placed record names, so such frames
       lie in two gap records. The block gives the same records as the model there.
   * - The refinement bin words have no check bits
     - The bin words of the refinement table are registers, like the road window modes, and the scrubber does
       not read them. An upset in one changes the bins of every frame on its bank with no flag, as an upset in
       any other configuration register does. The testbench upsets only the RAM models.
   * - The polar figures rest on the generator's projected geometry
     - ``test_polar_resolution`` draws tracks in the projected geometry, in which the axial images follow
       atan(tan θ cos φ) and the truth stays θ, and fits the refinement table to the same generator on another
       seed. The figures measured before this release keep the earlier geometry, in which the axial images
       follow θ. The README says which geometry each figure uses.
   * - The resolution limit favours a poor azimuth-0 figure
     - The 1.5 limit compares the refined figure with the figure of the same tracks at azimuth 0. Once the
       correction's own error is about 2.1 (0.01 degree), the ratio passes only when the azimuth-0 figure is
       about 1.9 or more, so a better polar fit makes the limit harder to meet.
   * - The trailer beat shares the status kind
     - TUSER has no kind left for the trailer, so it carries the status kind, and a receiver finds it as the
       frame packet's beat with TLAST.
   * - The resolution test fits its roads and coefficients to the earlier geometry
     - ``test_polar_resolution`` fits the refinement table to projected tracks, but its roads and fit
       coefficients come from the generator's tables for the earlier geometry, in which the axial images follow
       θ. Tables fitted to projected tracks were not tried, so the off figure may be larger than a detector
       with such tables would see.
   * - The refinement counters are not run to saturation
     - POLAR_SEC and POLAR_DED are not counted up to their limit in any test, since that takes about 4 x 10^9
       events. The saturation logic is the same as that of the other error counters.
   * - No upset of a trailer beat held in the output FIFO
     - The stress run's double-bit upsets of the output FIFO land on held status beats, which the model can
       find. No test upsets a held trailer beat, because the model cannot tell which row holds it.
   * - The every-mode tightest-frame test refines few segments
     - ``test_polar::test_polar_latency_all_modes_worst`` turns on every mode, but its middle and outer
       segments come from dead wires and its grouped frames carry few time beats, so only 78 segment views are
       refined over 21 frames. The latency does not depend on the data, so this weakens only the data check.
   * - The fitter's extreme operands are reached only by a probe
     - The top-level tests take their fit coefficients from the model's tables, so the largest offsets and
       coefficients may never meet in the fitter's carry-save products there. A Verilator probe of the
       product code alone, run once and not kept, compared 2 million random and corner operands and every
       offset from -8,192 to 8,191 against extreme coefficients with no mismatch, and the fitter's assertions
       compare each product and sum with values formed directly from the operands in every simulation.
   * - The large build's thinnest layout margins
     - In the large build's unit layouts (``make pnr BUILD=large``) the noise filter meets hold at WC by 4.2 ps
       on its input ports, although its repair aims 10 ps past zero, and the compactor meets setup at WC by
       94.9 ps on a path from an input port. Both depend on the port budgets of the constraints.
   * - A frame that the output FIFO drops still marks its segments
     - The linker marks a frame's segments whatever becomes of its records, as the specification states, so
       when the output FIFO drops frame F-1 under backpressure a track that F finds again is a repeat and is
       reported in neither frame. The gap record names F-1. ``test_window_cases::test_window_fifo_drop``
       drops such a frame on both builds and checks this outcome against the model.
   * - The specification follows the block's timing
     - In this release the specification was aligned with the block's timing, rather than the block with the
       specification, for the register snapshot at the close, the UNION_FRAMES, UNION_MISSES and FRAMES_SENT
       count cycles and the hand-over after a discarded window.
   * - Cycle-level timing left open by the specification
     - The specification gives the cycle in which a counter counts its event, but not the beat cycles under
       backpressure, and the reference model's counters are not cycle-exact. The tests check counters within
       windows and the beats against the port.
   * - Synthesis closure rests on the tool's aim
     - Synthesis aims at 88% of the period. Without that aim it spends all slack that its layout estimate
       allows and the netlist missed by about 230 ps. The clock in the constraints is unchanged.
   * - Port budgets are assumptions
     - The specification gives no I/O timing. The constraints assume 400 ps of input and output delay, a
       minimum input delay of 40 ps and 100 ps of setup uncertainty.
   * - Units past 40,000 cells are laid out whole
     - The aligner, wire mask, noise filter, region pairer and compactor have no size parameter and no sub-unit
       below 40,000 cells, so each is laid out whole. So are the small build's drift refinement unit, hit
       window and record formatter and the large build's hit window, drift refinement unit, record formatter,
       suppressor and segment finder, which pass 40,000 cells after synthesis or with the buffers of layout.
       The large build's road linker (50,669 cells after synthesis) is laid out whole as well, although its
       road store, its marks and the rest are each below 40,000 cells, and it meets every layout target whole
       (``make pnr BUILD=large``).
   * - One timing view of the RAM macros
     - The fakeram7 macros have one Liberty view, so the same macro timing is used at both corners.
   * - Layout report limits
     - The unrouted-net count finds nets with no wire at all, and a partly wired net is caught only as a router
       DRC violation. Antenna results are not part of the layout report. Hold repair roughly doubles the cell
       count of the units with thousands of input ports.
   * - Proofs of equivalence use replace mode
     - The netlist from any power-up acts like the RTL from some power-up. The proofs do not check the reset
       state, which the gate-level reset test checks instead.
   * - The output FIFO proof is bounded
     - Frame-order conservation through the output FIFO is proved to depth 14 at a two-frame FIFO. An
       unbounded proof did not converge in 30 minutes. The aligner's order proof is unbounded.
   * - ``test_segments`` and the large build of ``test_scrub`` are left out of ``make coverage``
     - Under Verilator with coverage, ``test_segments`` takes about 500 CPU seconds and is the only run that
       reaches one line of ``fsy_noise_filter.sv`` (bleed width 3). The large build of ``test_scrub`` takes
       about 650 and is the only run that reaches the row wrap of a full scrub pass (one branch arm of
       ``fsy_scrubber.sv``). One line of ``fsy_crc32_64.sv`` is reached by no run.
   * - The coverage run's selection was measured once
     - Coverage runs only the module runs that reach some line no other run reaches, as measured at one
       commit. A new line reached only by a run left out shows as missed, and only a drop below 90% fails CI.
   * - Mutant rows name one test case or one module each
     - An RTL change that moves a kill to another case shows a row that names one case as survived, and its
       test must be chosen again. Most rows of the sharing and two-frame draws name a whole module, which
       costs CI time. The mutation run simulates the committed RTL against the working tree's testbench.
   * - An expected failure covers only a failed check of the testbench
     - A test marked as an expected failure that fails by a simulator assertion or by the cycle watchdog still
       counts as failed.
   * - Verilator models open only the ports, the RAM arrays and the aligner's close and hand-over pulses
     - A test that reads any other internal signal fails under Verilator until the runner's list of public
       signals is widened.
   * - Four cluster buffers outside the input contract
     - Within the input contract a cluster frame waits at most from 32 cycles before its anchor to a deadline
       after a release wait of 6 cycles, which four buffers always cover. A frame released 40 cycles after its
       anchor has its deadline at ``t_anchor`` + 93 (+ 85 in the small build), and its cluster frame, if it
       came 32 cycles before the anchor, is kept only while the anchors four frames apart lie more than 125
       cycles apart (117 in the small build). A burst of frames 26 cycles apart that each wait about 40
       cycles for their release can therefore lose a cluster frame to the age rule or to a replacement, and
       its frame reports the clusters missing. No test drives such a burst.
   * - A bad cluster frame exactly 32 cycles before its anchor
     - The cause of absent clusters takes the bad decisions from the previous frame's release to the frame's
       own. With frames exactly 32 cycles apart, a cluster frame of F that the receiver judges bad in the
       first cycle of the input contract (32 cycles before F's anchor) is judged in the release cycle of the
       frame before F and counts for it, as the specification says.
   * - The formatter's check of the matching's budget uses a fixed schedule figure
     - ``fsy_record_fmt`` refuses to elaborate when ``POLAR_DELAY`` + ``CALO_DELAY`` exceeds the 20 cycles
       that the tightest frame leaves, with that frame's fitter done taken as 129 cycles after its anchor
       stamp from the schedule. A change of the schedule must update the figure by hand. The assertion
       ``MatchBeforeMatchBeat`` checks every simulated frame.
   * - The prediction table has no check bits
     - The prediction table is 4,096 flip-flops without SECDED and is not scrubbed, as the architecture
       plans for tables in flip-flops. Upsets are injected only into the RAM models, so no test upsets it.
