Verification plan
=================

The block is verified at the top level against one transaction-level reference model, written in NumPy from
the interface specification (``dv/model``). The testbench drives the six lanes and the register bus, collects
every record on the AXI4-Stream port, and checks each record bit-exact against the model together with three
invariants:

* every input frame number yields exactly one status record, in order, or lies in exactly one gap record,
* every record is bit-exact with the model,
* the latency from the anchor trailer to the last beat of a frame packet is L for every frame that meets the
  conditions of the specification.

The testbench uses cocotb with pyuvm, cocotb-coverage and cocotbext-axi. Top-level tests start from a random
two-state initial state, run with assertions on and fixed seeds, and stop through a cycle watchdog if the
design hangs. The finder and suppressor, the compactor, the road linker, the hit window, the output FIFO and
the error log also have unit testbenches.

A unit testbench that drives ``frame_ctl_t`` or another packed port by hand packs it with the layout read from
the shared package of the build it runs (``dv/tb/pkg_layout.py``), so that a field added to the package moves
the testbench with it. It places the unit strobes of a frame with ``dv/tb/unit_schedule.py``, which counts
from the model's send cycle and takes ``SEND_LAST_STEP``, ``COMPACT_STEPS`` and ``HALO_DELAY`` from the
package. Expected values still come from the model.

Running the tests
-----------------

``make test`` runs every test module on the simulator for the large build, and the modules marked for the
small build on the small build. ``make test TESTS=test_lanes`` runs one module. ``make test SIM=verilator``
runs the same modules under Verilator, which also measures line and branch coverage.

Verilator runs
--------------

Every test module was run once under Verilator with ``make test SIM=verilator`` and again with
``BUILD=small``, first on the tree before the drift-time tests were committed and then, for the coverage
selection, on every module with the drift-time tests. A module that failed was run again once its fix had
been committed. ``test_drift``, ``test_drift_cases`` and ``test_stress`` stopped under Verilator on the
refinement unit's range assertion, which Verilator evaluated wrongly. They passed on both builds on a copy of
the RTL with the range written as two compares, which is the committed form since, and ``test_drift_cases``
passed again on the committed RTL on the large build. The counts are tests passed and failed, with the tests
that the module skips on that build left out.

.. list-table::
   :header-rows: 1

   * - Module
     - Large build
     - Small build
   * - ``test_frames``
     - 1 passed
     - 1 passed
   * - ``test_lanes``
     - 14 passed
     - 4 passed
   * - ``test_output``
     - 6 passed
     - not run on this build
   * - ``test_pairing``
     - 1 passed
     - 1 passed
   * - ``test_regs``
     - 5 passed
     - not run on this build
   * - ``test_scrub``
     - 7 passed
     - 4 passed
   * - ``test_segments``
     - 6 passed
     - not run on this build
   * - ``test_spy``
     - 4 passed
     - 4 passed
   * - ``test_stress``
     - 3 passed
     - 1 passed
   * - ``test_tracks``
     - 7 passed
     - not run on this build
   * - ``err_log.test_err_log``
     - 4 passed
     - 4 passed
   * - ``fifo.test_out_fifo``
     - 7 passed
     - 7 passed
   * - ``linker.test_linker``
     - 4 passed (1 passed and 2 failed on the first run, which failed the same way on the simulator)
     - 4 passed (1 passed and 2 failed on the first run)
   * - ``seg.test_seg``
     - 5 passed
     - 5 passed
   * - ``test_drift``
     - 6 passed
     - 6 passed
   * - ``test_drift_cases``
     - 7 passed
     - 7 passed
   * - ``test_drift_coverage``
     - 2 passed
     - not run on this build
   * - ``test_drift_mutants``
     - 1 passed
     - 1 passed
   * - ``test_drift_mutants_lanes``
     - 1 passed
     - 1 passed

The modules of two-frame mode were run under Verilator with line coverage to choose the coverage selection
for two-frame mode. The linker bench, with its union tests, was run on the small build only.

.. list-table::
   :header-rows: 1

   * - Module
     - Large build
     - Small build
   * - ``test_window``
     - 5 passed
     - 5 passed
   * - ``test_window_cases``
     - 12 passed
     - 12 passed
   * - ``hit_window.test_hit_window``
     - 2 passed
     - 2 passed
   * - ``compactor.test_compactor``
     - 5 passed
     - 5 passed
   * - ``test_drift_floor``
     - 1 passed
     - 1 passed
   * - ``linker.test_linker``
     - not run
     - 13 passed

Top-level tests
---------------

Every module runs on the large build. ``test_frames``, ``test_spy``, ``test_pairing``, ``test_scrub``,
``test_stress`` and nine tests of ``test_lanes`` (``test_early_lane``, ``test_cadence_violation``,
``test_longest_legal_gaps``, the two overrun tests, the two header-after-close tests and the two jump tests)
also run on the small build, where the unit benches run as well. The other lane, output, register, segment and
track tests are skipped on the small build, because their logic does not depend on the wire count and the
large build covers it within the regression's time. ``test_cadence_violation`` and
``test_early_jump_cadence_error`` are skipped on the large build, where a lane frame is 26 beats long, so two
trailers less than 26 cycles apart cannot be sent.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_frames``
     - ``test_random_frames``
     - Random frames with noise and tracks at one frame per 32 cycles, records bit-exact, constant latency,
       then the sector counters, IRQ_STATUS, LOG_STATUS and every error log entry against the model
   * -
     - ``test_small_build_frames``
     - The same on the small build
   * - ``test_lanes``
     - ``test_crc_error_trailer``
     - CRC error on the trailer beat, CRC code, recovery within 4 frames
   * -
     - ``test_lane_one_frame_late``, ``test_lane_one_frame_early``
     - MISALIGNED codes and recovery
   * -
     - ``test_skew_8_and_9``
     - A lane 8 cycles late is used, 9 cycles late is LATE, and the same early (SKEWED)
   * -
     - ``test_lane_loss_and_return``
     - Time-out, hunting, rejoin, recovery within 4 frames
   * -
     - ``test_timeout_close_keeps_latency``
     - A clean frame after a time-out close leaves at L
   * -
     - ``test_early_lane``
     - One lane 9 to 31 cycles early is SKEWED and the other five are used, in both builds
   * -
     - ``test_hunting_lane_no_latency``
     - A hunting lane adds no latency
   * -
     - ``test_three_three_split``
     - A 3:3 frame-number split picks the expected number
   * -
     - ``test_cadence_violation``
     - Trailers 25 cycles apart are counted and used
   * -
     - ``test_four_lanes_lost``
     - Four lanes fail together, both following frames come out intact
   * -
     - ``test_all_lanes_crc``
     - A frame with six CRC errors gives a status record under the expected number
   * -
     - ``test_number_wrap``
     - Frames lost across the 32-bit wrap give a wrapping input-loss gap, not a restart
   * -
     - ``test_overrun``
     - A lane two frames ahead overruns on its next good header, the frame is dropped and counted, and an
       input-loss gap names it, in both builds
   * -
     - ``test_pending_code_outlives_close``
     - The OVERRUN code stays noted through a close at which the lane hands over a completion, the frame whose
       data the overrun lost reports it, and the next close shows ABSENT, in both builds
   * -
     - ``test_header_after_close_with_two_held``
     - A lane one frame ahead ends a frame 1 cycle before, in or 1 cycle after a close that takes its older
       completion, and sends its next good header 1 or 2 cycles after that trailer. The header is no overrun,
       and its frame is taken at a later close as SKEWED, in both builds
   * -
     - ``test_header_after_close_lane_alone``
     - The same with the other lanes silent for two frames, so the lane's two frames are OK. The first of them
       can have an anchor ahead of the previous frame's, and its packet must still follow that frame's, in
       both builds
   * -
     - ``test_early_jump``
     - A lane that jumps 9 to 23 cycles earlier in one step is SKEWED until it steps back, and the other lanes
       stay OK. The other lanes stretch their frame at the jump, so the lane's trailers stay 26 cycles apart,
       in both builds
   * -
     - ``test_early_jump_cadence_error``
     - On the small build, jumps of 9 to 18 cycles that bring two trailers 14 to 23 cycles apart are SKEWED the
       same way and counted as cadence errors
   * -
     - ``test_longest_legal_gaps``
     - Three lanes send gapped and ungapped frames in turn beside three ungapped lanes, with gaps of up to 31
       idle cycles at the default ``LANE_TIMEOUT`` and windows closing 26 cycles apart. No lane times out or is
       zero-filled, records and counters equal the model's, and every frame leaves L cycles after its last
       input beat, in both builds
   * - ``test_output``
     - ``test_backpressure_drops``
     - FIFO fills, frames drop whole, gap records, the first frame accepted afterwards
   * -
     - ``test_restart_while_dropping``
     - A numbering restart during drops gives exact gap records
   * -
     - ``test_hold_64_with_gaps``
     - 64 frames are held while every frame also brings an input-loss gap
   * -
     - ``test_drop_run_closed_without_input``
     - A drop run just before the input stops is reported once the FIFO drains
   * -
     - ``test_gap_places_full``
     - With all 128 gap places in use and no frame packet held, frames that continue an open drop run are
       dropped and join it, and the run's record goes out ahead of the next accepted frame
   * -
     - ``test_fifo_upsets``
     - A single-bit upset in a stored beat changes nothing, a double-bit upset sets the TUSER error bit
   * - ``test_regs``
     - ``test_reset_values``, ``test_error_responses``, ``test_w1c_and_irq``, ``test_counter_clear``
     - Register map, SLVERR cases, interrupt, counters
   * -
     - ``test_reset_mid_traffic``
     - Reset under traffic, no transfer in reset, an access in the first cycle after reset
   * -
     - ``test_cluster_lane_causes``
     - A cadence break and a sequence jump on the cluster lane alone, with clean hit lanes and the matching
       off, raise causes 9 and 10 and count on the cluster lane as the model does (mutation row M109)
   * - ``test_segments``
     - ``test_documents_pattern``
     - The reference documents' example gives one region segment
   * -
     - ``test_region_caps_full_rate``
     - 8 region segments kept per region on every frame, overflow flags and counts
   * -
     - ``test_efficiency``
     - 5,000 tracks per superlayer, 5% inefficiency, threshold 4, misses within the 99% interval around 11.15
   * -
     - ``test_dead_wires``
     - 10% of one superlayer dead and masked, segment efficiency within 1% of the clean run
   * -
     - ``test_steep_track_filter``, ``test_tied_patterns_pair``
     - Review findings R12 and R13
   * - ``test_pairing``
     - ``test_pairing_efficiency``
     - 1,200 tracks with stereo images skewed by 6 degrees, four per region and frame, 5% inefficiency and
       noise at occupancy 0.01, in both builds. At least 99% of the tracks with both superlayer segments
       found are kept by a region segment, fake region segments per frame are printed, and captures and
       records are bit-exact
   * - ``test_tracks``
     - ``test_tracks_bit_exact``
     - Tracks from the model's generated roads and coefficients
   * -
     - ``test_latency_caps``
     - Latency at one frame per 32 cycles with 8 segments per region and 16 tracks, printed
   * -
     - ``test_bank_swap_in_flight``
     - A table swap with a frame in flight
   * -
     - ``test_ecc_upsets``
     - Single-bit upsets in road and coefficient words change nothing, a double-bit upset flags exactly the
       frame that reads it, including the road entry being read
   * -
     - ``test_track_fields``, ``test_frames_26_apart``
     - Review findings R10 and R11
   * -
     - ``test_shared_class_offsets``
     - Two roads of one class give different codes for tracks eight wires apart
   * - ``test_spy``
     - ``test_spy_request``, ``test_spy_trigger``
     - Spy capture on request and on a selected error
   * -
     - ``test_spy_rearm_after_close``
     - ``CTRL.SPY_ARM`` answered 1 to 8 cycles after a close, while a lane error or a request has frozen an
       earlier frame or is about to freeze the frame that closed, which is not yet summarized. The frames
       closed before the re-arm keep the old arming and the re-arm arms the spy from the next frame on.
       STATUS, SPY_FRAME, IRQ_STATUS, ``irq_o`` and spy words read after those frames, and the whole capture
       of a later lane error, match the model, in both builds
   * -
     - ``test_spy_trigger_after_close``
     - SPY_TRIGGER set or cleared 1 to 130 cycles after the close of a frame with a lane error, before its
       summary. That frame keeps the old trigger, and the first frame whose close the write reaches by the
       rule for register writes takes the new one. SPY_FRAME, STATUS, IRQ_STATUS and the whole capture
       match the model, in both builds
   * -
     - ``test_spy_freeze_given_up_for_rearm``
     - With SPY_TRIGGER on the lane error bit, frame k has a lane error and SPY_ARM is answered 3 to 131
       cycles after its close, before its summary. Frame k freezes under the old arming, STATUS and SPY_FRAME
       show it until the first frame that the re-arm reaches is judged, that frame gives the capture up, and a
       later lane error freezes the buffer again, in both builds
   * -
     - ``test_spy_request_on_the_way``
     - The same with SPY_REQUEST, answered while the buffer is still armed. Frame k freezes by its lane error,
       and the first frame that the request reaches re-arms the buffer and freezes, so SPY_FRAME and the
       capture end on that frame, in both builds
   * -
     - ``test_spy_arm_shown_at_once``
     - SPY_ARM and SPY_REQUEST answered 1 to 20 cycles after a close, with the buffer idle or frozen, and with
       or without a lane error in the frame just closed. STATUS read before the next close shows SPY_ARMED
       set and SPY_FROZEN clear, spy words read before it read zero, and the frame just closed does not
       freeze, in both builds
   * - ``test_stress``
     - ``test_stress``, ``test_small_build_stress``
     - 480 random frames at one per 32 cycles, 70% of them busy enough that about two thirds of all frames
       fill a region list and one in six reaches 16 tracks. The run mixes lane skew within the window,
       random CRC errors, a lane one frame late, a lane lost and back, a lane drifting 24 cycles early, a lane
       two frames ahead whose third header overruns, a frame closed by time-outs 152 cycles after its anchor
       (late, as is the frame released after it), numbering jumps and a restart, random TREADY and a
       110-frame hold in which every frame skips a number, so that frames drop and gap records merge, a mask
       swap and two table swaps in traffic, and register reads of counters, interrupt causes and the log in
       traffic. DRIFT_CTRL.TIME_EN and REFINE_EN are set, and every whole lane frame that the faults leave
       alone carries 0 to 6 time beats with entries of its own hits, as many as fit before the lane's next
       header and within the window, so some tracks are refined. The scrubber runs at interval 2 and finds single-bit and double-bit upsets planted in bank 0
       of both table stores. Frames read single-bit and double-bit upsets in both table banks, every stored
       output FIFO beat carries a single-bit upset and three a double-bit one, and every spy row is upset,
       with one spy word read across a double-bit upset. Every record is checked bit-exact with the
       invariants and the latency, reads in traffic within 160 cycles of the model (the sent counters
       against the beats seen at the port), every counter and IRQ_STATUS at the end with FIFO_SEC and SPY_SEC
       in bounds, frame log entries in order and scrub, FIFO and spy log entries as a set, in both builds
   * -
     - ``test_spy_request_after_close``
     - A spy request answered 1 to 6 cycles after a frame's close freezes the next frame
   * -
     - ``test_early_drift_with_skew``
     - A lane that drifts up to 31 cycles early, while the other lanes are skewed by up to 6 cycles, is
       SKEWED
   * - ``test_scrub``
     - ``test_scrub_single_bit``
     - A single-bit upset in a road word and in a coefficient word, first in the inactive and then in the
       active bank, is written back corrected by the scrubber, counted in SCRUB_SEC, logged with its RAM
       index and row, and raises interrupt cause 4 and ``irq_o``, in both builds
   * -
     - ``test_scrub_double_bit``
     - A double-bit upset in a road entry and in a coefficient word is counted in SCRUB_DED, logged and left
       in place, and the frames that read it afterwards carry ``road_ded`` and ``coef_ded``, in both builds
   * -
     - ``test_scrub_bus_race``
     - Bus writes to an upset road word, writes to another word of its row and bus reads, started from 24
       cycles before to 3 cycles after the word's scrub, leave the bus data and the corrected word and
       return corrected data, in both builds
   * -
     - ``test_scrub_frame_race``
     - Frames whose road rows carry single-bit upsets in every entry are sent so that their row reads sweep
       across the scrub of those rows. Records stay bit-exact at the latency, every word is corrected and
       counted once, and ROAD_SEC shows reads on both sides of the write-backs, in both builds
   * -
     - ``test_scrub_coef_bus_race``
     - The same sweep on coefficient words of the shadow bank, counted in rows of 11 words, in both builds
   * -
     - ``test_scrub_coef_frame_race``
     - 36 frames, each with one track of its own class, whose 11 words all carry single-bit upsets, are sent
       so that their fits sweep across the scrub of those classes. Records stay bit-exact at the latency,
       every word is corrected and counted once, and COEF_SEC shows reads on both sides of the write-backs,
       in both builds
   * -
     - ``test_scrub_full_pass``
     - Single-bit upsets in every RAM of the first and last row of each bank of both stores, and of two
       random rows, are all corrected within the specification's full pass time at interval 1, the
       coefficient store's 22,528 words times 16 cycles
   * -
     - ``test_log_fifo_burst_with_room``, ``test_log_fifo_burst_full``
     - A burst of uncorrectable output FIFO beats adds one kind 3 entry per beat and loses none while the
       log has room, with a frame entry formed during the burst, and with three places left loses exactly
       the entries that do not fit

Drift-time refinement tests
---------------------------

Every module below runs on both builds, except ``test_drift_coverage`` on the large build only, and checks
records bit-exactly against the model through the scoreboard where it sends frames. Review findings D1 to D3 are named where a test covers them.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_drift``
     - ``test_drift_random``
     - Random frames with time beats, T from 0 to 6 mixed per lane, refinement and tracking on
   * -
     - ``test_drift_resolution``
     - At least 1,000 generated tracks with a time on every hit. The test prints the RMS error of the refined
       layer-0 estimate and of the cell position against the generator's true position and fails unless the
       refined RMS is at most half the unrefined
   * -
     - ``test_drift_off_gives_the_unrefined_fit``
     - Refinement off and time beats off each give the records of the unrefined fit, and refinement on
       changes them
   * -
     - ``test_old_format_flags``
     - A sender of the old format with flag bits 0x03 keeps working while TIME_EN is clear (D2)
   * -
     - ``test_drift_full_rate``
     - Six lanes of back-to-back frames with six time beats at one frame per 32 cycles, with 8 region
       segments per region and 16 tracks, at latency L on every frame
   * -
     - ``test_spy_entries``
     - The spy's entry window holds the captured frame's entry lists
   * - ``test_drift_codes``
     - ``test_drift_codes``
     - 1,002 generated tracks, one per frame with a time on every hit, sent with refinement off and then on.
       The test prints the RMS error of each received code against the generator's true code and fails
       unless refinement lowers it for all three codes
   * - ``test_drift_cases``
     - ``test_time_header_bit_error``
     - A single-bit error in T, in its complement, and T = 7 cost only that lane frame, and the lane's next
       frame is clean (D2)
   * -
     - ``test_short_frame_after_long``
     - A frame with T = 2, 1 or 0 after one with T = 6 in the same lane buffer uses no stale entry (D3)
   * -
     - ``test_first_track_last_segments``
     - Inner segment 0's road names middle and outer segment 7 with both caps reached, and track 0 carries its
       own frame's corrections over ten frames whose bins differ (D1)
   * -
     - ``test_entry_corners``
     - Entries that name no hit, duplicates, layers 6 and 7, wires past the edge and at the first and last
       wire, a CRC error in a time beat, and late and skewed lanes, whose entry lists are read from the spy
   * -
     - ``test_mask_swap_in_flight``
     - A mask swap with frames in flight, each frame refined with its own bank, and writes to the draining
       bank's nominal and distance windows refused until the refinement has left it
   * -
     - ``test_spy_entry_lists``
     - Entry lists of a frame frozen by request at full rate, read back while traffic continues
   * -
     - ``test_reset_with_time_beats``
     - A reset during time beats, then a register read and lane headers in the first cycle after it
   * - ``test_drift_coverage``
     - ``test_drift_tables_read_back``
     - The nominal crossings and distance table of both mask banks read back after reset and after a write
       to bank 1, with bank 0 left alone (large build)
   * -
     - ``test_spy_unused_blocks``
     - The spy window's unused blocks read zero with SLVERR and refuse writes (large build)
   * - ``test_drift_mutants``
     - ``test_shift_window_bounds``
     - The shift table store alone answers error just outside its window (mutation row M34)
   * - ``test_drift_mutants_lanes``
     - ``test_time_beats_from_completion``
     - The lane buffers alone take T only from a completion (mutation row M43)

Every code depends on the segment positions, so ``test_drift_codes`` holds all three to its rule. Each fit
offset carries the corrections of its segments, and the generator moves the segments with every track
parameter. The polar angle sets the axial positions (x0, and x2 and x4 through the spread between regions),
the curvature sets the bend between regions (x2 and x4), and the azimuth sets the stereo offsets (x1, x3 and
x5) through the 6 degree skew of the stereo wires. The true codes are the generator's, charge times momentum
in MeV and the two angles in 0.01 degree. The generated coefficient tables give the momentum in 2 MeV and the
azimuth in 0.02 degree, which a 16-bit coefficient reaches where a finer unit does not, and the test converts
the received codes to the generator's units before it compares them. The coefficient tables are fitted to 20,000 other tracks of
the generator, and each frame holds one track, so that no code is decided by a wrong stereo partner.

Segment-sharing tests
---------------------

Every module below runs on both builds except the ring, which runs three blocks of the small build. Each
checks every record bit-exactly against the model, and the send ports beat by beat (content and cycle)
against the model's packets, where it sends frames. Neighbour packets are the model's, computed from
neighbour frames of the same generated event. Review findings G1 to G4 are named where a test covers them.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_share``
     - ``test_share_crossing_tracks``
     - Random events with tracks across both edges, sharing on, off, and on for one edge, with roads in
       relative mode, and the share counters and error log at the end
   * -
     - ``test_share_latency_caps``
     - One frame per 32 cycles at both caps, packets exactly K = 12 cycles after the send cycle, latency L
       on every frame
   * -
     - ``test_share_frames_26_apart``
     - Bursts of frames 26 cycles apart, so that each frame's window tests keep its own halo while the next
       frame's packets and deadline come
   * -
     - ``test_share_reset_mid_traffic``
     - A reset with packets going out and coming in: send ports low in reset, no packet used after it, and a
       register read presented in the first cycle after it
   * - ``test_share_cases``
     - ``test_share_tolerance``
     - Packets at K (used), K + 1 and K + 3 (late), 20 cycles and a frame early (used)
   * -
     - ``test_share_late_frames``
     - Own packets from K + 1 to K + 8 (late), packets for the frame before the last deadline's (late), and
       packets for the frame two before a deadline in its cycle (late) and after it (good, freed unused)
   * -
     - ``test_share_sector_restart``
     - A restart from 1,000,000 to 0 with both neighbours early and a stale packet for a frame never
       released (G1)
   * -
     - ``test_share_cleared_relative_bank``
     - Sharing cleared on a relative-mode bank: no match outside the sector and no fake track (G2)
   * -
     - ``test_share_swap_window_mode``
     - Table swaps between an absolute and a relative bank with frames in flight (G2)
   * -
     - ``test_share_late_release_halo``
     - A late release after a time-out close with the neighbours 20 cycles early (G3)
   * -
     - ``test_share_degraded_neighbour``
     - Neighbour frames with a zero-filled middle or outer superlayer: halo used, not complete, cause
       degraded, log entry and interrupt cause 11 (G4)
   * -
     - ``test_share_bad_packets``
     - A CRC error in each beat, a wrong marker, a wrong edge and gaps between beats, with the cause bad
   * -
     - ``test_share_buffer_replacement``
     - Duplicate packets, a second copy with another band, both buffers full, and packets in a deadline's
       own cycle, one used at once and one that takes the buffer of the packet the deadline uses
   * -
     - ``test_share_next_packet_kept``
     - A frame's packet in its deadline's cycle, with the next frame's early packet and a stale one stored:
       used at once, nothing evicted, the next frame keeps its halo
   * -
     - ``test_share_full_before_first_deadline``
     - Both buffers full before the first deadline after reset, with a packet numbered 0 stored while the
       deadline strobe still shows the reset value 0
   * -
     - ``test_share_disabled_edge``
     - Packets at a disabled edge are counted and freed and never used
   * -
     - ``test_share_ctrl_in_flight``
     - SHARE_CTRL changed between closes of a steady stream, each frame with the value of its release
   * -
     - ``test_share_spy_halos``
     - The spy's halo rows of a degraded and of a missing halo
   * - ``test_share_latency``
     - ``test_share_latency_worst``
     - The tightest frames: released 40 and 38 cycles after their anchors, with an input-loss gap record, 16
       matches from the last two inner segments, caps reached and packets at K: none late, latency L
   * -
     - ``test_share_latency_resume_after_timeout``
     - The same with every lane resuming two cycles after the time-out close, so the next window opens with
       two lanes before the others lock
   * -
     - ``test_share_spy_halo_on_floor``
     - The spy's halo rows of frames released on the 24-cycle floor, whose halo arrives while the spy writes
       the next frame's rows (mutation row M57)
   * -
     - ``test_share_spy_request_after_queued_close``
     - The same run with a spy request answered 5 cycles after the close of a window that the aligner
       queued. The request freezes the frame after the queued one, whose halo rows and SPY_FRAME are
       checked, and the aligner's queued closes and hand-overs match the model (S12)
   * -
     - ``test_share_queued_window_crc``
     - A window queued behind a time-out close while every lane hunts, lanes 0 and 1 after a CRC error in
       that frame and lanes 2 to 5 after their time-out, checked against the model
   * - ``test_queued_window``
     - ``test_queued_after_timeout``
     - Both builds, LANE_TIMEOUT 40. Lanes 2 to 5 stall in one frame and time out while lanes 0 and 1 hold
       that frame and the next, so the next window closes one cycle after the time-out close and is queued.
       Lanes 0 and 1 send the frame after that as early as an overrun allows, and their trailer must come
       after the queued window is handed over (22 cycles after on the large build, 10 on the small build).
       The queue is read at the aligner's close and hand-over pulses and must equal the model's queued
       windows, close and hand-over, and records and counters match the model
   * -
     - ``test_queued_after_timeout_crc``
     - The same with LANE_TIMEOUT 16 and a CRC error on lane 1's early frame
   * -
     - ``test_queued_after_discard``
     - The same with LANE_TIMEOUT 16 as the first frames after reset, with CRC errors on lanes 0 and 1 in
       the time-out frame, so the time-out window is discarded and the next one closes one cycle later.
       The next window must be queued and handed over 5 cycles after the discarded window's hand-over, and
       released at that hand-over
   * -
     - ``test_queued_header_at_handover``
     - Both builds, LANE_TIMEOUT 24, the same time-outs with every lane's next header in the hand-over cycle.
       Lanes 0 and 1 count their queued completion there as one, so no lane overruns, and the queue, records
       and counters match the model
   * -
     - ``test_queued_header_at_queued_close``
     - Both builds, LANE_TIMEOUT 32, the same time-outs with the next header of lanes 0 and 1 in the cycle in
       which the queued window closes, the earliest that does not overrun. Lane 0 completes again 9 cycles
       after the hand-over on the small build and 21 on the large build
   * - ``test_queued_third_window``
     - ``test_queued_third_window``
     - Small build only, LANE_TIMEOUT 8, lanes 3 to 5 sending every frame 14 cycles behind lanes 0 to 2, which
       is outside the input contract. Each half of a frame makes a window of its own, so windows are queued
       on the 24-cycle floor, and a frame's first half waits through a hand-over and shares one window with
       its second half. The 15 queued windows' closes and hand-overs, the records and the counters match
       the model
   * - ``test_queued_lane_again``
     - ``test_queued_lane_completes_again``
     - Small build only, LANE_TIMEOUT 8, lane 2 sending every frame 14 cycles behind the other lanes, which is
       outside the input contract. Lane 2 completes three times one cycle before the hand-over of the queued
       window that holds its previous, skewed completion, and the queue, records and counters match the
       model. The large build cannot reach this case, because a lane frame of 26 beats cannot end before
       that hand-over
   * -
     - ``test_queued_header_at_handover_overrun``, ``test_queued_header_after_handover``
     - The same with lane 2's next header moved into that hand-over cycle, where it finds two completions and
       overruns, or one cycle later, where it finds one and starts a frame whose trailer counts a cadence
       error
   * - ``ring`` (unit folder ``dv/unit/ring``)
     - ``test_ring_crossing``
     - Three blocks of the small build in a ring with 2-cycle links, fed from one generated event stream of
       360 events with three crossing tracks each. Every record, send beat and share counter of every block
       matches the model. Of the tracks that cross an edge, whose three region segments are kept in their
       own sectors (or lie in the band facing the owner) and whose road windows reach at most 8 positions
       past the edge, the test prints the fraction reported by the block that owns the inner segment and
       fails below 99%. It fails if two blocks report tracks with the same middle and outer segments
   * - ``hit_window`` (unit)
     - ``test_frame_zero_after_reset``
     - A frame numbered 0 released in two-frame mode first after the power-up reset and after a later reset
       forms no union, on the hit window alone against a reference of the union rule (mutation row M69)
   * - ``linker`` (unit)
     - ``halo_absolute``, ``halo_relative``, ``window_mode_words``
     - Random halos of both edges in absolute and relative window mode against the model's linker, and the
       window mode words on the road target
   * - ``test_drift_refine_unit`` (toplevel ``fsy_drift_refine``)
     - ``test_corrections_at_done``
     - The refinement unit alone: every correction read from the cycle of its done, as the architecture
       guide allows, against the model, and the frame control of the compactor's done on ``ctl_o`` with
       two-frame fields and the union flag (mutation row M33)
   * - ``test_record_fmt_unit`` (toplevel ``fsy_record_fmt``)
     - ``test_halo_then_fit_next_cycle``, ``test_halo_sampled_at_strobe``, ``test_union_flag_in_status``
     - The record formatter alone with every halo state, a fitter done in the cycle after the halo strobe
       and random halo ports between strobes, every beat against the model's record encoders (mutation row
       M53). Status beat 1 bit 63 is set exactly for the frames whose suppressors' control carries the
       union flag, and each frame is run both with and without it

The ring's figure holds for events whose tracks lie at least 12 wires apart. Denser events lose tracks that
the model loses too: crossing tracks near an edge merge into one segment or take each other's road window,
since the lowest position in a window wins. With the generator's defaults of 8 tracks an event, 75% of them
crossing, the model reports about 73% of the crossing tracks.

Two-frame hit window tests
--------------------------

Every module below runs on both builds. The top-level modules set two-frame mode through WINDOW_CTRL and
check every record bit-exactly against the model, and ``test_window_cases`` and ``test_window_random`` also
check status beat 1 bit 63 of every frame against the union rule worked out from the frame numbers and the
mode alone, and the counters UNION_FRAMES, UNION_MISSES and REPEATS against the register model. The unit benches check their unit against
a reference of its own rule. Review findings H1 to H4 are named where a test covers them. The proof
``formal/hit_window`` of the hit window's union rule is described in the guide "Proofs and coverage".
``test_window_control`` times its bus accesses to the cycle, taking each address handshake at the rising edge
that samples it so that every access is made once, and checks WINDOW_CTRL writes answered from 12
cycles before to 12 after a close or between a queued window's close and its release, the mode on for single
frames across the number wrap, repeated numbers and a restart, reserved bits written as ones, reads and
clears of UNION_FRAMES, UNION_MISSES and REPEATS around each release, and resets at eight offsets around a
release with an access in the first cycle after each.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_window``
     - ``test_window_split_tracks``
     - 1,150 tracks with a time uniform within their frame and a drift time of one frame at half a cell on
       every hit, so most tracks leave part of their hits to the next frame, with time entries and
       refinement on. The events are sent with the mode on (D_pos 1, D_phi 2) and then off. With the mode on
       at least 99% of the split tracks that the tables can report must be reported and at most 1% twice,
       and every frame but the first must form a union. The figure with the mode off is printed
   * -
     - ``test_window_new_tracks``
     - Five new tracks a frame in every other slot of ten across the sector, with noise, so a union holds
       five old and five new region segments per region. With the mode on at least 99% of the tracks must
       be reported and at most 1% twice. Fake tracks per frame are printed for both passes (H2)
   * -
     - ``test_window_latency_caps``
     - One frame per 32 cycles with sharing on, frames alternating between two layouts of eight region
       segments per region, so every union holds sixteen per region and the compactor keeps the eight new
       ones. Every frame reports 16 tracks, both neighbours' packets arrive exactly K = 12 cycles after the
       send cycle, and every frame leaves at L (H2)
   * -
     - ``test_window_latency_worst``
     - The tightest frames of ``test_share_latency_worst`` with the mode on: every frame but those behind an
       input-loss gap forms a union, no frame is late, and every frame leaves at L
   * -
     - ``test_window_repeats_at_cap``
     - Rounds of an empty frame, three tracks, sixteen matches and one track sent three times. Repeats take
       no track place and set no overflow, so the frames report 0, 3, 16, 1, 0 and 0 tracks, REPEATS counts
       every repeat, and the track present in three frames running is reported in the first only
   * - ``test_window_cases``
     - ``test_window_pick_follows_inner``
     - A re-found track whose middle window also holds a new track's lower middle segment takes its own old
       segment and is a repeat, and in the mirror case the new track takes its own segments above the old
       track's. The frame after each pair reports neither (H1)
   * -
     - ``test_window_floor_last_inner``
     - A track re-found on the eighth inner segment in a frame released on the floor, 24 cycles after a
       frame closed on a time-out. The track is reported once, in the first frame (H3)
   * -
     - ``test_window_share_lane_ok``
     - With the mode on, lane 3 zero-filled in one frame clears that lane-OK bit in the next frame's
       packets on both send ports, and with the mode off it does not. A lower neighbour's packet with a
       lane-OK bit clear leaves that frame's lower halo not complete (H4)
   * -
     - ``test_window_new_track_suppressed``
     - A new track one position from each segment of a track reported in the frame before is reported with
       the mode off and is a repeat with the mode on
   * -
     - ``test_window_no_union``
     - Unions across the wrap of the frame number, and none at the first frame, after an input-loss gap,
       after a restart, for a frame number sent twice and with the mode off
   * -
     - ``test_window_ctrl_in_flight``
     - WINDOW_CTRL written between closes of a stream in which a track moves one position a frame, turning
       the mode off, to zero tolerances, to the widest tolerances and back. Each frame uses the value of its
       release
   * -
     - ``test_window_mask_swap``
     - A segment split over two frames is found on bank 0, and a mask swap between the two frames to a bank
       whose hot mask removes a hit of the first frame loses it
   * -
     - ``test_window_zero_filled_lanes``
     - A lane zero-filled in the first or the second frame of a pair adds nothing of that frame to the
       union, and the second frame keeps its own lane codes
   * -
     - ``test_window_refine_old_hits``
     - Refinement with the older frame's hits in a track's segments: a track with hits and time entries in
       both frames is refined and sets the refined bit, and one whose superlayer 5 lies wholly in the older
       frame clears it
   * -
     - ``test_window_spy_union``
     - The spy's raw hit rows of a frame with a union equal the OR of both frames' hit beats on every lane,
       and the captured status sets bit 63
   * -
     - ``test_window_reset_mid_traffic``
     - A reset in the middle of a frame with the mode on and a WINDOW_CTRL write presented across it, which
       is accepted in the first cycle after the reset. The first window after the reset is discarded with
       CRC errors on every lane, and the next frame forms no union
   * -
     - ``test_window_repeats_counter``
     - Events of three tracks a region sent in two or three consecutive frames, each track reported once.
       REPEATS, UNION_FRAMES and UNION_MISSES equal the model's
   * -
     - ``test_window_fifo_drop``
     - TREADY is held low until the output FIFO drops a frame F-1 that holds a track, so that one FIFO gap
       record names F-1 alone, F forms a union and reports only its new track, F+1 reports nothing, and
       REPEATS counts the track in F and both tracks in F+1
   * - ``test_window_random``
     - ``test_window_random_traffic``
     - 400 frames of random traffic drawn from the run's seed, with tracks sent again in up to four frames
       in place or moved by less or more than the tolerances, tracks split over two frames, bursts past the
       region cap beside repeats and 16 tracks, noise, WINDOW_CTRL and TRACK_EN written between frames at
       both ends of the register rule, trailers 26 to 38 cycles apart with lane skew, and sharing on for
       about half the seeds, every record and counter compared with the model
   * -
     - ``test_window_random_soak``
     - The same traffic over 1,200 frames, skipped in the regression and run only when you name it, for
       example ``make test TESTS=test_window_random::test_window_random_soak SEED=3``
   * -
     - ``test_completions_across_cycle_wrap``
     - Four frames with lane skew whose second frame completes in cycles 65,537 to 65,541 after reset, as
       in the soak run that found the aligner's assertion ``HeldIsRecent`` failing there, with every record
       compared with the model
   * - ``hit_window`` (unit)
     - ``test_union_sequence``
     - Unions across the number wrap, a lane not OK in the kept frame clearing its lane-OK bit, and no union
       after an input-loss gap, a discarded window or a reset, with every output checked in every cycle
       against the bench's reference (H4)
   * -
     - ``test_random_releases``
     - 500 random releases with random mode, frame numbers, lane codes, hits, discards and resets against
       the reference
   * - ``compactor`` (unit)
     - ``test_union_random``
     - 480 frames of random planes at the full frame rate, with and without a union and every pair of
       tolerances, against a reference of the kept-list rule. Old segments are kept, partly kept and dropped,
       new ones are dropped past the cap and overflows and saturated counts are reached (H2)
   * -
     - ``test_without_union``
     - Without a union the kept lists equal the release 1.2 model's, whatever the tolerances
   * -
     - ``test_union_spacing``
     - Frames at irregular spacing, and unions that repeat the previous frame's segments
   * -
     - ``test_reset_forgets_list``
     - After a reset the previous kept list is empty, so a union frame finds nothing old
   * -
     - ``test_boundaries``
     - Directed lists after a given kept list: exactly 8 new, 9 new, one old beside 7 and 8 new, every
       position occupied, a full old group below 7 and 8 new ones, old ones filling the room around new ones
       at group edges, segments at the first and last positions and phi offsets with the widest tolerances,
       no segments, and 14, 15 and 16 found
   * - ``test_drift_floor`` (top level)
     - ``test_drift_floor_two_frame``
     - Full region lists, T = 6 on every lane, refinement and two-frame mode on. A time-out close followed
       by a window one cycle later puts frames 1 to 4 (1 to 7 in the small build) on the 24-cycle floor, so
       each entry-list set is written again 48 cycles after its release. Every record is bit-exact with the
       model and leaves at L, and the refinement unit's ``SetOverwritten`` and ``ListOnSchedule``
       hold
   * - ``linker`` (unit)
     - ``union_pick_rule``
     - A re-found track takes its old middle segment and is a repeat beside a new track's lower segment in
       its window, a new track takes its new segment over an old one, and without a union the same frame
       reports both with the lowest picks (H1)
   * -
     - ``union_repeat_chain``
     - A track found in three frames running, its segments moved within tolerances of 1, is reported in the
       first only, and again once its inner segment moves by two positions
   * -
     - ``union_repeats_at_cap``
     - Repeats take no track place, and a match dropped by the cap marks nothing, so the next frame reports
       it
   * -
     - ``union_eighth_row``
     - Frames 24 cycles apart whose track is re-found on the eighth inner segment are repeats (H3)
   * -
     - ``union_tolerances``
     - Every position and phi tolerance with each segment moved by up to one past it. A match is a repeat
       exactly when every move lies within the tolerances
   * -
     - ``union_random``
     - 150 frames whose segments mostly come back moved, with halos, relative window mode and random
       window settings, against the model's linker
   * -
     - ``union_dense_at_floor``
     - 120 frames 24 cycles apart with full lists, dense halos and eight valid entries a row, so that most
       rows mix repeats with new matches and many frames pass the 16-track cap (H3)
   * -
     - ``union_marks_cleared_by_reset``
     - A reset between two frames clears the marks, so a frame with its union flag set after it reports the
       previous frame's track again

Polar-angle refinement tests
----------------------------

Every module below runs on both builds. The top-level modules set the refinement through ``POLAR_CTRL``, load
the refinement table and bin words over the bus unless a test leaves them unloaded on purpose, and check every
record, the trailer beat included, bit-exactly against the model. Only ``test_polar_resolution`` takes its
table from the model's generator, which fits ``V`` and ``S`` of each bin to 20,000 tracks of the projected
geometry on a seed of its own. The latency tests load random words in every bin with bins that cover every
code, the other tests random words in the bins that their tracks read and a few more, and
``test_polar_arithmetic_edges`` directed words. The unit bench ``polar_refine`` (``dv/unit/polar``) drives the
refinement unit and its store at their ports and checks them against a computation of the specification's
arithmetic written in the bench. Review findings P1 to P5 are named where a test covers them.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_polar``
     - ``test_polar_resolution``
     - 1,002 tracks of the projected geometry, polar 8 to 40 degrees and azimuth uniform within 20 degrees,
       with a drift time on every hit and drift refinement on, sent with ``POLAR_CTRL.EN`` clear, then set,
       then the same tracks at azimuth 0 with it clear. The polar code's RMS error against the truth with
       the refinement on must be at most half of the figure with it off and at most 1.5 times the figure at
       azimuth 0, and the momentum and azimuth codes must be the same on and off. The test prints the three
       figures. It is marked as an expected failure on the large build, whose ratio to the azimuth-0 figure
       is a listed known issue
   * -
     - ``test_polar_latency_all_modes``
     - Drift refinement with six time beats, sharing with packets at K = 12, two-frame mode and the
       refinement all on, caps reached, one frame per 32 cycles: every frame leaves at L
   * -
     - ``test_polar_latency_share_worst``, ``test_polar_latency_window_worst``
     - The tightest frames of ``test_share_latency_worst`` and ``test_window_latency_worst`` with the
       refinement on: no frame is late and every frame leaves at L
   * -
     - ``test_polar_latency_all_modes_worst``
     - The tightest frames of ``test_polar_latency_window_worst`` with drift refinement and time beats on
       as well, so that every mode is on: no frame is late and every frame leaves at L
   * -
     - ``test_polar_enable_in_flight``
     - ``POLAR_CTRL.EN`` toggled just after chosen closes: each trailer gives its frame's snapshot, and tracks
       are refined exactly when it is set
   * -
     - ``test_polar_reset_in_traffic``
     - A reset in traffic with the refinement on, with a ``POLAR_CTRL`` read presented in reset and accepted
       in the first cycle after it. The bin words and the table read zero after it, trailers carry ``EN``
       clear until it is set again, and with it set and no table words loaded every track keeps its fitted
       codes
   * - ``test_polar_cases``
     - ``test_polar_arithmetic_edges``
     - Three bank settings (shifts 6 and 5, 0, and 15) that reach codes below and above both bin ranges, the
       largest fraction, ``S`` at both extremes, saturation both ways, a coefficient error passing unrefined,
       a fit that saturates its momentum keeping its saturation bit, zero tracks, all-zero words and a frame
       with tracking off. The test asserts that each edge was reached
   * -
     - ``test_polar_p1_write_after_swap``
     - The last frame on the old bank carries 16 tracks, and a write to its last track's word is retried
       until the swap lets it through, in six rounds with the first retry 0 to 5 cycles after the pending bit
       clears. No track of that frame sees the new word (P1)
   * -
     - ``test_polar_p2_bins_swap``
     - Swaps between banks whose bin words differ with frames in flight, and a bin word written in two
       writes between closes (P2)
   * -
     - ``test_polar_p3_full_packets_and_gaps``
     - TREADY held low over 112 frames of 16 tracks with every other number missing, then released: 64
       packets of 20 beats are held and every frame and gap record follows the model (P3)
   * -
     - ``test_polar_p4_unloaded_table``
     - The scrubber on from reset at interval 1 for a full pass of the refinement store that software never
       loaded: no log entry and no interrupt (P4)
   * -
     - ``test_polar_p5_ded_last_track``
     - A double-bit error in the last track's word of an otherwise clean frame: the track, the trailer,
       ``coef_ded`` clear, ``POLAR_DED``, the log entry with summary bit 16 alone, the spy freeze on that
       frame and interrupt causes 5 and 7 (P5)
   * -
     - ``test_polar_single_bit``
     - Single-bit errors corrected in the records, counted in ``POLAR_SEC``, logged with summary bit 15 and
       raising cause 4, with bus reads returning corrected data
   * -
     - ``test_polar_bus_during_traffic``
     - Reads and writes of table and bin words during traffic, with refused writes to the active bank and
       while a swap is pending
   * -
     - ``test_polar_scrub_upsets``
     - One scrub pass at interval 1 with upsets at the ends of both banks and in random rows: single-bit
       words written back once, the double-bit word left in place, and kind-5 log entries as the model gives
   * -
     - ``test_polar_reads_per_track``
     - Upsets counted once for each track that reads the word (five tracks share one word), and not at all
       for a track with a coefficient error or a frame with ``EN`` clear. ``CTRL.COUNTER_CLEAR`` zeroes
       ``POLAR_SEC`` and ``POLAR_DED``
   * -
     - ``test_polar_backpressure_near_full``
     - Packets of 4 to 20 beats under random TREADY that keeps the output FIFO near full, with drops and
       ``EN`` changes: every packet ends with its trailer and every record follows the model
   * -
     - ``test_polar_swap_pending_at_reset``
     - A reset while a table swap is pending with frames on the old bank in flight: a ``STATUS`` read
       accepted in the first cycle after it shows no swap pending and bank 0 active, and both banks read
       zero after the initializer
   * -
     - ``test_polar_ded_in_dropped_frames``
     - Double-bit reads by frames that the full FIFO drops are counted, logged and freeze the spy buffer
   * -
     - ``test_polar_repeats_read_nothing``
     - Repeat matches of two-frame mode read no refinement word, so ``POLAR_SEC`` counts only reported
       tracks
   * -
     - ``test_polar_table_write_across_reset``
     - Refinement word and bin word writes presented from the release of ``rst_ni`` are answered after the
       initializer and keep their data, and a write to the active bank gets SLVERR
   * -
     - ``test_polar_random_banks``
     - Random bin words, full-range table words and track codes over four swaps, checked with the model and
       the specification's arithmetic
   * -
     - ``test_polar_scrub_bus_race``
     - The scrub race sweep of ``test_scrub_bus_race`` on the refinement store
   * -
     - ``test_polar_scrub_frame_race``
     - Frames whose refinement reads sweep across the scrub of their words: records stay bit-exact, every
       word is corrected once and ``POLAR_SEC`` counts some reads but not all
   * - ``polar_refine`` (unit)
     - five tests
     - Bus and bin-word window, random frames on random tables, the arithmetic edges, single- and double-bit
       upsets with the frame flags and counter pulses, and a scrub write-back against bus writes

The ring test (``make test TESTS=ring BUILD=small``) and the gate-level tests run with the refinement on,
and every frame packet must end with its trailer.

Cluster receiver unit bench
---------------------------

The unit bench ``calo_rx`` (``dv/unit/calo_rx``) drives the cluster receiver at its ports on both builds and
checks it against a reference written from the specification's cluster lane, buffer and cause rules, cycle by
cycle on the specification's own cycles. The bench strobes a deadline one cycle after its cycle and a release
8 cycles after its cycle, as the send unit and the aligner do. Every deadline copy is compared whole, in
order and within 8 cycles of its deadline, and the counter events by their totals. Before the first clock
edge after reset every test checks that the receiver shows no copy, no lock and no event. The checks of the
receiver's proof run bound into every test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_arrival_rules``
     - Every arrival rule, a late frame against each of the last two deadlines, freeing at the fourth
       deadline, and an early frame that arrives exactly on the deadline of the frame released three before it,
       with frame numbers that wrap through zero
   * - ``test_causes``
     - Bad frames decided in and one cycle after a release cycle, a time-out in RECEIVE whose last cycle is a
       release cycle, a time-out in IDLE that decides nothing, CRC, marker and lane-id faults, a header on
       another lane id in HUNT, cadence and sequence errors and the lock bit
   * - ``test_random_traffic``
     - 220 deadlines of random cluster frames, gaps, faults, early and late frames and snapshots

Cluster matching unit bench
---------------------------

The unit bench ``calo_match`` (``dv/unit/calo_match``) drives the matching unit at its ports on the large
build and checks it against a reference of the matching table written in the bench. It checks ``done_o``
and ``matched_o`` in every cycle, the whole of ``ctl_o`` and ``result_o`` at each done and every window
response, so a missing, extra or late event fails as well as a wrong value. Idle inputs carry random values.
A slot's copy comes 1 to 48 cycles before its frame's first track, and a window write never reaches a bank
that a frame in the unit reads, as the register block's bank rule promises.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_window_rule``
     - A cluster on each window edge and one past it on each side, offsets of -32768 and 32767 with
       windows of 65535 (predictions of -65536 and 65534, differences up to 98,303), an all-zero entry, and
       60 random frames with clusters at and next to the window edges
   * - ``test_nearest_and_ties``
     - Ties within a pair, across the tournament's halves and among three, a nearer upper index beating a
       lower one, all 16 clusters at one place, 16 tracks each matching another cluster and five tracks on
       one cluster
   * - ``test_entry_select``
     - Every ``MOM_SHIFT`` from 0 to 15 with momentum codes of 0, 1, -1, -32768, 32767 and both sides of
       each bin edge, in both banks, with each entry predicting its own place, so the matched index names
       the entry that was read
   * - ``test_frame_state``
     - Energies one below ``E_MIN`` and at it, an invalid cluster of full energy, ``E_MIN`` of 0 and
       65535, all 16 qualifying, none valid, a track with ``coef_error`` between two that match, zero
       tracks, absent clusters of either cause and ``EN`` clear with every cluster in the window
   * - ``test_back_to_back``
     - 40 frames of 16 tracks with no idle cycle and the done on the last track, some copied in the cycle
       before their first track, then 24 zero-track frames and 24 frames whose done comes after a gap
   * - ``test_table_window``
     - Both banks read zero after reset, every word written and read back, then 200 random writes and
       reads
   * - ``test_random_frames``
     - 24 phases of random frames that swap banks, sometimes in mid-phase, with writes to the idle bank and
       reads of both beside them
   * - ``test_reset_in_traffic``
     - A reset with frames and window writes in flight, a window read presented in the first cycle after it
       that reads zero, then frames on both banks

Calorimeter cluster matching tests
----------------------------------

The top-level modules below run on both builds. They load the prediction table over the bus, set the
matching through ``CALO_CTRL`` and drive cluster frames on ``calo_valid_i`` and ``calo_data_i`` with
``Bench.send_clusters``, placed against each hit frame's anchor, or raw beats with ``Bench.drive_calo``. The
model sees every driven cluster beat, and every record, the match beat and trailer included, the lane
counters of the cluster lane, the sector counters, ``IRQ_STATUS`` and the error log are checked against it.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_calo_basic``
     - ``test_calo_basic_matching``
     - Eight frames of generated tracks, sent with ``CALO_CTRL.EN`` set, then clear, then set again. Each
       cluster frame completes up to 5 cycles before its frame's anchor and holds a cluster in every
       track's window, a tie, and decoys below ``E_MIN``, invalid and one past a window edge. In the last
       round one frame has no cluster frame, one a CRC error within the input contract, which gives it
       cause bad, and the last a CRC error 30 cycles after its anchor, after its release, which leaves its
       own cause missing, so that both causes reach the summary, the log, cause 12 and ``CALO_ABSENT``.
       The prediction table reads back as written and every frame leaves at L = 157
   * -
     - ``test_calo_basic_reset_value``
     - With ``CALO_CTRL`` at its reset value, cluster frames leave every trailer and match beat zero above
       bit 1 while the lane still counts, and a frame sent after its deadline counts in ``CALO_LATE``.
       ``CALO_CTRL`` keeps only its defined bits
   * -
     - ``test_calo_basic_swap_at_matching_done``
     - ``TABLE_SWAP`` answered between the closes of two frames with the matching on, and a write to the
       old bank's prediction entry of the last old frame's first track retried until it is taken. It must
       be taken after that frame's cluster deadline and no more than 12 cycles after its trailer enters
       the output FIFO, and the frame must still match with the old entry
   * -
     - ``test_calo_basic_spy``
     - A spy request ahead of four frames freezes the first, whose cluster rows match the model with bits
       62:48 of every cluster dropped and the present word set. STATUS bit 14 reads set between cluster
       frames and clear after the lane has timed out
   * - ``test_calo``
     - ``test_calo_matching``
     - 700 frames of two generated tracks of the projected geometry, each with its own cluster at the
       calorimeter face among noise clusters and invalid beats (see Generated clusters below), with drift
       refinement, the polar-angle refinement and the matching on and every cluster frame within the input
       contract. Of the reported tracks whose own cluster qualifies, at least 99% must match it and at most
       1% another cluster. The rate at which tracks whose own cluster was dropped match a noise cluster is
       printed beside the rate that the density of qualifying clusters gives
   * -
     - ``test_calo_latency_all_modes``
     - The run of ``test_polar_latency_all_modes`` with the matching on, open windows in every entry and a
       cluster frame of 16 qualifying clusters for every frame, completing at a random point from 32 cycles
       before the anchor to the anchor. Every frame has 16 tracks, every track matches and every frame
       leaves at L = 157
   * -
     - ``test_calo_latency_cluster_timing``
     - The same run with the cluster frames stepping from 32 cycles before the anchor to the anchor, on past
       it to the cluster deadline (53 cycles after the anchor in the large build, 45 in the small), twice at
       the deadline, once a cycle after it and back down. Clusters up to the deadline are used, the late
       frame's are absent with cause missing and counted in ``CALO_LATE``, and every frame leaves at L
   * -
     - ``test_calo_latency_share_worst``, ``test_calo_latency_window_worst``
     - The tightest frames of ``test_polar_latency_share_worst`` and ``test_polar_latency_window_worst``
       (released 40 and 38 cycles after their anchors behind an input-loss gap, 16 matches from the last two
       inner segments, caps reached, packets at K) with the matching on and 16 qualifying clusters a frame,
       the cluster frames completing 32 cycles before the anchor with two-frame mode off and at the anchor
       with it on. Every track matches, no frame is late and every frame leaves at L
   * -
     - ``test_calo_latency_all_modes_worst``
     - The tightest frames of ``test_polar_latency_all_modes_worst``, with drift refinement and time beats,
       sharing, two-frame mode, the polar-angle refinement and the matching all on, and the cluster frames 32
       cycles before the anchor: no frame is late and every frame leaves at L

``test_calo_cases`` and ``test_calo_traffic`` give each frame 16 tracks of chosen codes (each track's class
base gives its three codes) or generated ones, and place every cluster frame against the model's anchor and
cluster deadline of its frame. Beside the model, ``dv/tests/calo_spec.py`` holds the buffer rules 1 to 5,
the freeing at the fourth deadline, the causes and the matching rule as the specification states them, and
each test also checks the model's clusters, causes, match beats and trailers against it, so that a
disagreement between the model and the specification shows as its own message. Review findings C1 to C5 are
named where a test covers them.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - ``test_calo_cases``
     - ``test_calo_arithmetic_edges``
     - Three bank phases. The first (``MOM_SHIFT`` 0) has both charges, bins 0 and 15 and ``|m|`` = 32,768,
       a cluster on each window edge and one past it, ties, a nearer cluster at a higher index, energies at
       ``E_MIN`` and one below, and invalid clusters at the prediction. The second (``MOM_SHIFT`` 15) has
       offsets of -32,768 and 32,767, half-windows of 0, 32,767 and 0xFFFF, predictions beyond 16 bits,
       differences beyond 17 bits and distances across 65,536. The third (``E_MIN`` 0xFFFF) has all 16
       clusters qualifying, none valid, several tracks on one cluster, a coefficient double-bit error, no
       cluster frame, no tracks and tracking off. The test asserts that each edge was reached
   * -
     - ``test_calo_c1_restart_and_repeat``
     - Frames 1,003 to 1,008, then 0 to 3, 3 again and 4 to 17, with every cluster frame after the deadline
       four frames before its own so that all four buffers are in use, a frame for 1,009 that is never
       released, a held number replaced, the earliest arrival replaced and a buffer taken from a deadline
       (C1)
   * -
     - ``test_calo_c2_causes``
     - A cluster frame one cycle after its deadline (missing), an early one with a CRC error while the frame
       of that release window has clusters (its own frame missing), one with a CRC error within the contract
       (bad) and one decided exactly in the release cycle of a frame without clusters (that frame bad, its
       own missing), each cause on its own frame only, in the trailer, summary, log, cause 12 and
       ``CALO_ABSENT`` (C2)
   * -
     - ``test_calo_c3_emin_snapshot``
     - ``E_MIN`` written after each cluster frame's arrival and before its frame's close, and again after
       the close but before the deadline: every frame qualifies by its own snapshot (C3)
   * -
     - ``test_calo_c4_contract_ends``
     - Cluster frames 32 cycles before the anchor, at it, 1, 20 and 40 cycles after it, one cycle before
       the deadline, at it and one cycle after it (late), with every frame leaving at L (C4)
   * -
     - ``test_calo_c5_matching_off``
     - ``EN`` clear with ``E_MIN`` and ``MOM_SHIFT`` set and the polar refinement on, with clusters on time,
       late, replaced and with a CRC error: trailers of 1, zero match beats, nothing logged, cause 12
       clear, ``CALO_ABSENT`` and ``TRACKS_MATCHED`` zero while ``CALO_LATE``, ``CALO_REPLACED`` and the
       lane counters count (C5)
   * -
     - ``test_calo_lane_errors``
     - A wrong CRC, a wrong trailer marker, a time-out in RECEIVE followed by a header in the next cycle,
       framing errors in IDLE (a stray beat, a wrong lane id, a wrong header marker), a cadence error, a
       stray beat in HUNT and a time-out in IDLE, with ``STATUS`` bit 14 read unlocked and locked
   * -
     - ``test_calo_lane_late_early_loss``
     - The cluster lane one frame late, lost for five frames, then one frame early: clusters present from
       the lane's first good frame after the loss, and one sequence error
   * -
     - ``test_calo_gaps_timeout_8``, ``test_calo_gaps_timeout_40``
     - Idle cycles inside cluster frames with ``LANE_TIMEOUT`` 8 and 40: gaps of the time-out less one
       keep the frame, a gap of the time-out ends it
   * -
     - ``test_calo_late_window``
     - Cluster frames for frames whose deadlines passed one, two and three deadlines before (late, late,
       stored), one in the cycle of a later deadline and one in the cycle of its own deadline
   * -
     - ``test_calo_waited_releases``
     - Frames released 40 cycles after their anchors by a time-out close and held by the 24-cycle floor,
       with cluster frames one cycle before, at and one cycle after the moved deadline, and a CRC error
       decided after a held frame's anchor but before its release, which makes that frame bad
   * -
     - ``test_calo_refined_tracks``
     - Clusters at the predictions of the refined polar codes, a single-bit error in a word read by a
       matched track and a double-bit error that leaves a track unmatched
   * -
     - ``test_calo_lookalike_beats``
     - Cluster beats whose top bits read as the cluster lane's header or trailer, and headers with flag
       bits set: every cluster is taken by its place in the frame
   * - ``test_calo_traffic``
     - ``test_calo_swap_write_after``
     - The last frame on the old bank carries 16 tracks, and a write to its last track's entry is retried
       until the swap completes, in four rounds with the first try 0 to 3 cycles after the pending bit
       clears: no track of that frame sees the new entries, writes are refused while the swap is pending and
       to the active bank, and both banks read back as the model holds them. In a fifth round that frame has
       no tracks and the swap still completes
   * -
     - ``test_calo_ctrl_in_flight``
     - ``EN``, ``MOM_SHIFT`` and ``E_MIN`` changed just after chosen closes: each frame follows its own
       snapshot
   * -
     - ``test_calo_reset_in_traffic``
     - A 30-cycle reset in traffic with early cluster frames waiting and a whole cluster frame inside the
       reset, a ``STATUS`` read and a ``CALO_CTRL`` write accepted in the first cycle after it, a cluster
       header sampled in that cycle and used, and no cluster frame from before or in the reset used after it
   * -
     - ``test_calo_spy_clusters``
     - Freezes by summary bit 17 (missing), bit 18 (bad) and by request with matching on and off, the
       requested frame's cluster frame arriving in the cycle of its deadline, the other cluster frames moved
       away from it to keep the cadence: the spy's cluster rows (bits 62:48 read as zero) and present word,
       ``SPY_FRAME`` and cause 7
   * -
     - ``test_calo_spy_late_release``
     - A request on a frame released 40 cycles after its anchor, whose cluster frame arrives at its moved
       deadline, the other cluster frames moved earlier to keep the cadence: the capture holds its cluster
       rows
   * -
     - ``test_calo_frames_26_apart``
     - Frames of 16 tracks at the shortest cadence with every frame's clusters its own, on time and then
       at each deadline, so that each copy lands while earlier frames are still in the matching
   * -
     - ``test_calo_full_fifo``
     - TREADY held low over 112 frames of 16 tracks with every other number missing: 64 packets of 20
       beats kept in the 1,408-beat store, then every frame and gap record as the model gives
   * -
     - ``test_calo_random``
     - 300 frames over five banks of random codes and tables, half with the polar refinement on, random
       ``CALO_CTRL`` between closes, cluster frames inside, before and after the contract, CRC errors, frames
       cut short, duplicates and frames never released, with TREADY low a fifth of the time and
       ``CTRL.COUNTER_CLEAR`` after two rounds
   * -
     - ``test_calo_registers``
     - ``CALO_CTRL`` fields and reserved bits, partial strobes, every prediction entry written and read in
       both banks, the window's unused addresses, ``SPY_TRIGGER`` bits 18:0, the new counters and ``STATUS``
       bit 14 through a cluster frame and its time-out
   * -
     - ``test_calo_latency_all_modes_worst``
     - The tightest frames of ``test_polar_latency_all_modes_worst`` with matching on and every cluster frame
       at its deadline: every frame leaves at L
   * -
     - ``test_calo_table_write_across_reset``
     - Prediction table writes presented from the release of ``rst_ni`` to the shadow and the active bank
       are answered only after the initializer, with OKAY and SLVERR, and read back as written and as zero

The model's own tests (``make test-model``, ``dv/model/test_model_calo.py``) hold the rules that the
top-level tests reach only in part: the five buffer rules and the late check against the last two deadlines,
freeing at the fourth deadline after an arrival, causes judged on the right frame (bad from the previous
deadline up to and with this one, and since reset), the frame's own ``E_MIN`` snapshot, ``MOM_SHIFT`` 0 and 15,
both charges, bins 0 and 15 with ``|-32768|``, ties, the window edge and one past it, predictions beyond 16
bits, all 16 clusters qualifying, none valid, ``coef_error``, the enable clear (C5), tracking off, the
packet of 4 + n beats, the receiver's states and counters, and the spy's cluster rows.

Generated clusters
~~~~~~~~~~~~~~~~~~

``test_calo_matching`` takes its clusters from the model's cluster generator (``fsymodel.calo_tracks``,
described in the model guide). A track meets the calorimeter face bent by charge over momentum, 5 degrees
in azimuth and 0.4 degree in polar at 1 GeV, with a Gaussian spread of 0.15 degree in polar and 0.30 degree
in azimuth, and its cluster's energy is drawn around the energy of a pion of its momentum. Each frame
drops one own cluster in ten and adds 4 to 10 noise clusters of exponential energy (mean 300 MeV) and up
to 3 invalid beats with random contents, in shuffled places. Any two valid clusters of a frame lie at least
200 codes apart in polar or 300 codes in azimuth, and the test fails if a fitted half-window reaches half
of that, so no window can hold two clusters. ``E_MIN`` is 400 MeV (200 energy codes of 2 MeV).

The roads, coefficients and refinement table are fitted as in ``test_polar_resolution``, to 20,000 tracks
each on seeds of their own. The prediction table is fitted (``fsymodel.calo_table``) to 10,000 further
tracks run through the model with both refinements on. ``MOM_SHIFT`` is the smallest shift whose 16 bins
reach the fitted momentum codes, 7 in both builds. For each entry ``Op`` and ``Oa`` are the medians of the
cluster's codes minus the refined track codes, and ``Hp`` and ``Ha`` are the 99.5% quantile of the distance
from them, times 1.25, plus 2 codes. Entries with fewer than 100 samples copy the nearest filled entry of
their charge. The fitted half-windows are 49 to 69 codes in polar and 67 to 113 codes in azimuth.

The figures below come from ``make test TESTS=test_calo``, which runs the module on both builds
(``BUILD=small`` runs the small build alone), with seed 1. The tracks left unmatched had their own cluster
outside the window.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Target
     - Large
     - Small
   * - Reported tracks whose own cluster qualifies that match it
     - at least 99%
     - 99.76% (1,226 of 1,229)
     - 99.68% (1,262 of 1,266)
   * - The same tracks matched to another cluster
     - at most 1%
     - none
     - none
   * - Reported tracks whose own cluster was dropped that match a noise cluster
     - printed
     - none of 126, where the density of qualifying clusters gives 0.81
     - none of 127, where the density of qualifying clusters gives 0.54
   * - Latency with every mode on, 16 qualifying clusters and 16 matched tracks a frame, 40 frames
     - one value, at most 160 cycles
     - 157 cycles on every frame
     - 157 cycles on every frame
   * - Latency with cluster frames from 32 cycles before the anchor to the deadline and one cycle past it,
       36 frames
     - one value, at most 160 cycles
     - 157 cycles on every frame
     - 157 cycles on every frame
   * - Latency of the tightest frames with the matching on, two-frame mode off and on, and with every mode
       on
     - one value, at most 160 cycles, no frame late
     - 157 cycles, no frame late
     - 157 cycles, no frame late

Netlist checks
--------------

The synthesized and routed netlists are checked against the RTL by equivalence and by one gate-level test.
``make equiv-units`` synthesizes every unit of a build on its own, proves each unit's netlist equal to its RTL
and proves the top against its units as black boxes. A whole build is too large for one proof. ``make pnr``
proves every routed unit of the small build the same way.

``make gatelevel`` runs ``dv/tests/test_gatelevel.py`` on the small build's synthesized netlist with the
platform's cell models and the project's RAM models, from an unknown start, since the gate-level run has no
random initial state. It runs outside CI, because the netlist simulates at about two cycles a second.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_reset_from_unknown``
     - Every control output (TVALID, TLAST, TUSER, the AXI-Lite valids and readys, ``irq_o``) is known in every
       cycle after reset has been released, with every register and RAM word starting from X
   * - ``test_tracks_gate_level``
     - Four frames of two generated tracks each, then a pair of frames in two-frame mode that form unions,
       after loading the rows that they read and a random refinement word in every bin that their tracks read,
       with the refinement on. Every record is bit-exact with the model at the latency, every frame packet ends
       with its trailer, and the refinement changes some polar code

Cover points
------------

The top-level tests sample the cover points below with cocotb-coverage, and each test prints the bins it
reached at its end. Frame bins are sampled from the model's frames once the records have been checked
against them, and counter bins from the counters read at the end of a run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Sampled by
   * - ``top.lane.code``
     - Each of the eight lane codes
     - Every checked frame
   * - ``top.window.close``
     - All lanes arrived, closed at the bound, released after a floor wait
     - Every checked frame
   * - ``top.record.kind``, ``top.record.merged``, ``top.record.ecc_error``, ``top.fifo.drop``
     - Each record kind, a merged gap record, a beat with ``ecc_error``, a FIFO-overflow gap
     - Every received packet
   * - ``top.frame.track_count``, ``top.frame.region_overflow``
     - Track counts 0 and 16 and track overflow, region overflow in each region
     - Every checked frame
   * - ``top.frame.restart``, ``top.frame.late``, ``top.frame.lane_seq``
     - A restart, a late frame, a ``lane_seq`` bit
     - Every checked frame
   * - ``top.ecc.store``
     - Single and double errors of the road store, the coefficient store, the output FIFO, the spy buffer
       and the scrubber (ten bins)
     - Road and coefficient errors read by checked frames, the FIFO upset tests of ``test_output``, and the
       ECC counters read at the end of ``test_scrub`` and ``test_stress``
   * - ``top.irq.cause``
     - Each interrupt cause
     - IRQ_STATUS read at the end of a run
   * - ``top.stress.upset``, ``top.stress.caps``, ``top.stress.fault``
     - Single-bit errors counted in each store, a full region list, 16 tracks, a full FIFO, an overrun, a
       late frame, a merged gap record and a release after a floor wait
     - ``test_stress``

Line and branch coverage
------------------------

``make coverage`` runs a selection of module runs under Verilator with line coverage and reports the lines and
branch arms of ``rtl/`` against a target of 90% each. The guide "Proofs and coverage" describes how the points
are counted and excluded. The selection holds ``test_regs``, ``test_spy``, ``test_lanes``,
``test_drift_cases``, ``test_drift_coverage``, ``test_drift_mutants``, ``test_drift_mutants_lanes``,
``test_share_cases``, ``test_share_latency``, ``test_calo_basic`` and the finder, FIFO, compactor, hit window,
polar-angle refinement, cluster receiver and cluster matching benches on the large build, and the linker bench
and ``test_scrub`` on the small build. It was chosen from one run of every module on both builds under
Verilator, as the cheapest set that reaches every point those runs reach together, save the three points that
``doc/known_issues.rst`` lists. For that choice, ``test_drift``, ``test_drift_cases`` and ``test_stress`` were
run on a copy of the RTL whose refinement range check was written as two comparisons, because the committed
check stops them under Verilator. The two sharing modules were added later for the share units and the
aligner's queued window, and the compactor bench for its old segments, without choosing the selection again.

For two-frame mode the selection was run together with ``test_window``, ``test_window_cases`` and the hit
window bench on both builds, and the compactor bench on the small build. The selection alone already reaches
every line of the compactor and every line of the linker and ``fsy_link_marks.sv`` that any of these runs
reaches. It misses one line and three branch arms of ``fsy_hit_window.sv``, where a discarded window drops
the kept frame. The hit window bench reaches them for 11 CPU seconds with its Verilator model, and its own
model adds 31 branch arms of that file, all reached. ``test_window_cases`` reaches the same four points for
79 CPU seconds, and ``test_window`` (289 CPU seconds) reaches nothing more. The hit window bench therefore
joined the selection on the large build, and the two top-level modules did not.

For the cluster matching the selection was run with the cluster receiver and matching benches on the tree
that first held all of the cluster units. The two benches reach every line and branch arm of
``fsy_calo_rx.sv``, ``fsy_calo_match.sv`` and ``fsy_predict_table.sv`` except the default arm of the
receiver's state case, which is excluded because its three named states are the only values that the state
register is given. Of the points that the cluster matching added to the other units, the run missed 14 lines
and two branch arms of ``fsy_regs.sv`` and one branch arm of ``fsy_spy.sv``: the read and write arms of
``CALO_CTRL``, the decode of the prediction table window, the forwarding of its requests and responses, the
words 4 to 7 of the cluster lane's counter block, which read zero, and the spy's decode of the present word
0x86080. ``test_regs`` now reaches all of them, because it checks the reset value and reserved bits of
``CALO_CTRL``, both banks of the prediction table after reset, its bank rule, the cluster lane's counters
after reset and the spy's cluster words against the specification. In the same run ``test_drift_coverage``
failed, under Verilator and on the simulator alike. It probed the end of the halo block at 0x85020 + 0xFFC,
which is the spy cluster word 0x8601C, and it now probes the last word of each unused block within its own
4 KiB block, so its run again reaches the default arm of the register block's spy decode.

``test_calo_basic`` reaches no point beyond the rest of the selection, but it is the only run of the
selection that sends cluster frames to the block. Every other run leaves the cluster lane idle with
``CALO_CTRL`` at zero, and line and branch points cannot tell idle values from real ones in the straight-line
code of the cluster path: the aligner's ``CALO_CTRL`` snapshot, the match beat and trailer fields of the
formatter, the cluster counters, interrupt cause 12 and the spy's cluster rows. ``test_calo_basic`` was
therefore added on the large build, where it takes about 60 CPU seconds, so that cluster frames, matches and
absent causes pass through that code while it is measured.

The figures below come from one run of ``make coverage`` on the RTL of the cluster matching with the spy's
cluster row checks, on the 8-core development machine with other runs beside it. The module runs and Verilator
builds took 1,013 CPU seconds on the large build and 308 on the small build, and every module of the selection
passed under Verilator. The lines missed are the noise filter line of the widest bleed and the CRC line that
the known issues list, the relative-mode return of the linker's window start, and two returns of the candidate
position function in ``fsy_link_marks.sv`` (the lower halo band and the kept segments). The last three are
reached but not counted. They are the only ``if`` arms in ``rtl/`` that hold just a ``return``, and Verilator
counted no hit on any of them, while in the data of the first coverage run each function's block count
exceeded the count of the arm's ``else`` by the calls that took the arm (5.9 and 13.1 million calls in the
linker bench for the two returns of ``fsy_link_marks.sv``, and 0.4 million for the linker's). The four branch
arms missed in ``fsy_link_marks.sv`` are those two arms in the bench's model and in the top's. The other
branch arms missed are the arms of those lines in the CRC unit and the linker, the saturation of a counter and
of the error log's lost entries, and the scrubber's row wrap that the known issues list. The default arm of
the aligner's window case, whose one-bit state takes only its two named values, and the fitter's row bias
function, which builds a constant at elaboration, are excluded.

.. list-table::
   :header-rows: 1

   * - Points in ``rtl/``
     - Covered
     - Total
     - Coverage
     - Measured by
   * - Lines
     - 4,604
     - 4,609
     - 99.9%
     - ``make coverage``
   * - Branch arms
     - 3,463
     - 3,474
     - 99.7%
     - ``make coverage``

The units of two-frame mode are covered as follows in the same run.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branch arms
   * - ``fsy_hit_window.sv``
     - 54 of 54 (100%)
     - 67 of 67 (100%)
   * - ``fsy_compactor.sv``
     - 164 of 164 (100%)
     - 195 of 195 (100%)
   * - ``fsy_link_marks.sv``
     - 59 of 61 (96.7%)
     - 67 of 71 (94.4%)
   * - ``fsy_road_linker.sv``
     - 323 of 324 (99.7%)
     - 359 of 361 (99.4%)

The units of the cluster matching, and the units that it changed, are covered as follows in the same run.
The receiver's excluded default arm is one line and one branch arm.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branch arms
   * - ``fsy_calo_rx.sv``
     - 229 of 229 (100%)
     - 269 of 269 (100%)
   * - ``fsy_calo_match.sv``
     - 188 of 188 (100%)
     - 221 of 221 (100%)
   * - ``fsy_predict_table.sv``
     - 34 of 34 (100%)
     - 40 of 40 (100%)
   * - ``fsy_aligner.sv``
     - 209 of 209 (100%)
     - 85 of 85 (100%)
   * - ``fsy_record_fmt.sv``
     - 165 of 165 (100%)
     - 73 of 73 (100%)
   * - ``fsy_regs.sv``
     - 430 of 430 (100%)
     - 79 of 79 (100%)
   * - ``fsy_counters.sv``
     - 69 of 69 (100%)
     - 10 of 11 (90.9%)
   * - ``fsy_spy.sv``
     - 392 of 392 (100%)
     - 120 of 120 (100%)
   * - ``fsy_top.sv``
     - 89 of 89 (100%)
     - 21 of 21 (100%)
