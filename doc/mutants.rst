Mutation table
==============

The rows below are deliberate test bugs. Each plants one fault in one line of
a copy of the RTL, to check that the regression notices it. They are never
applied to the design itself. Each row names the unit, the file and line, the
original text, the changed text and the test that should fail on it.

Drawing the rows
----------------

You add rows with ``make mutants-draw``, which runs ``scripts/mutants.py
draw`` over the units listed in the Makefile. For each unit the script picks
one line of control logic and one line of datapath with ``shuf``, seeded by the
committed file ``scripts/mutants.seed``, and applies one operator from a fixed
list to each line. The operators swap ``==`` and ``!=``, ``<`` and ``<=``,
``+`` and ``-``, ``&`` and ``|``, ``&&`` and ``||``, invert a condition, move a
constant by one, flip a bit of a reset value or drop an inversion.

A line counts as control when it holds a condition, a handshake or state name
or sets a one-bit flag. Every other line counts as datapath. The draw skips
comments, declarations, assertions and the reset condition itself. In a reset
branch it only draws the reset values of control state, because a data
register's reset value does not matter while its valid bit is low.

The draw reads the files as committed. A later draw keeps the rows already in
the table and only adds new ones, on lines that the table does not yet hold.
For a new feature you draw only the lines that it added or changed, with
``make mutants-draw MUTANT_SINCE=<commit> MUTANT_DRAW="<units>"``, where each
unit is written ``UNIT:TEST:FILE[,FILE]`` as in the Makefile's list.

Rows M33 to M44 were drawn this way for drift-time refinement, on the lines
new or changed since the release 1.0 commit ``824de47``. Each unit below drew
one control and one datapath row, with ``test_drift_cases`` as its first test.
The first five units were drawn together with ``MUTANT_COUNT=10`` and the lane
unit later with ``MUTANT_COUNT=2``, after the receiver's time beats had been
committed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Rows
   * - refine
     - ``fsy_drift_refine.sv``, ``fsy_shift_table.sv``
     - M33, M34
   * - linker
     - ``fsy_road_linker.sv``
     - M35, M36
   * - fitter
     - ``fsy_track_fitter.sv``
     - M37, M38
   * - regs
     - ``fsy_regs.sv``, ``fsy_counters.sv``, ``fsy_bank_swap.sv``
     - M39, M40
   * - spy
     - ``fsy_spy.sv``
     - M41, M42
   * - lanes
     - ``fsy_lane_rx.sv``, ``fsy_aligner.sv``, ``fsy_lane_buffers.sv``
     - M43, M44

Rows M45 to M59 were drawn in the same way for segment sharing, on the lines new or changed since the
release 1.1 commit ``155bc8d``. The share unit (both files) drew two control and two datapath rows with
``MUTANT_COUNT=4``, and the seven changed units below drew one control and one datapath row each with
``MUTANT_COUNT=14``. The spy's changed lines hold no datapath line that the draw takes, so it drew one
row, and the fitter's changed lines hold none of either kind, so it drew none.

.. list-table::
   :header-rows: 1

   * - Unit
     - First test
     - Rows
   * - share (``fsy_share_tx``, ``fsy_share_rx``)
     - ``test_share_cases``
     - M45 to M48
   * - linker, table_store (road store)
     - ``linker``
     - M49 to M52
   * - record_fmt, regs (with ``fsy_counters``), scrub_spy (spy only)
     - ``test_share_cases``
     - M53 to M57
   * - aligner (``fsy_aligner`` only)
     - ``test_share_latency``
     - M58, M59

Rows M60 to M63 were drawn in the same way for the aligner's separate close and hand-over strobes and the
spy's queued commands, on the lines new or changed since the commit ``69c84ac``, with ``MUTANT_COUNT=4``.

.. list-table::
   :header-rows: 1

   * - Unit
     - First test
     - Rows
   * - aligner (``fsy_aligner`` only)
     - ``test_share_latency``
     - M60, M61 (left the table with their lines)
   * - scrub_spy (spy only)
     - ``test_share_latency``
     - M62, M63

Rows M64 to M67 were drawn for the receive rule of a deadline's cycle, under which a packet arriving in that
cycle never evicts the packet that the deadline uses. The share unit drew two control and two datapath rows
from ``fsy_share_rx.sv`` alone with ``MUTANT_COUNT=4``, on the lines changed since commit ``a28c8a6``, the
last one before the rule changed in the RTL.

Rows M68 to M82 were drawn for hit time windows spanning two frames, on the lines new or changed since the
release 1.2 commit ``b449539``. The four units below were drawn together with ``MUTANT_COUNT=16``, so each
drew two control and two datapath rows, except the share unit. It drew from ``fsy_share_tx.sv`` alone, whose
changed lines hold one control line and no datapath line. The spy was drawn on its own with
``MUTANT_COUNT=4`` since commit ``4f8cacc``, which holds its queued commands but not the hit window, so
that only the lines of the delayed hit copy count. They hold four control lines and no datapath line, so it
drew two rows. The changed lines of ``fsy_record_fmt.sv``, ``fsy_regs.sv`` and ``fsy_counters.sv`` (the
union flag, the fields of WINDOW_CTRL and the three new counters) hold no line that the draw takes.

.. list-table::
   :header-rows: 1

   * - Unit
     - First test
     - Rows
   * - hit_window
     - ``hit_window``
     - M68 to M71
   * - compactor
     - ``compactor``
     - M72 to M75
   * - linker (``fsy_road_linker``, ``fsy_link_marks``)
     - ``linker``
     - M76 to M79
   * - share (``fsy_share_tx`` only)
     - ``test_window_cases``
     - M80
   * - scrub_spy (spy only)
     - ``test_window_cases``
     - M81, M82

Rows M83 to M93 were drawn for the polar-angle refinement and the frame trailer, on the lines new or
changed since the release 1.3 commit ``16977c9``. The refinement unit (both files) drew two control and two
datapath rows with ``MUTANT_COUNT=4``, and the four changed units below were drawn together with
``MUTANT_COUNT=8``, one control and one datapath row each. The spy's changed lines hold no datapath line that
the draw takes, so it drew one row.

.. list-table::
   :header-rows: 1

   * - Unit
     - First test
     - Rows
   * - polar (``fsy_polar_refine``, ``fsy_polar_store``)
     - ``polar_refine``
     - M83 to M86
   * - record_fmt
     - ``test_frames``
     - M87, M88
   * - regs
     - ``test_regs``
     - M89, M90
   * - scrub_spy (scrubber)
     - ``test_scrub``
     - M91, M92
   * - scrub_spy (spy)
     - ``test_spy``
     - M93

Rows M94 to M97 were drawn for the fitter's carry-save products, on the lines new or changed since commit
``84dd91d``, the last one before the products changed. The fitter (``fsy_track_fitter.sv`` alone) drew two
control and two datapath rows with ``MUTANT_COUNT=4`` and ``test_tracks`` as its test.

Rows M98 to M111 were drawn for calorimeter cluster matching, on the lines new or changed since the release
1.4 commit ``20e0bb6``. The cluster receiver and the matching unit were drawn together with
``MUTANT_COUNT=8``, so each drew two control and two datapath rows, and the three changed units below were
drawn together with ``MUTANT_COUNT=6``, one control and one datapath row each::

   make mutants-draw MUTANT_SINCE=20e0bb6 MUTANT_COUNT=8 MUTANT_DRAW="\
       calo_rx:calo_rx:rtl/fsy_calo_rx.sv \
       calo_match:calo_match:rtl/fsy_calo_match.sv,rtl/fsy_predict_table.sv"
   make mutants-draw MUTANT_SINCE=20e0bb6 MUTANT_COUNT=6 MUTANT_DRAW="\
       record_fmt:test_record_fmt_unit:rtl/fsy_record_fmt.sv \
       regs:test_regs:rtl/fsy_regs.sv,rtl/fsy_counters.sv \
       aligner:test_calo_basic:rtl/fsy_aligner.sv"

The aligner's new lines only carry the cluster settings from the close to the release and hold no line that
the draw takes, so it drew no row. The changed lines of ``fsy_counters.sv`` hold none either. The spy
(``fsy_spy.sv`` alone) was drawn on its own with ``MUTANT_COUNT=2`` on the same base, once its cluster rows
were taken from the deadline copy, and drew one control and one datapath row::

   make mutants-draw MUTANT_SINCE=20e0bb6 MUTANT_COUNT=2 MUTANT_DRAW="\
       scrub_spy:test_calo_basic:rtl/fsy_spy.sv"

.. list-table::
   :header-rows: 1

   * - Unit
     - First test
     - Rows
   * - calo_rx (``fsy_calo_rx``)
     - ``calo_rx``
     - M98 to M101
   * - calo_match (``fsy_calo_match``, ``fsy_predict_table``)
     - ``calo_match``
     - M102 to M105
   * - record_fmt
     - ``test_record_fmt_unit``
     - M106, M107
   * - regs (``fsy_regs``, ``fsy_counters``)
     - ``test_regs``
     - M109 (M108 left the table with its line)
   * - aligner (``fsy_aligner`` only)
     - ``test_calo_basic``
     - none
   * - scrub_spy (spy only)
     - ``test_calo_basic``
     - M110, M111

Rows M112 to M122 were drawn for the AXI4-Lite slave's registered readies and its separate channels, the
register file's request path for each channel and the lane receiver's placement of a frame at its first hit
beat, on the lines new or changed since commit ``6c6a76d``, the last one before these changes and the counted
lane sequence cause. The three units were drawn together with ``MUTANT_COUNT=12``, so each drew two control
and two datapath rows, except the slave, whose changed lines hold one datapath line, so that it drew three.
The units have names of their own, so that ``make mutants UNITS=axil_slave,regs_channels,lane_rx_place``
runs these rows alone. No row fell on the line of cause 9::

   make mutants-draw MUTANT_SINCE=6c6a76d MUTANT_COUNT=12 MUTANT_DRAW="\
       axil_slave:test_axil:rtl/fsy_axil_slave.sv \
       regs_channels:test_axil:rtl/fsy_regs.sv \
       lane_rx_place:test_lane_timing:rtl/fsy_lane_rx.sv"

.. list-table::
   :header-rows: 1

   * - Unit
     - First test
     - Rows
   * - axil_slave (``fsy_axil_slave``)
     - ``test_axil``
     - M112 to M114
   * - regs_channels (``fsy_regs``)
     - ``test_axil``
     - M115 to M118
   * - lane_rx_place (``fsy_lane_rx``)
     - ``test_lane_timing``
     - M119 to M122

Running the rows
----------------

You run the rows with ``make mutants``, or a few units with ``make mutants
UNITS=lane_rx,aligner``. For each row the script copies the committed
``rtl/`` folder to ``build/mutants/<ID>/``, finds the row's original text on
its line or on the nearest line of the same file that holds it, applies the
change and runs the named test on it. A copy on which the simulator starts no
test does not build. A test written ``module::name`` runs only that test
function of the module, and ``module::first,second`` runs those two. Every run
stops at its first failing test, since one failure kills the row. Where a
whole module killed a row, the row can name the one test of that module that
killed it at least cost, so that the check on the unchanged copy runs that
test alone. Most rows drawn for segment sharing and two-frame mode still name a whole
test module or unit bench, which costs CI time but weakens no check. Four rows run at a time, and ``MUTANT_JOBS`` changes that.

Before the rows, the script runs each named test on the unchanged copy. The
result column then reads as follows.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - The test failed on the copy, through a check, an assertion or its cycle watchdog.
   * - survived
     - The test passed on the copy.
   * - no-build
     - The copy does not build. This is no kill, and the row leaves the table.
   * - line gone
     - No line of the file holds the original text any more. The row leaves the table.
   * - timeout
     - The test ran past ``MUTANT_TIMEOUT`` seconds of wall-clock time. This is no kill.
   * - test fails unmutated
     - The test already fails on the unchanged copy, so the row tells nothing yet.
   * - equivalent
     - ``scripts/mutants.py equiv ID`` proved the change equivalent with eqy. A run keeps this
       result without a simulation while the row's line exists.
   * - waived
     - The row survives and is waived with its reason below the table. A run keeps this result without a
       simulation while the row's line exists, and fails when more than two rows are waived.

A survivor either gets a new test or is proved equivalent with eqy or mcy. At
most two survivors may be waived, each with its reason below the table.

Rows
----

.. list-table::
   :header-rows: 1

   * - ID
     - Unit
     - File
     - Line
     - Original
     - Mutant
     - Test
     - Result
   * - M01
     - lane_rx
     - ``rtl/fsy_lane_rx.sv``
     - 203
     - ``end else if (overrun) begin``
     - ``end else if (!(overrun)) begin``
     - ``test_lanes::test_crc_error_trailer``
     - killed
   * - M02
     - lane_rx
     - ``rtl/fsy_lane_rx.sv``
     - 111
     - ``assign in_use_now = in_use_q & ~buffer_free_i;``
     - ``assign in_use_now = in_use_q | ~buffer_free_i;``
     - ``test_lanes::test_crc_error_trailer``
     - killed
   * - M03
     - aligner
     - ``rtl/fsy_align_decide.sv``
     - 285
     - ``end else if (pending_valid_q[i]) begin``
     - ``end else if (!(pending_valid_q[i])) begin``
     - ``test_lanes::test_crc_error_trailer``
     - killed
   * - M04
     - aligner
     - ``rtl/fsy_aligner.sv``
     - 373
     - ``late_out_q[lane] <= late_total[lane] != '0;``
     - ``late_out_q[lane] <= late_total[lane] == '0;``
     - ``test_lanes::test_crc_error_trailer``
     - killed
   * - M05
     - mask_filter
     - ``rtl/fsy_noise_filter.sv``
     - 81
     - ``if (start_i) begin``
     - ``if (!(start_i)) begin``
     - ``test_frames``
     - killed
   * - M06
     - mask_filter
     - ``rtl/fsy_noise_filter.sv``
     - 66
     - ``hits_d[s][l] = hits_i[s][l] & keep[s];``
     - ``hits_d[s][l] = hits_i[s][l] | keep[s];``
     - ``test_frames``
     - killed
   * - M07
     - finder
     - ``rtl/fsy_seg_finder.sv``
     - 144
     - ``if (select_valid_q) begin``
     - ``if (!(select_valid_q)) begin``
     - ``seg::test_reference_pattern``
     - killed
   * - M08
     - finder
     - ``rtl/fsy_shift_table.sv``
     - 43
     - ``cfg_req_i.addr[AXIL_ADDR_W-1:WINDOW_SPAN_W] == WINDOW_BASE[AXIL_ADDR_W-1:WINDOW_SPAN_W];``
     - ``cfg_req_i.addr[AXIL_ADDR_W-1:WINDOW_SPAN_W] != WINDOW_BASE[AXIL_ADDR_W-1:WINDOW_SPAN_W];``
     - ``seg::test_table_window``
     - killed
   * - M09
     - suppressor
     - ``rtl/fsy_suppressor.sv``
     - 156
     - ``done_q  <= 1'b0;``
     - ``done_q  <= 1'b1;``
     - ``seg::test_reference_pattern``
     - killed
   * - M10
     - suppressor
     - ``rtl/fsy_suppressor.sv``
     - 147
     - ``partial[g] = partial[g] + partial[g+step];``
     - ``partial[g] = partial[g] - partial[g+step];``
     - ``seg::test_reference_pattern``
     - killed
   * - M11
     - pairer
     - ``rtl/fsy_region_pairer.sv``
     - 137
     - ``if (busy_q) begin``
     - ``if (!(busy_q)) begin``
     - ``test_segments::test_region_caps_full_rate``
     - killed
   * - M12
     - pairer
     - ``rtl/fsy_region_pairer.sv``
     - 145
     - ``best_d[w] = merge_phase_q == '0 ? '0 : best_q[w];``
     - ``best_d[w] = merge_phase_q != '0 ? '0 : best_q[w];``
     - ``test_segments::test_region_caps_full_rate``
     - killed
   * - M13
     - compactor
     - ``rtl/fsy_compactor.sv``
     - 306
     - ``list_gap[r] |= list_q[r][slot].valid && !list_q[r][slot-1].valid;``
     - ``list_gap[r] |= list_q[r][slot].valid || !list_q[r][slot-1].valid;``
     - ``test_segments::test_region_caps_full_rate``
     - killed
   * - M14
     - compactor
     - ``rtl/fsy_compactor.sv``
     - 273
     - ``flags_q.count[r] <= total_q[r] > TOTAL_W'(REGION_COUNT_MAX) ? REGION_COUNT_MAX :``
     - ``flags_q.count[r] <= total_q[r] >= TOTAL_W'(REGION_COUNT_MAX) ? REGION_COUNT_MAX :``
     - ``test_segments::test_region_caps_full_rate``
     - equivalent
   * - M15
     - linker
     - ``rtl/fsy_road_linker.sv``
     - 412
     - ``emit_buffer_q  <= 1'b0;``
     - ``emit_buffer_q  <= 1'b1;``
     - ``linker::random_frames``
     - killed
   * - M16
     - linker
     - ``rtl/fsy_road_linker.sv``
     - 381
     - ``buffer_flags_q[fill_buffer_q].road_sec || slot_sec_q;``
     - ``buffer_flags_q[fill_buffer_q].road_sec && slot_sec_q;``
     - ``linker::random_frames``
     - killed
   * - M17
     - table_store
     - ``rtl/fsy_table_store.sv``
     - 372
     - ``scrub_active_q <= 1'b0;``
     - ``scrub_active_q <= 1'b1;``
     - ``linker::bus_and_scrub``
     - killed
   * - M18
     - table_store
     - ``rtl/fsy_table_store.sv``
     - 250
     - ``sec_count_o <= '0;``
     - ``sec_count_o <= 1;``
     - ``linker::random_frames``
     - killed
   * - M19
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 213
     - ``end else if (shifted < CODE_MIN) begin``
     - ``end else if (!(shifted < CODE_MIN)) begin``
     - ``test_tracks::test_frames_26_apart``
     - killed
   * - M21
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 244
     - ``if (launch) begin``
     - ``if (!(launch)) begin``
     - ``test_frames``
     - killed
   * - M22
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 221
     - ``coef_sec: tracking && head.fit.coef_sec,``
     - ``coef_sec: tracking || head.fit.coef_sec,``
     - ``test_frames``
     - killed
   * - M23
     - out_fifo
     - ``rtl/fsy_out_fifo.sv``
     - 262
     - ``packet_beats_q <= beat_i.last ? '0 : packet_beats_q + PACKET_W'(1);``
     - ``packet_beats_q <= beat_i.last ? '0 : packet_beats_q - PACKET_W'(1);``
     - ``fifo::test_order_random_ready``
     - killed
   * - M24
     - out_fifo
     - ``rtl/fsy_gap_queue.sv``
     - 64
     - ``merges = merges + 2'd1;``
     - ``merges = merges + 2'd2;``
     - ``fifo::test_gap_places_and_merge``
     - killed
   * - M25
     - fifo_store
     - ``rtl/fsy_fifo_store.sv``
     - 345
     - ``frame_last: last_vote && !gap_vote,``
     - ``frame_last: last_vote || !gap_vote,``
     - ``fifo::test_order_random_ready``
     - killed
   * - M29
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 393
     - ``end else if (bus_state_q == BUS_IDLE && cfg_req_i.valid && frozen_q && !cfg_req_i.write &&``
     - ``end else if (bus_state_q == BUS_IDLE || cfg_req_i.valid && frozen_q && !cfg_req_i.write &&``
     - ``test_spy::test_spy_request``
     - killed
   * - M30
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 289
     - ``seg_row_q   <= seg_row_q + 1'b1;``
     - ``seg_row_q   <= seg_row_q - 1'b1;``
     - ``test_spy::test_spy_request``
     - killed
   * - M32
     - fifo_store
     - ``rtl/fsy_fifo_store.sv``
     - 274
     - ``.req_i  (bank_read || bank_write[bank]),``
     - ``.req_i  (bank_read && bank_write[bank]),``
     - ``fifo::test_order_random_ready``
     - killed
   * - M33
     - refine
     - ``rtl/fsy_drift_refine.sv``
     - 372
     - ``if (reference_tag_q.valid) begin``
     - ``if (!(reference_tag_q.valid)) begin``
     - ``test_drift_refine_unit::test_corrections_at_done``
     - killed
   * - M34
     - refine
     - ``rtl/fsy_shift_table.sv``
     - 69
     - ``PART_SHIFT, PART_NOMINAL: in_range = in_window && 32'(row) < SLOPES;``
     - ``PART_SHIFT, PART_NOMINAL: in_range = in_window || 32'(row) < SLOPES;``
     - ``test_drift_mutants::test_shift_window_bounds``
     - killed
   * - M35
     - linker
     - ``rtl/fsy_road_linker.sv``
     - 378
     - ``if (refine_done_i) begin``
     - ``if (!(refine_done_i)) begin``
     - ``test_drift_cases::test_first_track_last_segments``
     - killed
   * - M37
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 188
     - ``if (token_q[1].valid) begin``
     - ``if (!(token_q[1].valid)) begin``
     - ``test_drift_cases::test_time_header_bit_error``
     - killed
   * - M38
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 175
     - ``offset_overflow[t] = wide_offset[t][FIT_OFFSET_W] != wide_offset[t][FIT_OFFSET_W-1];``
     - ``offset_overflow[t] = wide_offset[t][FIT_OFFSET_W] == wide_offset[t][FIT_OFFSET_W-1];``
     - ``test_drift_cases::test_time_header_bit_error``
     - killed
   * - M39
     - regs
     - ``rtl/fsy_regs.sv``
     - 291
     - ``if (request_addr[AXIL_ADDR_W-1:15] == SPY_HITS_BASE[AXIL_ADDR_W-1:15]) begin``
     - ``if (!(request_addr[AXIL_ADDR_W-1:15] == SPY_HITS_BASE[AXIL_ADDR_W-1:15])) begin``
     - ``test_drift_cases::test_time_header_bit_error``
     - killed
   * - M40
     - regs
     - ``rtl/fsy_counters.sv``
     - 78
     - ``assign high_sum = counters_o[index][AXIL_DATA_W-1:INC_W] + (AXIL_DATA_W - INC_W)'(low_sum[INC_W]);``
     - ``assign high_sum = counters_o[index][AXIL_DATA_W-1:INC_W] + (AXIL_DATA_W + INC_W)'(low_sum[INC_W]);``
     - ``test_drift_cases``
     - equivalent
   * - M41
     - spy
     - ``rtl/fsy_spy.sv``
     - 541
     - ``end else if (entry_copy) begin``
     - ``end else if (!(entry_copy)) begin``
     - ``test_spy::test_spy_request``
     - killed
   * - M42
     - spy
     - ``rtl/fsy_spy.sv``
     - 486
     - ``bus_ram == SPY_RAM_HITS) begin``
     - ``bus_ram != SPY_RAM_HITS) begin``
     - ``test_spy::test_spy_request``
     - killed
   * - M43
     - lanes
     - ``rtl/fsy_lane_buffers.sv``
     - 46
     - ``end else if (event_i[lane].kind == LANE_EV_DONE) begin``
     - ``end else if (event_i[lane].kind != LANE_EV_DONE) begin``
     - ``test_drift_mutants_lanes::test_time_beats_from_completion``
     - killed
   * - M45
     - share
     - ``rtl/fsy_share_rx.sv``
     - 265
     - ``match[b] = buffer_valid_q[b] && buffer_q[b].frame == deadline_frame_q;``
     - ``match[b] = buffer_valid_q[b] || buffer_q[b].frame == deadline_frame_q;``
     - ``test_share_cases``
     - killed
   * - M46
     - share
     - ``rtl/fsy_share_rx.sv``
     - 305
     - ``buffer_valid_q <= '0;``
     - ``buffer_valid_q <= 1;``
     - ``test_share_cases``
     - killed
   * - M47
     - share
     - ``rtl/fsy_share_tx.sv``
     - 95
     - ``step_q    <= step_q + 1'b1;``
     - ``step_q    <= step_q - 1'b1;``
     - ``test_share_cases``
     - killed
   * - M48
     - share
     - ``rtl/fsy_share_tx.sv``
     - 139
     - ``crc_d[e] = ~(CRC_START ^ crc_part({band_q[e], header_q[e]}));``
     - ``crc_d[e] = ~(CRC_START & crc_part({band_q[e], header_q[e]}));``
     - ``test_share_cases``
     - killed
   * - M49
     - linker
     - ``rtl/fsy_road_linker.sv``
     - 627
     - ``lists_in_use = wait_active_q || issue_active_q || select_token_q.valid;``
     - ``lists_in_use = wait_active_q && issue_active_q || select_token_q.valid;``
     - ``linker``
     - waived
   * - M51
     - table_store
     - ``rtl/fsy_road_store.sv``
     - 80
     - ``if (mode_accept) begin``
     - ``if (!(mode_accept)) begin``
     - ``linker``
     - killed
   * - M52
     - table_store
     - ``rtl/fsy_road_store.sv``
     - 69
     - ``cfg_req_i.addr[ENTRY_LSB-1:0] == '0;``
     - ``cfg_req_i.addr[ENTRY_LSB-1:0] != '0;``
     - ``linker``
     - killed
   * - M53
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 135
     - ``if (halo_valid_i) begin``
     - ``if (!(halo_valid_i)) begin``
     - ``test_record_fmt_unit::test_halo_then_fit_next_cycle``
     - killed
   * - M54
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 151
     - ``context_q[ctl_i.slot].halo_complete <= '0;``
     - ``context_q[ctl_i.slot].halo_complete <= 1;``
     - ``test_share_cases``
     - waived
   * - M55
     - regs
     - ``rtl/fsy_regs.sv``
     - 291
     - ``if (request_addr[AXIL_ADDR_W-1:3] == ROAD_MODE_BASE[AXIL_ADDR_W-1:3]) begin``
     - ``if (!(request_addr[AXIL_ADDR_W-1:3] == ROAD_MODE_BASE[AXIL_ADDR_W-1:3])) begin``
     - ``test_share_cases``
     - killed
   * - M56
     - regs
     - ``rtl/fsy_regs.sv``
     - 259
     - ``counter_index = COUNTER_INDEX_W'(SHARE_FIRST + SHARE_COUNTERS * 32'(request_addr[7:5]) +``
     - ``counter_index = COUNTER_INDEX_W'(SHARE_FIRST - SHARE_COUNTERS * 32'(request_addr[7:5]) +``
     - ``test_share_cases``
     - killed
   * - M57
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 403
     - ``if (halo_pending_q && !status_pending_q && !list_burst_q && !seg_burst_q) begin``
     - ``if (!(halo_pending_q && !status_pending_q && !list_burst_q && !seg_burst_q)) begin``
     - ``test_share_latency::test_share_spy_halo_on_floor``
     - killed
   * - M58
     - aligner
     - ``rtl/fsy_aligner.sv``
     - 348
     - ``end else if (close) begin``
     - ``end else if (!(close)) begin``
     - ``test_share_latency``
     - killed
   * - M59
     - aligner
     - ``rtl/fsy_aligner.sv``
     - 182
     - ``assign open = window_q == WINDOW_IDLE && !queued_q && held != '0 &&``
     - ``assign open = window_q == WINDOW_IDLE && !queued_q && held == '0 &&``
     - ``test_share_latency``
     - killed
   * - M62
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 281
     - ``queued_arm_q <= 1'b0;``
     - ``queued_arm_q <= 1'b1;``
     - ``test_share_latency``
     - killed
   * - M63
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 288
     - ``arm_due_q <= closed_arm || arm_due_q;``
     - ``arm_due_q <= closed_arm && arm_due_q;``
     - ``test_spy::test_spy_rearm_after_close``
     - killed
   * - M64
     - share
     - ``rtl/fsy_share_rx.sv``
     - 322
     - ``if (|write) begin``
     - ``if (!(|write)) begin``
     - ``test_share_cases``
     - killed
   * - M65
     - share
     - ``rtl/fsy_share_rx.sv``
     - 267
     - ``end else if (deadline_q && |match) begin``
     - ``end else if (deadline_q || |match) begin``
     - ``test_share_cases::test_share_full_before_first_deadline``
     - killed
   * - M66
     - share
     - ``rtl/fsy_share_rx.sv``
     - 352
     - ``events_d.replaced = |write && replace;``
     - ``events_d.replaced = |write || replace;``
     - ``test_share_cases``
     - killed
   * - M67
     - share
     - ``rtl/fsy_share_rx.sv``
     - 252
     - ``used = hit_new || |hit_held;``
     - ``used = hit_new && |hit_held;``
     - ``test_share_cases``
     - killed
   * - M68
     - hit_window
     - ``rtl/fsy_hit_window.sv``
     - 84
     - ``if (discarded_i) begin``
     - ``if (!(discarded_i)) begin``
     - ``hit_window``
     - killed
   * - M69
     - hit_window
     - ``rtl/fsy_hit_window.sv``
     - 79
     - ``kept_valid_q <= 1'b0;``
     - ``kept_valid_q <= 1'b1;``
     - ``hit_window``
     - killed
   * - M70
     - hit_window
     - ``rtl/fsy_hit_window.sv``
     - 110
     - ``miss_q  <= release_i && two_frame && !union_formed;``
     - ``miss_q  <= release_i || two_frame && !union_formed;``
     - ``hit_window``
     - killed
   * - M71
     - hit_window
     - ``rtl/fsy_hit_window.sv``
     - 89
     - ``kept_next_q  <= info_i.frame + 1'b1;``
     - ``kept_next_q  <= info_i.frame - 1'b1;``
     - ``hit_window``
     - killed
   * - M72
     - compactor
     - ``rtl/fsy_compactor.sv``
     - 157
     - ``if (local_valid_q) begin``
     - ``if (!(local_valid_q)) begin``
     - ``compactor``
     - killed
   * - M73
     - compactor
     - ``rtl/fsy_compactor.sv``
     - 96
     - ``if (TOL_W'(distance) <= ctl_i.cfg.window.phi_tol) begin``
     - ``if (!(TOL_W'(distance) <= ctl_i.cfg.window.phi_tol)) begin``
     - ``compactor``
     - killed
   * - M74
     - compactor
     - ``rtl/fsy_compactor.sv``
     - 147
     - ``local_d[kind][r][g*GROUP+i] = i == 0 ? '0 : inclusive[i-1];``
     - ``local_d[kind][r][g*GROUP+i] = i != 0 ? '0 : inclusive[i-1];``
     - ``compactor``
     - killed
   * - M75
     - compactor
     - ``rtl/fsy_compactor.sv``
     - 119
     - ``marks_d[NEW][r][k] = present && !marks_d[OLD][r][k];``
     - ``marks_d[NEW][r][k] = present || !marks_d[OLD][r][k];``
     - ``compactor``
     - killed
   * - M76
     - linker
     - ``rtl/fsy_link_marks.sv``
     - 116
     - ``end else if (seen_i) begin``
     - ``end else if (!(seen_i)) begin``
     - ``linker``
     - killed
   * - M77
     - linker
     - ``rtl/fsy_link_marks.sv``
     - 39
     - ``if (c < KEPT_FIRST) begin``
     - ``if (c <= KEPT_FIRST) begin``
     - ``linker``
     - killed
   * - M78
     - linker
     - ``rtl/fsy_road_linker.sv``
     - 387
     - ``entry_repeat[e] = entry_match[e] && row_seen && |(middle_hit_q[e] & seen_q[MIDDLE-1]) &&``
     - ``entry_repeat[e] = entry_match[e] || row_seen && |(middle_hit_q[e] & seen_q[MIDDLE-1]) &&``
     - ``linker``
     - killed
   * - M79
     - linker
     - ``rtl/fsy_link_marks.sv``
     - 159
     - ``inner_marked_q <= inner_marked_q | inner_marks;``
     - ``inner_marked_q <= inner_marked_q & inner_marks;``
     - ``linker``
     - killed
   * - M80
     - share
     - ``rtl/fsy_share_tx.sv``
     - 86
     - ``if (window_start_i) begin``
     - ``if (!(window_start_i)) begin``
     - ``test_window_cases::test_window_share_lane_ok``
     - killed
   * - M81
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 388
     - ``if (release_i) begin``
     - ``if (!(release_i)) begin``
     - ``test_window_cases::test_window_spy_union``
     - killed
   * - M82
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 384
     - ``copy_start_q <= 1'b0;``
     - ``copy_start_q <= 1'b1;``
     - ``test_window_cases::test_window_pick_follows_inner``
     - killed
   * - M83
     - polar
     - ``rtl/fsy_polar_store.sv``
     - 182
     - ``if (grant_init) begin``
     - ``if (!(grant_init)) begin``
     - ``polar_refine``
     - killed
   * - M84
     - polar
     - ``rtl/fsy_polar_store.sv``
     - 378
     - ``scrub_active_q      <= 1'b0;``
     - ``scrub_active_q      <= 1'b1;``
     - ``polar_refine``
     - killed
   * - M85
     - polar
     - ``rtl/fsy_polar_refine.sv``
     - 152
     - ``)) - diff_t'($signed(``
     - ``)) + diff_t'($signed(``
     - ``polar_refine``
     - killed
   * - M86
     - polar
     - ``rtl/fsy_polar_refine.sv``
     - 180
     - ``fraction_bits = fraction_t'(azimuth_diff) << ~azimuth_shift_q;``
     - ``fraction_bits = fraction_t'(azimuth_diff) << azimuth_shift_q;``
     - ``polar_refine``
     - killed
   * - M87
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 407
     - ``summary_valid_o <= 1'b0;``
     - ``summary_valid_o <= 1'b1;``
     - ``test_frames``
     - killed
   * - M88
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 479
     - ``assign track_beat = active_q && !(gap_q && index_q == '0) &&``
     - ``assign track_beat = active_q || !(gap_q && index_q == '0) &&``
     - ``test_frames``
     - killed
   * - M89
     - regs
     - ``rtl/fsy_regs.sv``
     - 317
     - ``if (request_addr[AXIL_ADDR_W-1:5] == POLAR_BINS_BASE[AXIL_ADDR_W-1:5]) begin``
     - ``if (request_addr[AXIL_ADDR_W-1:5] != POLAR_BINS_BASE[AXIL_ADDR_W-1:5]) begin``
     - ``test_regs``
     - killed
   * - M90
     - regs
     - ``rtl/fsy_regs.sv``
     - 807
     - ``events_q.polar_ded || events_q.fifo_ded || events_q.spy_ded || events_q.scrub_ded;``
     - ``events_q.polar_ded && events_q.fifo_ded || events_q.spy_ded || events_q.scrub_ded;``
     - ``test_polar_cases::test_polar_p5_ded_last_track``
     - killed
   * - M91
     - scrub_spy
     - ``rtl/fsy_scrubber.sv``
     - 115
     - ``waiting_q <= 1'b0;``
     - ``waiting_q <= 1'b1;``
     - ``test_scrub``
     - killed
   * - M92
     - scrub_spy
     - ``rtl/fsy_scrubber.sv``
     - 88
     - ``store == STORE_COEF ? COEF_ROWS : POLAR_ROWS;``
     - ``store != STORE_COEF ? COEF_ROWS : POLAR_ROWS;``
     - ``test_scrub``
     - equivalent
   * - M93
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 380
     - ``unjudged_q[summary_slot_i] <= 1'b0;``
     - ``unjudged_q[summary_slot_i] <= 1'b1;``
     - ``test_spy``
     - killed
   * - M94
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 341
     - ``product_sec_q <= coef_valid && |coef_single;``
     - ``product_sec_q <= coef_valid || |coef_single;``
     - ``test_frames::test_random_frames``
     - killed
   * - M95
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 338
     - ``product_sec_q <= 1'b0;``
     - ``product_sec_q <= 1'b1;``
     - ``test_tracks``
     - killed
   * - M96
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 245
     - ``digits[d].negative = group[2] && !(group[1] && group[0]);``
     - ``digits[d].negative = group[2] || !(group[1] && group[0]);``
     - ``test_tracks``
     - killed
   * - M97
     - fitter
     - ``rtl/fsy_track_fitter.sv``
     - 283
     - ``result.carry_word = ((first & second) | (first & third) | (second & third)) << 1;``
     - ``result.carry_word = ((first | second) | (first & third) | (second & third)) << 1;``
     - ``test_tracks``
     - killed
   * - M98
     - calo_rx
     - ``rtl/fsy_calo_rx.sv``
     - 422
     - ``buffer_valid_q <= '0;``
     - ``buffer_valid_q <= 1;``
     - ``calo_rx``
     - killed
   * - M99
     - calo_rx
     - ``rtl/fsy_calo_rx.sv``
     - 520
     - ``absent_q <= 1'b0;``
     - ``absent_q <= 1'b1;``
     - ``calo_rx``
     - killed
   * - M100
     - calo_rx
     - ``rtl/fsy_calo_rx.sv``
     - 220
     - ``assign cadence_error = trailer_seen_q && gap_q < GAP_W'(CADENCE_MIN);``
     - ``assign cadence_error = trailer_seen_q || gap_q < GAP_W'(CADENCE_MIN);``
     - ``calo_rx``
     - killed
   * - M101
     - calo_rx
     - ``rtl/fsy_calo_rx.sv``
     - 256
     - ``beat_d = beat_q + BEAT_IDX_W'(1);``
     - ``beat_d = beat_q - BEAT_IDX_W'(1);``
     - ``calo_rx``
     - killed
   * - M102
     - calo_match
     - ``rtl/fsy_predict_table.sv``
     - 58
     - ``bus_active_q <= 1'b1;``
     - ``bus_active_q <= 1'b0;``
     - ``calo_match``
     - killed
   * - M103
     - calo_match
     - ``rtl/fsy_calo_match.sv``
     - 479
     - ``assign bank_busy[b] = |(in_use_q & (b == 1 ? slot_bank_q : ~slot_bank_q));``
     - ``assign bank_busy[b] = |(in_use_q | (b == 1 ? slot_bank_q : ~slot_bank_q));``
     - ``calo_match``
     - killed
   * - M104
     - calo_match
     - ``rtl/fsy_calo_match.sv``
     - 184
     - ``bin = MOMENTUM_BIN_W'(MOMENTUM_BINS - 1);``
     - ``bin = MOMENTUM_BIN_W'(MOMENTUM_BINS + 1);``
     - ``calo_match``
     - killed
   * - M105
     - calo_match
     - ``rtl/fsy_calo_match.sv``
     - 257
     - ``cluster_term = ~DIFF_W'($signed(cluster_code));``
     - ``cluster_term = DIFF_W'($signed(cluster_code));``
     - ``calo_match``
     - killed
   * - M106
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 437
     - ``end else if (match_place) begin``
     - ``end else if (!(match_place)) begin``
     - ``test_record_fmt_unit``
     - killed
   * - M107
     - record_fmt
     - ``rtl/fsy_record_fmt.sv``
     - 567
     - ``calo_result_i.index[track_place] != '0;``
     - ``calo_result_i.index[track_place] == '0;``
     - ``test_record_fmt_unit``
     - killed
   * - M109
     - regs
     - ``rtl/fsy_regs.sv``
     - 846
     - ``irq_events[IRQ_CADENCE] = events_q.lane_cadence != '0 || events_q.calo_cadence;``
     - ``irq_events[IRQ_CADENCE] = events_q.lane_cadence != '0 && events_q.calo_cadence;``
     - ``test_regs::test_cluster_lane_causes``
     - killed
   * - M110
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 626
     - ``end else if (cluster_write) begin``
     - ``end else if (!(cluster_write)) begin``
     - ``test_calo_basic``
     - killed
   * - M111
     - scrub_spy
     - ``rtl/fsy_spy.sv``
     - 530
     - ``cluster_row_q   <= cluster_row_q + 1'b1;``
     - ``cluster_row_q   <= cluster_row_q - 1'b1;``
     - ``test_calo_basic``
     - killed
   * - M112
     - axil_slave
     - ``rtl/fsy_axil_slave.sv``
     - 146
     - ``ar_held_q <= 1'b0;``
     - ``ar_held_q <= 1'b1;``
     - ``test_axil::test_axil_read_beside_held_write``
     - killed
   * - M113
     - axil_slave
     - ``rtl/fsy_axil_slave.sv``
     - 92
     - ``assign r_take = rvalid_q && s_axil_rready_i;``
     - ``assign r_take = rvalid_q || s_axil_rready_i;``
     - ``test_axil::test_axil_read_beside_held_write``
     - killed
   * - M114
     - axil_slave
     - ``rtl/fsy_axil_slave.sv``
     - 121
     - ``write_req_q <= (aw_take || aw_held_q) && (w_take || w_held_q) && !(aw_held_q && w_held_q);``
     - ``write_req_q <= (aw_take && aw_held_q) && (w_take || w_held_q) && !(aw_held_q && w_held_q);``
     - ``test_axil::test_axil_read_beside_held_write``
     - killed
   * - M115
     - regs_channels
     - ``rtl/fsy_regs.sv``
     - 408
     - ``register_write_q <= 1'b0;``
     - ``register_write_q <= 1'b1;``
     - ``test_axil::test_axil_read_beside_held_write``
     - killed
   * - M116
     - regs_channels
     - ``rtl/fsy_regs.sv``
     - 768
     - ``window_rsp_valid_q <= 1'b1;``
     - ``window_rsp_valid_q <= 1'b0;``
     - ``test_axil::test_axil_read_beside_held_write``
     - killed
   * - M117
     - regs_channels
     - ``rtl/fsy_regs.sv``
     - 422
     - ``spy_arm_q <= register_write && write_addr_i == REG_CTRL && write_wdata_i[CTRL_SPY_ARM];``
     - ``spy_arm_q <= register_write || write_addr_i == REG_CTRL && write_wdata_i[CTRL_SPY_ARM];``
     - ``test_axil::test_axil_read_beside_register_write``
     - killed
   * - M118
     - regs_channels
     - ``rtl/fsy_regs.sv``
     - 419
     - ``counter_clear_q <= register_write && write_addr_i == REG_CTRL &&``
     - ``counter_clear_q <= register_write || write_addr_i == REG_CTRL &&``
     - ``test_axil::test_axil_random_traffic``
     - killed
   * - M119
     - lane_rx_place
     - ``rtl/fsy_lane_rx.sv``
     - 296
     - ``placed_q <= 1'b0;``
     - ``placed_q <= 1'b1;``
     - ``test_lane_timing::test_lane_timing``
     - killed
   * - M120
     - lane_rx_place
     - ``rtl/fsy_lane_rx.sv``
     - 216
     - ``end else if (timeout || overrun) begin``
     - ``end else if (timeout && overrun) begin``
     - ``test_lane_timing::test_lane_timing``
     - killed
   * - M121
     - lane_rx_place
     - ``rtl/fsy_lane_rx.sv``
     - 256
     - ``write_d.we = data_beat && (placed_q || place) && !overrun;``
     - ``write_d.we = data_beat && (placed_q && place) && !overrun;``
     - ``test_lane_timing::test_lane_timing``
     - killed
   * - M122
     - lane_rx_place
     - ``rtl/fsy_lane_rx.sv``
     - 173
     - ``assign place = data_beat && beat_q == '0 && buffer_spare && !overrun;``
     - ``assign place = data_beat || beat_q == '0 && buffer_spare && !overrun;``
     - ``test_lane_timing::test_lane_timing``
     - killed
   * - M123
     - share_late
     - ``rtl/fsy_share_rx.sv``
     - 340
     - ``if (deadline_q) begin``
     - ``if (!(deadline_q)) begin``
     - ``test_share_cases::test_share_late_frames``
     - killed

Rows that are not killed
------------------------

A run of all thirty rows took 209 seconds with six rows at a time on the 8-core development machine
(``make mutants MUTANT_JOBS=6``). After the drift-time draw every row of the table was run again on a busy
machine, in three runs of at most three rows at a time that took 1,509 CPU seconds in all. Each drift-time row
was then run once more with the one test case that it names. Of the 42 rows, 40 are killed and two (M14 and
M40) are proved equivalent. The figures of the rows drawn for segment sharing are given below.

Row M26 left the table when its line in ``fsy_fifo_store.sv`` (``assign append_pop = new_direct || new_stage;``)
was rewritten, and row M31 was drawn for the same unit in its place. Row M31 left in turn when the second write
staging place, which it mutated, was removed as unreachable, and row M32 was drawn in its place.

Three rows were first not killed and are now killed by tests added for them. M17 (a scrub active out of reset)
left the linker bench waiting without a bound, so the bench's waits now have cycle bounds and a watchdog. M21
and M22 (a wrong frame summary on error-free frames) showed that no test read the error log after clean
traffic, so ``test_frames`` now checks the counters, the interrupt causes and every log entry against the
model.

Four drift-time rows survived ``test_drift_cases``. M42 stops every read of the spy hits window, which no
drift-time case makes, and ``test_spy::test_spy_request`` fails on its watchdog while it waits for one. M34
lets the shift table take a request outside its window, and M43 lets the lane buffers take T from an idle
event. Neither shows at the top level, because the registers forward only mapped window addresses and the
receiver's idle events repeat the buffer and T of its current frame. Each is killed by a test of its own unit
that sends only what the port tables allow. ``test_drift_mutants`` (toplevel ``fsy_shift_table``) reads and
writes just below and above the window, and ``test_drift_mutants_lanes`` (toplevel ``fsy_lane_buffers``) sends
idle events of all zeros. M40 is proved equivalent below.

Row M36 left the table when the linker's window test was rewritten for the halo candidates, which removed
its line (``outer_index |= INDEX_W'(j) & {INDEX_W{outer_pick[j]}};``).

Of the rows drawn for segment sharing, M57 survived ``test_share_cases``. It drops a frame's halo row in the
spy when the halo arrives while the spy still writes another frame's rows, which happens only for frames
released on the 24-cycle floor. ``test_share_latency::test_share_spy_halo_on_floor`` freezes such frames and
kills it. Rows M33, M49 and M53 change only signals that an assertion reads: the written marks of the
refinement's ``ReadBeforeWrite``, ``lists_in_use`` of the linker's ``StartWhileListsRead`` and the seen marks of
the formatter's ``HaloBeforeFit``. M33 was killed by its assertion until the window tests moved to the halo
deadline, since then no read of the corrections comes early enough to meet the mutated marks.
``test_drift_refine_unit::test_corrections_at_done`` drives the refinement unit alone and reads every
correction from the cycle of its done, which the architecture guide allows, and the mutated marks fail the
assertion there. Likewise ``test_record_fmt_unit::test_halo_then_fit_next_cycle`` drives the formatter
alone and gives a frame's fitter done in the cycle right after its halo strobe, which its port contract allows,
and the mutated marks of M53 fail ``HaloBeforeFit``. Rows M49 and M54 are waived, the two that the rules allow:

* M49 weakens the condition under which the linker's assertion refuses a new frame while the compactor's lists
  are still read. The mutated signal feeds only that assertion, so synthesis drops it with the assertion and no
  output of the design can change. The equivalence proof (``scripts/mutants.py equiv M49``) was started, but
  partitioning the linker alone ran for 55 minutes without ending before its time limit stopped it, so the row is waived
  rather than proved.
* M54 sets a frame's halo complete bits at its release instead of clearing them. Every frame's halo strobe
  writes them before its fitter is done, which the formatter asserts (``HaloBeforeFit``), so the value set at
  the release never reaches a record.

Of rows M64 to M67, M65 survived ``test_share_cases``. It lets a buffer whose number equals the deadline
strobe's frame choose where a packet goes outside a deadline's cycle. Between deadlines no buffer holds that
number, because such a packet is late, except after reset and before the first deadline, while the strobe's
frame is still the reset value 0. ``test_share_cases::test_share_full_before_first_deadline`` fills both
buffers there with a packet numbered 0 among them and kills the row. The share unit's eight rows were run
again with ``make mutants UNITS=share`` and all are killed, in 137 seconds with four rows at a time. That run
used the other units as they were before the latency of 155 cycles, since the top-level tests do not pass
against that schedule until the units that implement it are in.

Rows M33, M38 and M41 change no record in the tests that they name. They are killed by an assertion of their
unit (``ReadBeforeWrite``, ``OffsetsInRange`` and ``EntriesWithHits``), which the simulator reports as a
failure of the run.

Of the rows drawn for the queued window, M60 and M61 changed only signals that the aligner's
``ThirdWindowWhileQueued`` assertion read, and M61 was first killed by
``test_share_latency::test_share_queued_window_crc``. That assertion flagged a window that would open beside a
queued one, which the specification now allows (Sector frame assembly, Queued window), so the assertion and
the signals that only it read were removed, and both rows left the table with their lines. M62 sets a queued arm out of reset and is killed by the spy's ``QueuedCommandsEmpty``. M63 never
lets an arm become due, which ``test_share_latency`` does not see because it only requests, and
``test_spy::test_spy_rearm_after_close`` is named for it.

Of rows M68 to M82, M69 and M80 survived their first run. M69 sets the hit window's kept valid bit at reset.
The kept number resets to 0, so only a frame numbered 0 released first after a reset can pair with a stale
kept frame, and no test released one. ``hit_window::test_frame_zero_after_reset`` releases frame 0 in
two-frame mode first after the power-up reset, and again after a reset that follows frame 0xFFFFFFFF, and
kills the row. M81 takes the slot of the spy's hit copy in every cycle but the release, so the rows can go to
another frame's slot, and ``test_window_cases::test_window_spy_union`` finds the frozen rows wrong. M82 starts
the spy's hit copy out of reset and is killed by the spy's ``CopyInTime`` assertion in the first window test.

M80 survived its first run. It writes the send unit's lane-OK bits of the hit window's slot in every cycle
but the start, instead of at the start only. The hit window holds its slot and lane-OK outputs from one start
to the next, so the frame's bits are written one cycle after the start with the same value, which no output
of the block shows. The send unit now asserts that it stores a frame's lane-OK bits in the cycle of the hit
window's start (``LaneOkAtStart``), which the row breaks at the first start of
``test_window_cases::test_window_share_lane_ok``, and ``make mutants UNITS="share aligner"`` then killed it
with the rest of the share unit's rows.

After that draw every row of the table was run once with ``make mutants MUTANT_JOBS=3`` on a busy machine.
The 79 rows took 1,685 seconds (2,263 CPU seconds). Of them 74 are killed, M14 and M40 are proved equivalent,
M49 and M54 are waived and M80 survived, so that run failed. The tests of M33 and M53 had first failed on the
unchanged RTL, because the frame control now carries the window control and the union flag, and their field
places were moved before the run. After M60 and M61 left the table and the send unit gained
``LaneOkAtStart``, the share and aligner rows were run again, and the whole table's result is the one of the
CI run that the README gives.

Of rows M83 to M93, every row is killed by the test that it names except M92, which changes no netlist and
is proved equivalent (analysis below). Rows M01 to M93 now number 88. Of them 83 are killed, three (M14, M40
and M92) are proved equivalent and two (M49 and M54) are waived.

Row M20 left the table when the fitter's products became carry-save words, which removed its line
(``partial_q[c][1] <= acc_t'(product_q[c][2]) + acc_t'(product_q[c][3]);``). Rows M19, M37 and M38 keep their
lines and are still killed.

Of rows M94 to M97, M94 and M95 survived ``test_tracks``. M94 sets the fitter's corrected-error bit on every
read. That bit reaches only the frame summary, the error log and the interrupt, which ``test_tracks`` does not
read, so the row names ``test_frames::test_random_frames``, which compares the log entries and the interrupt
causes with the model and kills it. M95 sets the multiply stage's corrected-error bit at reset. No read is in
the fitter's stages then, so the bit never reaches a frame's flags and no output can change. Its eqy proof
(``scripts/mutants.py equiv M95``) cannot succeed, because it compares that register on its own and the two
sides reset it to different values, and the register's partition gave a counterexample. The fitter now
asserts that each stage's error bits are set only beside a read (``ErrorsWithReads``), which the row breaks in
the first cycle after reset, so ``test_tracks`` kills it. The fitter's rows were then run again with
``scripts/mutants.py run --units fitter`` and its seven rows are killed, in 127 seconds with three rows at a
time on a busy machine.

Row M50 left the table when the linker's candidate offsets came to be formed from the inner segment beside the
picks, which removed its line (``middle_phi |= candidate_phi[MIDDLE][c] & {PHI_W{middle_pick[e][c]}};``).
Without M20 and M50, rows M01 to M93 number 86, and with M94 to M97 the table holds 90 rows. Of them 85 are
killed, three are proved equivalent and two are waived (``make mutants``).

Of rows M98 to M109, ten were killed by the tests that they name in their first run (``make mutants
UNITS=calo_rx,calo_match,record_fmt,regs``), and M99 and M109 survived. Rows M103 and M107 change only
signals that an assertion reads, the busy banks of the prediction table's ``WriteBusyBank`` and the stray index
marks of the formatter's ``CaloIndexMatched``. Both assertions fail at the first table write or matching
result of their bench, so the rows are killed although synthesis would drop their lines.

M99 sets the cluster receiver's absent event at reset. The event shows only until the first edge out of reset,
but the sector counters take it at that edge, so CALO_ABSENT reads 1 after a reset with no frame, and the top
level's ``calo_ignored_in_reset`` assertion fails. The receiver's bench sampled the outputs only after that
edge. Each of its tests now checks that the receiver shows no copy, lock or event before the first
edge out of reset, and ``calo_rx`` kills the row.

M109 raises cause 10 only when a hit lane and the cluster lane break the cadence together. A hit lane frame of
the large build is 26 beats long, so there only the cluster lane can break it, and no test of ``test_regs``
drove the cluster lane. ``test_regs::test_cluster_lane_causes`` sends ten clean frames with the matching off
and cluster frames that hold one cadence break and one sequence jump, and compares IRQ_STATUS and the cluster
lane's counters with the model. It kills the row.

The spy's rows M110 and M111 were run with ``make mutants UNITS=scrub_spy`` and both are killed by
``test_calo_basic``. M110 shifts the kept clusters in every cycle but a row write, which the spy's
``ClusterRowsOfCopy`` assertion finds at the first cluster row, and M111 steps the cluster rows downwards, so
that the frozen rows of ``test_calo_basic::test_calo_basic_spy`` differ from the model's.

Row M28 left the table when cause 10 came to take the cluster lane's cadence errors, which changed its line
(``irq_events[IRQ_CADENCE] = events_q.lane_cadence != '0;``). Row M109 is drawn on the new line. Without M28,
rows M01 to M97 number 89, and with M98 to M111 the table holds 103 rows. Of them 98 are killed, three are
proved equivalent and two are waived.

Every row of the table was then run once with ``make mutants MUTANT_JOBS=4`` on the RTL of release 1.5, on a
busy machine. The 103 rows took 1,034 seconds (1,873 CPU seconds), and each test named in the table passed on
the unchanged copy. Of the rows, 98 are killed, M14, M40 and M92 are proved equivalent and M49 and M54 are
waived, so no earlier row regressed.

Row M44 left the table when the lane receiver came to take a frame's buffer at its first hit beat, which
changed its line (``write_d.we = data_beat && !overrun_judged;``). The receiver's rows M01 and M02 and the
lane buffers' row M43 were run again with ``make mutants UNITS=lane_rx,lanes`` and all three are killed.
Rows M27 and M108 left the table with their lines. M27 (``end else if (req_valid_o) begin``) tracked the
slave's single request to the register file, which gave way to one request path a channel, and M108
(``irq_events[IRQ_SEQUENCE] = summary_valid_q && (summary_q.lane_seq || summary_q.restart) ||``) changed when
cause 9 came to be raised as each lane sequence error is counted. The table now holds 100 rows.

Of rows M112 to M122, ten were killed by the test cases that they name in their first run (``make mutants
UNITS=axil_slave,regs_channels,lane_rx_place``), and M119 survived. M115 and M118 are killed by assertions of
the register file. M115 sets the staged register write at reset, which fails ``WriteEffectAnswered`` in the
first cycle after reset. M118 clears the counters on every register write, which fails ``ClearAnswered`` at a
refused CTRL write with its clear bit set. No case of ``test_axil`` reads a counter after lane traffic, so the
clearing itself is not seen there.

M119 sets the lane receiver's ``placed_q`` at reset. Every reader of that flag is gated by the receive state,
so the reset value never reached an output, and ``scripts/mutants.py equiv M119`` could not prove it (362 of
363 partitions, the flag's own failing on its two reset values, as for M95). The receiver now clears the flag
when its frame ends and asserts ``PlacedOnlyReceiving``, which fails in the first cycle after reset under
M119, so the row is killed (``make mutants UNITS=lane_rx_place``, all four rows killed). The table now holds
111 rows.

Row M123 was not drawn. It is a fault that no other test of the regression kills, written into the table with
the test that kills it. It inverts the condition under which the share receive port keeps the numbers of its
last two deadlines, so that the port copies the deadline's held frame number in every other cycle. Both
kept numbers then become that deadline's, so a packet for the frame released before it that arrives from
four cycles after the deadline up to the next deadline is counted good and stored instead of late. For a
packet arriving two cycles after a deadline neither kept number is yet the new one, so a frame's own packet
arriving at K + 2 is counted good as well. No other test drives either packet.
``test_share_cases::test_share_late_frames`` drives own packets from K + 1 to K + 8 and, between each pair
of deadlines, a packet for the frame before the earlier one, and compares the share counters with the
model. ``make mutants UNITS=share_late`` kills the row on the large build, where the lower port counts 23
good packets too many and 23 late too few, the upper port 26 of each, and the two ports count 15 and 18
replacements where the model has none. The same test fails with the same counts on the small build with the
row applied to a copy. The table holds 112 rows.

.. list-table::
   :header-rows: 1

   * - ID
     - Result
     - Analysis
   * - M14
     - equivalent
     - The row changes the saturation test of a region count from ``>`` to
       ``>=``. At a total of exactly ``REGION_COUNT_MAX`` both arms of the
       choice give ``REGION_COUNT_MAX``, so the output never changes. You
       check the proof with ``scripts/mutants.py equiv M14``, which runs eqy
       on ``fsy_compactor`` before and after the change. It proves all 2,715
       partitions equal in about 30 minutes with four jobs.
   * - M40
     - equivalent
     - The row widens the carry into the upper 28 bits of a counter to 36
       bits before the add. The sum is still assigned to the 28-bit
       ``high_sum``, and the low 28 bits of a sum depend only on the low 28
       bits of its operands, so the counter takes the same value. You check
       the proof with ``scripts/mutants.py equiv M40``, which runs eqy on
       ``fsy_counters``. It proves all 621 partitions equal in 11 minutes
       with five jobs on a busy machine.
   * - M92
     - equivalent
     - The row turns the store test in the scrubber's choice of row count
       from ``==`` to ``!=``. The road store still takes ``ROAD_ROWS`` from
       the first test, and the coefficient and refinement stores swap
       ``COEF_ROWS`` and ``POLAR_ROWS``. Both are 2,048 in both builds (two
       banks of 1,024 classes, and two banks of 32 by 32 table words), so
       every store's row counter wraps at the same row and the netlist does
       not change. You check the proof with ``scripts/mutants.py equiv
       M92``, which runs eqy on ``fsy_scrubber``. It proves all 263
       partitions equal in about 4 minutes with four jobs.
