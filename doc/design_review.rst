Design review
=============

The architecture was reviewed twice by reviewers who had only the requirements and the plan. Rows R1 to R13
and S1 to S6 are the failing cases they showed, each with the fix now in the design and the test that covers
it. Rows from S7 on are failing cases that the model and the top-level tests found later in changes to the
architecture, and they were not reviewed in the same way. Tests are named as ``module::test`` under
``dv/tests``. Whether each test passes today is recorded in the known issues list.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - One lane silent for frame N closes its window by time-out. Frame N+1 arrives clean 32 cycles later but
       a 26-cycle release floor delays it by 2 cycles.
     - High
     - Release floor of 24 cycles. Output is timed from the frame's anchor, with a reserve for release waits.
     - ``test_lanes::test_timeout_close_keeps_latency``
   * - R2
     - A lane 9 to 31 cycles early opens the window alone and the other five lanes are zero-filled on every
       frame.
     - High
     - The window is referenced to the completion that reaches half the locked lanes. Lanes more than 8 cycles
       earlier are SKEWED.
     - ``test_lanes::test_early_lane``
   * - R3
     - A hunting lane makes every window wait its full 8 cycles.
     - High
     - Only lanes locked at the opening are waited for.
     - ``test_lanes::test_hunting_lane_no_latency``
   * - R4
     - A 3:3 frame-number split with ties to the lowest lane picks the wrong number and flags good lanes.
     - Medium
     - Ties go to the expected number, then to the lowest lane.
     - ``test_lanes::test_three_three_split``
   * - R5
     - A numbering restart while a drop run is open extends the run over about four billion frames.
     - Medium
     - A drop run covers consecutive numbers only. Closed runs wait in a gap queue, and a full queue merges
       into its newest record, marked merged.
     - ``test_output::test_restart_while_dropping``
   * - R6
     - With an input-loss gap before every frame, gap packets fill the FIFO at 32 frames.
     - Medium
     - The FIFO counts frame packets only. Gap records have 128 places of their own.
     - ``test_output::test_hold_64_with_gaps``
   * - R7
     - An upset in an unprotected FIFO beat changes a frame number at the output.
     - High
     - Every macro-mapped RAM carries SECDED. A double-bit beat is sent with the TUSER error bit.
     - ``test_output::test_fifo_upsets``
   * - R8
     - In the small build, frames sent with and without gaps make windows 14 cycles apart and a legal gap hits
       a 16-cycle time-out.
     - High
     - Trailers on one lane at least 26 cycles apart in both builds, violations counted. Time-out 32 cycles.
     - ``test_lanes::test_cadence_violation``, ``test_lanes::test_longest_legal_gaps``
   * - R9
     - An armed spy writes 30 rows per frame into one single-port RAM and falls behind.
     - Medium
     - Hits and segments go to separate RAMs. Hits are copied from the raw frame register.
     - ``test_spy::test_spy_request``
   * - R10
     - The track beat needs 66 bits.
     - Medium
     - 13-bit road address without the bank bit, one saturation bit, 63 bits.
     - ``test_tracks::test_track_fields``
   * - R11
     - Frames 26 cycles apart let the next frame's compactor overwrite lists that the fitter still reads.
     - High
     - Each match carries its offsets, class and road address.
     - ``test_tracks::test_frames_26_apart``
   * - R12
     - A steep track with two missing layers loses a hit to the noise filter at bleed width 1.
     - Medium
     - Bleed width programmable 1 to 3, default 2. Targets measured at the defaults.
     - ``test_segments::test_steep_track_filter``
   * - R13
     - Tied patterns pick slopes that differ by more than the tolerance, so a real pair is lost.
     - Medium
     - Each cell keeps the lowest and highest slope reaching its best count and pairs on the widened ranges.
     - ``test_segments::test_tied_patterns_pair``
   * - S1
     - Roads sharing a coefficient class measured offsets from their own windows, so tracks eight wires apart
       got identical codes.
     - High
     - Offsets are measured from references common to all roads, as 9-bit signed values.
     - ``test_tracks::test_shared_class_offsets``
   * - S2
     - In the small build an idle lane is not locked, so one early lane closes the window alone.
     - High
     - A lane stays locked from its first good header until it times out or hunts, also between frames.
     - ``test_lanes::test_early_lane`` (small build)
   * - S3
     - Four lanes lost together delay the window past a 6-cycle reserve and two packets collide.
     - High
     - Skew is measured between real completions, output is anchored to the last accepted completion with a
       40-cycle reserve, and a frame that still misses its time leaves in order and is counted late.
     - ``test_lanes::test_four_lanes_lost``
   * - S4
     - Frames dropped just before the input stops are never reported.
     - High
     - A drop run also closes when a frame packet leaves the FIFO.
     - ``test_output::test_drop_run_closed_without_input``
   * - S5
     - A frame with six CRC errors had two conflicting outcomes, one of them silent.
     - Medium
     - A completion with a CRC error counts for window timing, so the frame is released under the expected
       number.
     - ``test_lanes::test_all_lanes_crc``
   * - S6
     - Frame loss across the 32-bit wrap looked like a restart and went unreported.
     - Medium
     - Direction is the signed 32-bit difference from the expected number, and gap ranges may wrap.
     - ``test_lanes::test_number_wrap``
   * - S7
     - A straight track's stereo image lies a fraction of a wire off its axial image, so the two superlayers
       often reach their best count with patterns several indexes apart. At slope tolerance 1 about 40% of
       real pairs are lost.
     - High
     - The slope tolerance resets to 7, and the specification requires 99% of tracks with both segments
       found to be kept at the default settings.
     - ``test_pairing::test_pairing_efficiency``
   * - S8
     - A lane drifting about 30 cycles early within the input contract sends its next header 6 cycles after a
       close, while one buffer holds the frame that the window took and the other the next completion. The
       header was judged an overrun, the lane hunted and was then reported MISALIGNED and LATE.
     - Medium
     - Each lane has three frame buffers, and an overrun is judged on completions that no window has taken.
     - ``test_stress::test_early_drift_with_skew``
   * - S9
     - A spy request, re-arm or trigger written just after a frame's close reached that frame, because the spy
       judged frames at release or at their summary under the registers in force then.
     - Medium
     - The spy takes arm, request and trigger through the rule for register writes and judges each frame
       under the values of its close.
     - ``test_stress::test_spy_request_after_close``, ``test_spy::test_spy_rearm_after_close``,
       ``test_spy::test_spy_trigger_after_close``
   * - S10
     - A burst of uncorrectable output FIFO beats lost log entries while the log had room, because each
       source held one pending entry.
     - Medium
     - Every entry formed in a cycle is staged and written in the next cycle, so an entry is lost only when
       the log is full.
     - ``test_scrub::test_log_fifo_burst_with_room``
   * - S11
     - TLAST and TUSER were unknown after reset on the synthesized netlist until the first beat, because the
       output buffer entries have no reset.
     - Low
     - TUSER and TLAST are held low while TVALID is low.
     - ``test_gatelevel::test_reset_from_unknown``
   * - S12
     - In the small build a frame closed in the cycle the frame before it was released on the floor, so its
       window was queued. A spy request answered 5 cycles after that close froze the queued frame instead of
       the next one, because the spy took its commands at the hand-over.
     - Medium
     - The aligner gives the close and the hand-over as separate strobes. The spy takes the commands at the
       close and keeps those of a queued window until its hand-over.
     - ``test_share_latency::test_share_spy_request_after_queued_close``

Drift-time refinement
---------------------

The plan for drift-time refinement was reviewed in the same way by one reader, who had the requirements and
the specification as built. Rows D1 to D3 are the failing cases that the reader showed, each with the fix
now in the design and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Every region keeps 8 segments and the first road of inner segment 0 holds only middle and outer
       segment 7. Its match reaches the fitter about 5 cycles after the compactor is done, before the
       refinement has written the corrections of segment 7, so track 0 takes the corrections that an
       earlier frame left in the slot, or unwritten flops after reset.
     - High
     - The refinement ends within 8 cycles plus a short pipeline of the compactor's done, and the fitter
       takes no track of a frame until that frame's refinement is done. Sixteen matches need two inner
       segments, so the last track of a full frame comes no later than before.
     - ``test_drift_cases::test_first_track_last_segments``
   * - D2
     - A sender of the old format sends flag bits 0x03 on 26-beat frames. The receiver takes T = 3, reads
       the trailer and the next header as time beats and finds its trailer 9 cycles late, and this repeats
       on every frame. A single-bit error in T of a good lane frame costs the next frame in the same way.
     - High
     - Time beats are off after reset behind ``DRIFT_CTRL.TIME_EN``. With it set the header carries T and
       its complement, and a header whose two fields disagree, or with T = 7, is not a good header, so an
       error costs only that lane frame.
     - ``test_drift_cases::test_time_header_bit_error``
   * - D3
     - Lane buffer 0 holds a frame with T = 6 whose entry 9 is (layer 2, wire 100, bin 12). A later frame
       with T = 2 reuses the buffer and has a segment at cell 100 with every layer hit but no entry of its
       own. The refinement finds the stale entry and gives c = +2 where the model gives 0.
     - Medium
     - Entry places from 4T up hold no entry in any frame, because T travels with the completion or the
       receiver clears the places.
     - ``test_drift_cases::test_short_frame_after_long``

The plan for segment sharing with the neighbouring sectors was reviewed in the same way by one reader, who
had the requirements and the specification as built. Rows G1 to G4 are the failing cases that the reader
showed, each with the fix now in the design and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The sector number restarts from 1,000,000 to 0. With packets ordered modulo 2^32, the neighbour's
       packet for frame 0 counts as older than the last deadline's frame and is discarded as late, so frame 0
       has an empty halo on a healthy ring. With a neighbour 20 cycles early and a stale packet for a frame
       this block never released, that packet sorts after every new frame, holds a buffer, and each new
       packet evicts the one its own frame needs, for about a million frames.
     - Medium
     - Packets are matched by equality only. A stored packet is freed at the second deadline after its
       arrival, a full pair of buffers replaces the earlier arrival, and a packet is late only when its
       number equals one of the last two frames whose deadline passed. A packet arriving in a deadline's
       cycle never evicts the packet that the deadline uses: it takes that packet's buffer, and when the
       deadline uses the arrival itself, nothing is stored or evicted.
     - ``test_share_cases::test_share_sector_restart``, ``test_share_cases::test_share_buffer_replacement``,
       ``test_share_cases::test_share_next_packet_kept``
   * - G2
     - Halo roads written for relative windows (inner position 3, middle low 124, outer low 122, meaning
       positions -4 and -6) are read as absolute positions 124 and 122 when software clears the sharing
       register, and a track near the upper edge gets a fake match with offsets near 3,900. A register
       write and a table swap cannot take effect on the same frame, so a frame could run with new roads and
       the old mode.
     - Medium
     - The window mode is a bit of each road bank, written with the roads and swapped with them. The
       sharing bits only gate halo data.
     - ``test_share_cases::test_share_cleared_relative_bank``, ``test_share_cases::test_share_swap_window_mode``
   * - G3
     - A late release after a time-out close puts frame F's halo deadline 40 cycles after nominal while the
       neighbour is 20 cycles early. F's buffer is freed at the deadline, F+2's packet arrives into it 4
       cycles later, and inner rows 4 to 7 of F are tested against F+2's halo, giving wrong tracks with no
       flag.
     - Medium
     - At the deadline the frame's packets are copied into a halo register of the frame, which the linker,
       the formatter and the spy read. It is rewritten only at the next deadline, after the frame's window
       tests.
     - ``test_share_cases::test_share_late_release_halo``
   * - G4
     - The upper neighbour zero-fills its superlayer 2 after a CRC error and still sends a good packet with
       an empty middle band. The halo counts as present, and a crossing track is missing with nothing in the
       status record to say why.
     - Low
     - The packet header carries the sender's lane-OK bits of superlayers 2 to 5. A halo from a frame with
       one of them clear is used but not complete, with the cause degraded in the summary and the error log.
     - ``test_share_cases::test_share_degraded_neighbour``

The plan for hit time windows spanning two frames was reviewed in the same way by one reader, who had the
requirements and the specification as built. Rows H1 to H4 are the failing cases that the reader showed, each
with the fix now in the design and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Track A (inner 20, middle 47 with p 6, outer 70) is reported in F-1. In F the union finds A again, and a
       new track B puts a middle segment at 45 (p 12) inside A's middle window 44 to 48. The lowest-position
       pick takes 45, which is not seen, so A's match is not a repeat and A is reported again with B's segment
       and wrong codes. The mirror case gives B A's old segment.
     - High
     - Each window's pick follows its row's inner segment. A row with a seen inner takes the lowest seen
       candidate, a row with an unseen inner the lowest unseen one, and otherwise the lowest candidate. Without
       a union the rule is unchanged.
     - ``test_window_cases::test_window_pick_follows_inner``, ``linker`` unit test ``union_pick_rule``
   * - H2
     - With five new tracks a frame, F's union holds F-1's five inner segments and its own five. The compactor
       keeps the lowest 8, so F's tracks at the two highest positions are dropped every frame, with overflow
       flagged.
     - High
     - With a union the compactor keeps the segments that are not within the tolerances of F-1's kept list
       first, then fills with old ones, in ascending position. Overflow is flagged whenever a segment is
       dropped.
     - ``test_window::test_window_new_tracks``, ``compactor`` unit tests
   * - H3
     - Releases 24 cycles apart. F-1's row 7 is selected about 22 cycles after F-1's compactor done and its
       marks are written after that, while F's seen bits were planned before F's selects and the halo
       candidates arrive only in the first select cycle. A re-found track on F-1's eighth inner segment is not
       seen and is reported twice.
     - High
     - Every seen bit of F is formed in one stage in the cycle of F's halo, and the selects start in the
       cycle after. The linker asserts that F-1's last mark write comes before F's seen stage
       (``MarksBeforeSeen``).
     - ``test_window_cases::test_window_floor_last_inner``, ``linker`` unit test ``union_eighth_row``
   * - H4
     - A neighbour's lane 4 is zero-filled in F-1 and OK in F. Its packet for F says every lane is OK, but
       its band comes from a union that lacks F-1's half of superlayer 4, so a crossing track's outer segment
       is missing and the halo counts as complete with nothing logged.
     - Low
     - With a union the lane-OK bit sent for a superlayer is set only when its lane was OK in both frames.
       The hit window keeps the kept frame's lane codes.
     - ``test_window_cases::test_window_share_lane_ok``, ``hit_window`` unit tests

The plan for the polar-angle refinement from the stereo view was reviewed in the same way by one reader, who
had the requirements and the specification as built. Rows P1 to P5 are the failing cases that the reader
showed, each with the fix now in the design and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - F is the last frame on bank 0. Its fitter done comes with track 15 and completes the table swap, and
       software's retried write to a bank-0 refinement word lands two cycles later. Track 15's table read,
       some stages after the fitter, reads the new word, so F finishes on data written after the swap with
       no flag.
     - High
     - The table swap completes at the refinement unit's done, which it gives for every frame, with zero
       tracks and with the refinement off too. The unit asserts that no bus write reaches a bank while a
       frame on that bank is inside it.
     - ``test_polar_cases::test_polar_p1_write_after_swap``
   * - P2
     - Bank 1 is loaded for reversed field with other bin bases and shifts. Software writes the bin registers
       in two writes and then swaps, and a frame closing between the writes bins with the new bases against
       bank 0's table, so it gets a wrong correction with no flag.
     - High
     - Each table bank holds its own bin word in the table window, written and swapped with its table.
       ``POLAR_CTRL`` keeps only the enable.
     - ``test_polar_cases::test_polar_p2_bins_swap``
   * - P3
     - With TREADY low and every other frame number missing, 64 packets of 19 beats and their gap records
       fill a store of 1,280 beats, and an input-loss gap record that the 128 gap places promise finds no
       beat.
     - High
     - The output FIFO's store holds 64 x 19 + 128 = 1,344 beats, and 64 x 20 + 128 = 1,408 since the match
       beat joined the packet.
     - ``test_polar_cases::test_polar_p3_full_packets_and_gaps``, ``fifo`` unit test ``test_full_store``
   * - P4
     - The refinement table has no reset contents and the scrubber runs from reset, so random words decode as
       uncorrectable about two times in three, flooding the error log and holding the interrupt for users who
       never enable the refinement.
     - Medium
     - The memory initializer writes the zero codeword to every word of both banks, and reset zeroes both
       bin words. An all-zero word gives no correction.
     - ``test_polar_cases::test_polar_p4_unloaded_table``
   * - P5
     - A frame whose only error is a double-bit error in its last track's refinement word: the frame's
       summary, log entry and spy decision are formed at the launch, before that read, so the error is never
       logged and cannot freeze the spy.
     - Medium
     - The summary, the log entry and the spy decision are formed when the trailer beat enters the FIFO, and
       the summary gains the refinement's corrected and uncorrectable bits (15 and 16).
     - ``test_polar_cases::test_polar_p5_ded_last_track``

The plan for the calorimeter cluster matching was reviewed in the same way by one reader, who had the
requirements and the specification as built. Rows C1 to C5 are the failing cases that the reader showed,
each with the fix now in the design and the test that covers it. Row C6 is a failing case that the
top-level tests found in the fix of C2 as planned, with the specification's own timing, and it was not
reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Cluster frames take the place of their frame number modulo 8, locked from the deadline to the
       matching's done. The sector number restarts (1007, 1008, 0, 1): frame 0's clusters overwrite 1008's
       place before its deadline, so 1008 is reported absent, and at 0's deadline the place has two owners.
       A repeated number uses one cluster frame twice.
     - High
     - Four buffers matched by frame-number equality, freed at their frame's deadline or at the fourth
       deadline after arrival, a held number replaced by a new arrival of the same number, and at the
       deadline a copy into the frame's own cluster register, which the matching reads.
     - ``test_calo_cases::test_calo_c1_restart_and_repeat``, ``test_calo_cases::test_calo_late_window``,
       ``test_calo_traffic::test_calo_random``, ``calo_rx`` unit tests, the proof in ``formal/calo_rx``
   * - C2
     - A late cluster frame F sets a pending cause that reaches F+1, whose clusters were on time, and an
       early frame's CRC error lands on F-2. Whether a late F counts as late or unused depends on F's track
       count.
     - Medium
     - Causes are judged per frame: present, else bad when the lane decided a bad frame in the frame's own
       window, else missing. Late, replaced and out-of-sequence frames are counted only. Late is judged on
       arrival against the last two deadlines.
     - ``test_calo_cases::test_calo_c2_causes``, ``test_calo_cases::test_calo_lane_errors``,
       ``test_calo_cases::test_calo_waited_releases``, ``test_calo_basic::test_calo_basic_matching``
   * - C3
     - ``E_MIN`` compared when the cluster frame is placed: a frame placed 40 cycles before its anchor
       under ``E_MIN`` 100 keeps a 150 cluster as qualifying after software writes 200 before the frame's
       close.
     - Medium
     - The buffers keep the energy, and the deadline copy qualifies the clusters under the frame's own
       snapshot.
     - ``test_calo_cases::test_calo_c3_emin_snapshot``, ``test_calo_traffic::test_calo_ctrl_in_flight``
   * - C4
     - A cluster frame completing 40 cycles after ``t_anchor`` is the frame's last input beat, so the
       latency from the last input beat is 117 for that frame and 157 for the next.
     - Medium
     - The input contract places the cluster frame from 32 cycles before the frame's ``t_anchor`` to
       ``t_anchor``. A frame up to the deadline is still used, outside the contract.
     - ``test_calo_cases::test_calo_c4_contract_ends``, ``test_calo::test_calo_latency_cluster_timing``,
       ``test_calo_traffic::test_calo_latency_all_modes_worst``
   * - C5
     - Matching off with clusters received: the trailer would give present and a count, against the rule
       that with matching off every record is release 1.4's apart from the match beat.
     - Low
     - With matching off every matching field of the trailer is zero, as is the match beat.
     - ``test_calo_cases::test_calo_c5_matching_off``, ``test_calo_traffic::test_calo_ctrl_in_flight``,
       ``test_calo_basic::test_calo_basic_reset_value``
   * - C6
     - C2's window of bad decisions from the previous frame's deadline to the frame's own deadline does not
       hold the frame's own cluster frame. The deadline lies 53 cycles (45 in the small build) after the
       anchor, so a cluster frame of F within the input contract completes before the deadline of F-1, and
       its CRC error gives F-1 (or F-2) cause bad when their clusters are absent and leaves F missing.
     - Medium
     - A bad decision counts for the first frame released at or after it, so the window of F runs from
       the previous frame's release to F's, which is ``t_anchor`` for a frame that waits for no earlier
       release.
     - ``test_calo_cases::test_calo_c2_causes`` (a bad frame decided exactly in a release cycle),
       ``test_calo_cases::test_calo_waited_releases``, ``test_calo_basic::test_calo_basic_matching``,
       ``calo_rx`` unit test ``test_causes``, the proof in ``formal/calo_rx``
