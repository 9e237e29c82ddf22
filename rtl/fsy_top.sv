// Forsythia-TF sector track trigger

`include "fsy_assert.svh"

module fsy_top
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [LANES-1:0]                lane_valid_i,
    input logic [LANES-1:0][BEAT_BITS-1:0] lane_data_i,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [BEAT_BITS-1:0] m_axis_tdata_o,
    output logic [  TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    output logic irq_o,

    output logic                 share_lower_valid_o,
    output logic [BEAT_BITS-1:0] share_lower_data_o,
    output logic                 share_upper_valid_o,
    output logic [BEAT_BITS-1:0] share_upper_data_o,
    input  logic                 share_lower_valid_i,
    input  logic [BEAT_BITS-1:0] share_lower_data_i,
    input  logic                 share_upper_valid_i,
    input  logic [BEAT_BITS-1:0] share_upper_data_i,

    input logic                 calo_valid_i,
    input logic [BEAT_BITS-1:0] calo_data_i
);

  // Reset synchronizer
  logic rst_n;

  fsy_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Cycle counter
  logic [TIME_W-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Register outputs used across the pipeline
  cfg_t cfg;
  calo_cfg_t calo_cfg;
  logic time_enable;
  logic [5:0] lane_timeout;
  logic table_bank_next;
  logic mask_bank_next;

  // Lane receivers
  lane_write_t [LANES-1:0] lane_write;
  lane_event_t [LANES-1:0] lane_event;
  lane_state_t [LANES-1:0] lane_state;
  logic [LANES-1:0][LANE_BUFFERS-1:0] buffer_taken;
  logic [LANES-1:0][LANE_BUFFERS-1:0] buffer_free;
  logic [LANES-1:0] lane_locked;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fsy_lane_rx #(
        .LANE(lane)
    ) u_lane_rx (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .valid_i       (lane_valid_i[lane]),
        .data_i        (lane_data_i[lane]),
        .now_i         (now_q),
        .timeout_i     (lane_timeout),
        .time_enable_i (time_enable),
        .buffer_taken_i(buffer_taken[lane]),
        .buffer_free_i (buffer_free[lane]),
        .write_o       (lane_write[lane]),
        .event_o       (lane_event[lane]),
        .state_o       (lane_state[lane])
    );

    assign lane_locked[lane] = lane_state[lane].locked;
  end

  // Aligner
  logic window_close;
  logic window_handover;
  logic release_pulse;
  frame_ctl_t release_ctl;
  calo_cfg_t release_calo;
  frame_info_t release_info;
  sl_plane_t [LANES-1:0] raw_frame;
  entry_list_t [LANES-1:0] raw_entries;
  logic [LANES-1:0] lane_late;
  logic [LANES-1:0] lane_skewed;
  logic [LANES-1:0] lane_misaligned;
  logic frame_discarded;

  fsy_aligner u_aligner (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .now_i         (now_q),
      .lane_write_i  (lane_write),
      .lane_event_i  (lane_event),
      .lane_state_i  (lane_state),
      .buffer_taken_o(buffer_taken),
      .buffer_free_o (buffer_free),
      .cfg_i         (cfg),
      .calo_cfg_i    (calo_cfg),
      .table_bank_i  (table_bank_next),
      .mask_bank_i   (mask_bank_next),
      .close_o       (window_close),
      .handover_o    (window_handover),
      .release_o     (release_pulse),
      .ctl_o         (release_ctl),
      .calo_cfg_o    (release_calo),
      .info_o        (release_info),
      .raw_o         (raw_frame),
      .entries_o     (raw_entries),
      .late_o        (lane_late),
      .skewed_o      (lane_skewed),
      .misaligned_o  (lane_misaligned),
      .discarded_o   (frame_discarded)
  );

  // Two-frame hit window
  logic window_start;
  frame_ctl_t window_ctl;
  sl_plane_t [LANES-1:0] window_raw;
  logic [LANES-1:0] window_lane_ok;
  logic union_formed;
  logic union_missed;

  fsy_hit_window u_hit_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .release_i  (release_pulse),
      .ctl_i      (release_ctl),
      .info_i     (release_info),
      .raw_i      (raw_frame),
      .discarded_i(frame_discarded),
      .start_o    (window_start),
      .ctl_o      (window_ctl),
      .raw_o      (window_raw),
      .lane_ok_o  (window_lane_ok),
      .union_o    (union_formed),
      .miss_o     (union_missed)
  );

  // Wire mask and noise filter
  cfg_req_t mask_req;
  cfg_rsp_t mask_rsp;
  logic mask_done;
  frame_ctl_t mask_ctl;
  sl_plane_t [SUPERLAYERS-1:0] masked_hits;
  sl_plane_t [SUPERLAYERS-1:0] masked_dead;

  fsy_wire_mask u_wire_mask (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .start_i  (window_start),
      .ctl_i    (window_ctl),
      .raw_i    (window_raw),
      .cfg_req_i(mask_req),
      .cfg_rsp_o(mask_rsp),
      .done_o   (mask_done),
      .ctl_o    (mask_ctl),
      .hits_o   (masked_hits),
      .dead_o   (masked_dead)
  );

  logic filter_done;
  frame_ctl_t filter_ctl;
  sl_plane_t [SUPERLAYERS-1:0] filtered_hits;
  sl_plane_t [SUPERLAYERS-1:0] filtered_dead;

  fsy_noise_filter u_noise_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .start_i(mask_done),
      .ctl_i  (mask_ctl),
      .hits_i (masked_hits),
      .dead_i (masked_dead),
      .done_o (filter_done),
      .ctl_o  (filter_ctl),
      .hits_o (filtered_hits),
      .dead_o (filtered_dead)
  );

  // Shift table
  cfg_req_t shift_req;
  cfg_rsp_t shift_rsp;
  shift_table_t [1:0] shift_table;
  nominal_table_t [1:0] nominal_table;
  distance_table_t [1:0] distance_table;

  fsy_shift_table u_shift_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .cfg_req_i (shift_req),
      .cfg_rsp_o (shift_rsp),
      .table_o   (shift_table),
      .nominal_o (nominal_table),
      .distance_o(distance_table)
  );

  // Segment finders and suppressors
  logic [SUPERLAYERS-1:0] pattern_valid;
  logic [SUPERLAYERS-1:0][SLOPE_W-1:0] pattern_index;
  logic [SUPERLAYERS-1:0] pattern_last;
  pattern_cell_t [SUPERLAYERS-1:0][WIRES-1:0] pattern_cells;
  frame_ctl_t [SUPERLAYERS-1:0] finder_ctl;
  logic [SUPERLAYERS-1:0] seg_done;
  frame_ctl_t [SUPERLAYERS-1:0] seg_ctl;
  seg_cell_t [SUPERLAYERS-1:0][WIRES-1:0] seg_cells;
  logic [SUPERLAYERS-1:0][6:0] seg_count;
  logic [SUPERLAYERS-1:0][WIRES-1:0] seg_bitmap;

  for (genvar sl = 0; sl < SUPERLAYERS; sl++) begin : g_superlayer
    fsy_seg_finder u_seg_finder (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .start_i        (filter_done),
        .ctl_i          (filter_ctl),
        .hits_i         (filtered_hits[sl]),
        .dead_i         (filtered_dead[sl]),
        .table_i        (shift_table),
        .pattern_valid_o(pattern_valid[sl]),
        .pattern_index_o(pattern_index[sl]),
        .pattern_last_o (pattern_last[sl]),
        .pattern_o      (pattern_cells[sl]),
        .ctl_o          (finder_ctl[sl])
    );

    fsy_suppressor #(
        .SUPERLAYER(sl)
    ) u_suppressor (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .pattern_valid_i(pattern_valid[sl]),
        .pattern_index_i(pattern_index[sl]),
        .pattern_last_i (pattern_last[sl]),
        .pattern_i      (pattern_cells[sl]),
        .ctl_i          (finder_ctl[sl]),
        .done_o         (seg_done[sl]),
        .ctl_o          (seg_ctl[sl]),
        .seg_o          (seg_cells[sl]),
        .count_o        (seg_count[sl])
    );

    for (genvar position = 0; position < WIRES; position++) begin : g_bitmap
      assign seg_bitmap[sl][position] = seg_cells[sl][position].valid;
    end
  end

  // Region pairers
  logic [REGIONS-1:0] pair_done;
  frame_ctl_t [REGIONS-1:0] pair_ctl;
  rseg_cell_t [REGIONS-1:0][WIRES-1:0] region_cells;

  for (genvar region = 0; region < REGIONS; region++) begin : g_region
    fsy_region_pairer #(
        .REGION(region)
    ) u_region_pairer (
        .clk_i   (clk_i),
        .rst_ni  (rst_n),
        .start_i (seg_done[2*region]),
        .ctl_i   (seg_ctl[2*region]),
        .axial_i (seg_cells[2*region]),
        .stereo_i(seg_cells[2*region+1]),
        .done_o  (pair_done[region]),
        .ctl_o   (pair_ctl[region]),
        .rseg_o  (region_cells[region])
    );
  end

  // Compactor
  logic list_done;
  frame_ctl_t list_ctl;
  rseg_list_t [REGIONS-1:0] region_lists;
  region_flags_t region_flags;

  fsy_compactor u_compactor (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .start_i(pair_done[0]),
      .ctl_i  (pair_ctl[0]),
      .rseg_i (region_cells),
      .done_o (list_done),
      .ctl_o  (list_ctl),
      .list_o (region_lists),
      .flags_o(region_flags)
  );

  // Drift-time refinement
  logic refine_done;
  frame_ctl_t refine_ctl;
  logic corr_read;
  logic [SLOT_W-1:0] corr_slot;
  logic [REGIONS-1:0][SEG_INDEX_W-1:0] corr_index;
  rseg_corr_t [REGIONS-1:0] corr;

  fsy_drift_refine u_drift_refine (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .release_i    (release_pulse),
      .release_ctl_i(release_ctl),
      .entries_i    (raw_entries),
      .list_done_i  (list_done),
      .list_ctl_i   (list_ctl),
      .list_i       (region_lists),
      .shift_i      (shift_table),
      .nominal_i    (nominal_table),
      .distance_i   (distance_table),
      .done_o       (refine_done),
      .ctl_o        (refine_ctl),
      .corr_read_i  (corr_read),
      .corr_slot_i  (corr_slot),
      .corr_index_i (corr_index),
      .corr_o       (corr)
  );

  // Segment sharing
  logic share_deadline;
  frame_ctl_t share_deadline_ctl;
  logic [FRAME_W-1:0] share_deadline_frame;
  logic [EDGES-1:0] share_valid_in;
  logic [EDGES-1:0][BEAT_BITS-1:0] share_data_in;
  logic [EDGES-1:0] halo_valid;
  frame_ctl_t [EDGES-1:0] halo_ctl;
  halo_pair_t halo;
  share_events_t [EDGES-1:0] share_events;

  // Take the cells next to each edge from the middle and outer pairers
  function automatic int unsigned band_wire(input int unsigned edge_index,
                                            input int unsigned index);
    return edge_index == EDGE_LOWER ? index : WIRES - 2 * BAND + index;
  endfunction

  band_cells_t band_cells;

  always_comb begin
    for (int unsigned r = 0; r < BAND_REGIONS; r++) begin
      for (int unsigned e = 0; e < EDGES; e++) begin
        for (int unsigned c = 0; c < 2 * BAND; c++) begin
          band_cells[r][e][c].valid = region_cells[r+1][band_wire(e, c)].valid;
          band_cells[r][e][c].phi   = region_cells[r+1][band_wire(e, c)].phi;
        end
      end
    end
  end

  fsy_share_tx u_share_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .release_i       (release_pulse),
      .release_ctl_i   (release_ctl),
      .release_info_i  (release_info),
      .window_start_i  (window_start),
      .window_ctl_i    (window_ctl),
      .lane_ok_i       (window_lane_ok),
      .pair_done_i     (pair_done[0]),
      .pair_ctl_i      (pair_ctl[0]),
      .band_cells_i    (band_cells),
      .lower_valid_o   (share_lower_valid_o),
      .lower_data_o    (share_lower_data_o),
      .upper_valid_o   (share_upper_valid_o),
      .upper_data_o    (share_upper_data_o),
      .deadline_o      (share_deadline),
      .deadline_ctl_o  (share_deadline_ctl),
      .deadline_frame_o(share_deadline_frame)
  );

  assign share_valid_in[EDGE_LOWER] = share_lower_valid_i;
  assign share_valid_in[EDGE_UPPER] = share_upper_valid_i;
  assign share_data_in[EDGE_LOWER]  = share_lower_data_i;
  assign share_data_in[EDGE_UPPER]  = share_upper_data_i;

  for (genvar edge_index = 0; edge_index < EDGES; edge_index++) begin : g_share_rx
    fsy_share_rx #(
        .EDGE(edge_index)
    ) u_share_rx (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .valid_i         (share_valid_in[edge_index]),
        .data_i          (share_data_in[edge_index]),
        .deadline_i      (share_deadline),
        .deadline_ctl_i  (share_deadline_ctl),
        .deadline_frame_i(share_deadline_frame),
        .halo_valid_o    (halo_valid[edge_index]),
        .halo_ctl_o      (halo_ctl[edge_index]),
        .halo_o          (halo[edge_index]),
        .events_o        (share_events[edge_index])
    );
  end

  // Cluster lane
  logic clusters_valid;
  frame_ctl_t clusters_ctl;
  calo_frame_t clusters;
  logic calo_locked;
  logic calo_crc;
  logic calo_timeout;
  logic calo_seq;
  logic calo_cadence;
  logic calo_absent;
  logic calo_late;
  logic calo_replaced;

  fsy_calo_rx u_calo_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .valid_i         (calo_valid_i),
      .data_i          (calo_data_i),
      .now_i           (now_q),
      .timeout_i       (lane_timeout),
      .release_i       (release_pulse),
      .release_ctl_i   (release_ctl),
      .release_calo_i  (release_calo),
      .deadline_i      (share_deadline),
      .deadline_ctl_i  (share_deadline_ctl),
      .deadline_frame_i(share_deadline_frame),
      .clusters_valid_o(clusters_valid),
      .clusters_ctl_o  (clusters_ctl),
      .clusters_o      (clusters),
      .locked_o        (calo_locked),
      .crc_o           (calo_crc),
      .timeout_o       (calo_timeout),
      .seq_o           (calo_seq),
      .cadence_o       (calo_cadence),
      .absent_o        (calo_absent),
      .late_o          (calo_late),
      .replaced_o      (calo_replaced)
  );

  // Road linker
  cfg_req_t road_req;
  cfg_rsp_t road_rsp;
  scrub_req_t road_scrub_req;
  logic road_scrub_ready;
  scrub_rsp_t road_scrub_rsp;
  logic road_init_done;
  logic [3:0] road_sec;
  logic [3:0] road_ded;
  logic match_valid;
  match_t match;
  logic [$clog2(TRACK_CAP)-1:0] match_index;
  logic link_done;
  logic [3:0] link_repeats;
  frame_ctl_t link_ctl;
  link_flags_t link_flags;

  fsy_road_linker u_road_linker (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (list_done),
      .ctl_i         (list_ctl),
      .list_i        (region_lists),
      .refine_done_i (refine_done),
      .refine_ctl_i  (refine_ctl),
      .halo_valid_i  (halo_valid[EDGE_LOWER]),
      .halo_ctl_i    (halo_ctl[EDGE_LOWER]),
      .halo_i        (halo),
      .match_valid_o (match_valid),
      .match_o       (match),
      .match_index_o (match_index),
      .done_o        (link_done),
      .ctl_o         (link_ctl),
      .flags_o       (link_flags),
      .cfg_req_i     (road_req),
      .cfg_rsp_o     (road_rsp),
      .scrub_req_i   (road_scrub_req),
      .scrub_ready_o (road_scrub_ready),
      .scrub_rsp_o   (road_scrub_rsp),
      .init_done_o   (road_init_done),
      .sec_count_o   (road_sec),
      .ded_count_o   (road_ded),
      .repeat_count_o(link_repeats)
  );

  // Track fitter
  cfg_req_t coef_req;
  cfg_rsp_t coef_rsp;
  scrub_req_t coef_scrub_req;
  logic coef_scrub_ready;
  scrub_rsp_t coef_scrub_rsp;
  logic coef_init_done;
  logic [3:0] coef_sec;
  logic [3:0] coef_ded;
  logic track_valid;
  logic [$clog2(TRACK_CAP)-1:0] track_index;
  track_t track;
  frame_ctl_t track_ctl;
  logic fit_done;
  frame_ctl_t fit_ctl;
  fit_flags_t fit_flags;

  fsy_track_fitter u_track_fitter (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .match_valid_i(match_valid),
      .match_i      (match),
      .match_index_i(match_index),
      .link_done_i  (link_done),
      .link_ctl_i   (link_ctl),
      .corr_read_o  (corr_read),
      .corr_slot_o  (corr_slot),
      .corr_index_o (corr_index),
      .corr_i       (corr),
      .track_valid_o(track_valid),
      .track_index_o(track_index),
      .track_o      (track),
      .track_ctl_o  (track_ctl),
      .done_o       (fit_done),
      .ctl_o        (fit_ctl),
      .flags_o      (fit_flags),
      .cfg_req_i    (coef_req),
      .cfg_rsp_o    (coef_rsp),
      .scrub_req_i  (coef_scrub_req),
      .scrub_ready_o(coef_scrub_ready),
      .scrub_rsp_o  (coef_scrub_rsp),
      .init_done_o  (coef_init_done),
      .sec_count_o  (coef_sec),
      .ded_count_o  (coef_ded)
  );

  // Polar-angle refinement
  cfg_req_t polar_req;
  cfg_rsp_t polar_rsp;
  scrub_req_t polar_scrub_req;
  logic polar_scrub_ready;
  scrub_rsp_t polar_scrub_rsp;
  logic polar_init_done;
  logic polar_sec;
  logic polar_ded;
  logic polar_track_valid;
  logic [$clog2(TRACK_CAP)-1:0] polar_track_index;
  track_t polar_track;
  frame_ctl_t polar_track_ctl;
  logic polar_done;
  frame_ctl_t polar_ctl;
  polar_flags_t polar_flags;

  fsy_polar_refine u_polar_refine (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .track_valid_i(track_valid),
      .track_index_i(track_index),
      .track_i      (track),
      .track_ctl_i  (track_ctl),
      .fit_done_i   (fit_done),
      .fit_ctl_i    (fit_ctl),
      .track_valid_o(polar_track_valid),
      .track_index_o(polar_track_index),
      .track_o      (polar_track),
      .track_ctl_o  (polar_track_ctl),
      .done_o       (polar_done),
      .ctl_o        (polar_ctl),
      .flags_o      (polar_flags),
      .cfg_req_i    (polar_req),
      .cfg_rsp_o    (polar_rsp),
      .scrub_req_i  (polar_scrub_req),
      .scrub_ready_o(polar_scrub_ready),
      .scrub_rsp_o  (polar_scrub_rsp),
      .init_done_o  (polar_init_done),
      .sec_o        (polar_sec),
      .ded_o        (polar_ded)
  );

  // Cluster matching
  cfg_req_t calo_req;
  cfg_rsp_t calo_rsp;
  logic calo_done;
  frame_ctl_t calo_ctl;
  calo_result_t calo_result;
  logic track_matched;

  fsy_calo_match u_calo_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clusters_valid_i(clusters_valid),
      .clusters_ctl_i  (clusters_ctl),
      .clusters_i      (clusters),
      .track_valid_i   (polar_track_valid),
      .track_index_i   (polar_track_index),
      .track_i         (polar_track),
      .track_ctl_i     (polar_track_ctl),
      .done_i          (polar_done),
      .ctl_i           (polar_ctl),
      .done_o          (calo_done),
      .ctl_o           (calo_ctl),
      .result_o        (calo_result),
      .matched_o       (track_matched),
      .cfg_req_i       (calo_req),
      .cfg_rsp_o       (calo_rsp)
  );

  // Record formatter
  logic beat_valid;
  beat_t beat;
  logic summary_valid;
  summary_t summary;
  logic [FRAME_W-1:0] summary_frame;
  logic [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_beats;
  logic [SLOT_W-1:0] summary_slot;
  logic late_frame;

  fsy_record_fmt u_record_fmt (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .now_i              (now_q),
      .release_i          (release_pulse),
      .ctl_i              (release_ctl),
      .info_i             (release_info),
      .seg_done_i         (seg_done[0]),
      .seg_ctl_i          (seg_ctl[0]),
      .seg_count_i        (seg_count),
      .region_done_i      (list_done),
      .region_ctl_i       (list_ctl),
      .region_flags_i     (region_flags),
      .halo_valid_i       (halo_valid[EDGE_LOWER]),
      .halo_ctl_i         (halo_ctl[EDGE_LOWER]),
      .halo_i             (halo),
      .link_done_i        (link_done),
      .link_ctl_i         (link_ctl),
      .link_flags_i       (link_flags),
      .track_valid_i      (track_valid),
      .track_index_i      (track_index),
      .track_i            (track),
      .track_ctl_i        (track_ctl),
      .fit_done_i         (fit_done),
      .fit_ctl_i          (fit_ctl),
      .fit_flags_i        (fit_flags),
      .polar_track_valid_i(polar_track_valid),
      .polar_track_index_i(polar_track_index),
      .polar_track_i      (polar_track),
      .polar_track_ctl_i  (polar_track_ctl),
      .polar_done_i       (polar_done),
      .polar_ctl_i        (polar_ctl),
      .polar_flags_i      (polar_flags),
      .calo_done_i        (calo_done),
      .calo_ctl_i         (calo_ctl),
      .calo_result_i      (calo_result),
      .beat_valid_o       (beat_valid),
      .beat_o             (beat),
      .summary_valid_o    (summary_valid),
      .summary_o          (summary),
      .summary_frame_o    (summary_frame),
      .status_o           (status_beats),
      .summary_slot_o     (summary_slot),
      .late_o             (late_frame)
  );

  // Output FIFO
  tuser_t tuser;
  logic [6:0] fifo_frames;
  logic fifo_dropped;
  logic fifo_merge;
  logic fifo_sec;
  logic fifo_ded;
  logic [$clog2(FIFO_BEATS)-1:0] fifo_ded_addr;
  logic frame_sent;
  logic track_sent;

  fsy_out_fifo u_out_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (m_axis_tlast_o),
      .frames_o       (fifo_frames),
      .dropped_o      (fifo_dropped),
      .merge_o        (fifo_merge),
      .sec_o          (fifo_sec),
      .ded_o          (fifo_ded),
      .ded_addr_o     (fifo_ded_addr),
      .frame_sent_o   (frame_sent),
      .track_sent_o   (track_sent)
  );

  assign m_axis_tuser_o = tuser;

  // Scrubber
  logic scrub_enable;
  logic [7:0] scrub_interval;
  logic scrub_sec;
  logic scrub_ded;
  logic scrub_log_valid;
  log_entry_t scrub_log;

  fsy_scrubber u_scrubber (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (scrub_enable),
      .interval_i   (scrub_interval),
      .road_req_o   (road_scrub_req),
      .road_ready_i (road_scrub_ready),
      .road_rsp_i   (road_scrub_rsp),
      .coef_req_o   (coef_scrub_req),
      .coef_ready_i (coef_scrub_ready),
      .coef_rsp_i   (coef_scrub_rsp),
      .polar_req_o  (polar_scrub_req),
      .polar_ready_i(polar_scrub_ready),
      .polar_rsp_i  (polar_scrub_rsp),
      .sec_o        (scrub_sec),
      .ded_o        (scrub_ded),
      .log_valid_o  (scrub_log_valid),
      .log_o        (scrub_log)
  );

  // Spy buffer
  cfg_req_t spy_req;
  cfg_rsp_t spy_rsp;
  logic spy_arm;
  logic spy_request;
  summary_t spy_trigger;
  logic spy_init_done;
  logic spy_armed;
  logic spy_frozen;
  logic spy_freeze;
  logic [FRAME_W-1:0] spy_frame;
  logic spy_sec;
  logic spy_ded;
  logic spy_log_valid;
  log_entry_t spy_log;

  fsy_spy u_spy (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tables_ready_i  (road_init_done && coef_init_done && polar_init_done),
      .arm_i           (spy_arm),
      .request_i       (spy_request),
      .trigger_i       (spy_trigger),
      .close_i         (window_close),
      .handover_i      (window_handover),
      .release_i       (release_pulse),
      .release_ctl_i   (release_ctl),
      .raw_i           (window_raw),
      .entries_i       (raw_entries),
      .seg_done_i      (seg_done[0]),
      .seg_ctl_i       (seg_ctl[0]),
      .seg_i           (seg_bitmap),
      .list_done_i     (list_done),
      .list_ctl_i      (list_ctl),
      .list_i          (region_lists),
      .halo_valid_i    (halo_valid[EDGE_LOWER]),
      .halo_ctl_i      (halo_ctl[EDGE_LOWER]),
      .halo_i          (halo),
      .clusters_valid_i(clusters_valid),
      .clusters_ctl_i  (clusters_ctl),
      .clusters_i      (clusters),
      .summary_valid_i (summary_valid),
      .summary_slot_i  (summary_slot),
      .summary_i       (summary),
      .summary_frame_i (summary_frame),
      .status_i        (status_beats),
      .cfg_req_i       (spy_req),
      .cfg_rsp_o       (spy_rsp),
      .init_done_o     (spy_init_done),
      .armed_o         (spy_armed),
      .frozen_o        (spy_frozen),
      .freeze_o        (spy_freeze),
      .frame_o         (spy_frame),
      .sec_o           (spy_sec),
      .ded_o           (spy_ded),
      .log_valid_o     (spy_log_valid),
      .log_o           (spy_log)
  );

  // Counter events
  count_events_t count_events;

  always_comb begin
    count_events = '0;

    for (int lane = 0; lane < LANES; lane++) begin
      count_events.lane_crc[lane] =
          (lane_event[lane].kind == LANE_EV_DONE && !lane_event[lane].crc_ok) ||
          (lane_event[lane].kind == LANE_EV_ABORT && lane_event[lane].cause == ABORT_CRC);
      count_events.lane_timeout[lane] =
          lane_event[lane].kind == LANE_EV_ABORT && lane_event[lane].cause == ABORT_TIMEOUT;
      count_events.lane_overrun[lane] =
          lane_event[lane].kind == LANE_EV_ABORT && lane_event[lane].cause == ABORT_OVERRUN;
      count_events.lane_seq[lane] =
          lane_event[lane].kind == LANE_EV_DONE && lane_event[lane].seq_error;
      count_events.lane_cadence[lane] =
          lane_event[lane].kind == LANE_EV_DONE && lane_event[lane].cadence_error;
    end

    count_events.lane_late = lane_late;
    count_events.lane_skewed = lane_skewed;
    count_events.lane_misaligned = lane_misaligned;
    count_events.released = release_pulse;
    count_events.discarded = frame_discarded;
    count_events.input_gap = release_pulse && release_info.gap_valid;
    count_events.restart = release_pulse && release_info.restart;
    count_events.fifo_dropped = fifo_dropped;
    count_events.gap_merge = fifo_merge;
    count_events.region_overflow = list_done && (|region_flags.overflow);
    count_events.track_overflow = link_done && link_flags.overflow;
    count_events.road_sec = road_sec;
    count_events.road_ded = road_ded;
    count_events.coef_sec = coef_sec;
    count_events.coef_ded = coef_ded;
    count_events.polar_sec = polar_sec;
    count_events.polar_ded = polar_ded;
    count_events.fifo_sec = fifo_sec;
    count_events.fifo_ded = fifo_ded;
    count_events.spy_sec = spy_sec;
    count_events.spy_ded = spy_ded;
    count_events.scrub_sec = scrub_sec;
    count_events.scrub_ded = scrub_ded;
    count_events.late_frame = late_frame;
    count_events.frame_sent = frame_sent;
    count_events.track_sent = track_sent;
    count_events.union_formed = union_formed;
    count_events.union_missed = union_missed;
    count_events.repeats = link_repeats;
    count_events.share = share_events;
    count_events.calo_crc = calo_crc;
    count_events.calo_timeout = calo_timeout;
    count_events.calo_seq = calo_seq;
    count_events.calo_cadence = calo_cadence;
    count_events.calo_absent = calo_absent;
    count_events.calo_late = calo_late;
    count_events.calo_replaced = calo_replaced;
    count_events.track_matched = track_matched;
  end

  // Register bus, one path a channel
  logic write_req;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_wdata;
  logic [3:0] write_wstrb;
  logic write_rsp_valid;
  logic write_rsp_error;
  logic read_req;
  logic [AXIL_ADDR_W-1:0] read_addr;
  logic read_rsp_valid;
  logic read_rsp_error;
  logic [AXIL_DATA_W-1:0] read_rsp_rdata;

  fsy_axil_slave u_axil_slave (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .write_req_o      (write_req),
      .write_addr_o     (write_addr),
      .write_wdata_o    (write_wdata),
      .write_wstrb_o    (write_wstrb),
      .write_rsp_valid_i(write_rsp_valid),
      .write_rsp_error_i(write_rsp_error),
      .read_req_o       (read_req),
      .read_addr_o      (read_addr),
      .read_rsp_valid_i (read_rsp_valid),
      .read_rsp_error_i (read_rsp_error),
      .read_rsp_rdata_i (read_rsp_rdata)
  );

  // Registers, counters, log and interrupt
  fsy_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .write_req_i      (write_req),
      .write_addr_i     (write_addr),
      .write_wdata_i    (write_wdata),
      .write_wstrb_i    (write_wstrb),
      .write_rsp_valid_o(write_rsp_valid),
      .write_rsp_error_o(write_rsp_error),
      .read_req_i       (read_req),
      .read_addr_i      (read_addr),
      .read_rsp_valid_o (read_rsp_valid),
      .read_rsp_error_o (read_rsp_error),
      .read_rsp_rdata_o (read_rsp_rdata),
      .cfg_o            (cfg),
      .calo_cfg_o       (calo_cfg),
      .timeout_o        (lane_timeout),
      .time_enable_o    (time_enable),
      .table_bank_next_o(table_bank_next),
      .mask_bank_next_o (mask_bank_next),
      .release_i        (release_pulse),
      .release_ctl_i    (release_ctl),
      .refine_done_i    (refine_done),
      .refine_ctl_i     (refine_ctl),
      .calo_done_i      (calo_done),
      .calo_ctl_i       (calo_ctl),
      .road_init_done_i (road_init_done),
      .coef_init_done_i (coef_init_done),
      .spy_init_done_i  (spy_init_done),
      .polar_init_done_i(polar_init_done),
      .shift_req_o      (shift_req),
      .shift_rsp_i      (shift_rsp),
      .mask_req_o       (mask_req),
      .mask_rsp_i       (mask_rsp),
      .road_req_o       (road_req),
      .road_rsp_i       (road_rsp),
      .coef_req_o       (coef_req),
      .coef_rsp_i       (coef_rsp),
      .spy_req_o        (spy_req),
      .spy_rsp_i        (spy_rsp),
      .polar_req_o      (polar_req),
      .polar_rsp_i      (polar_rsp),
      .calo_req_o       (calo_req),
      .calo_rsp_i       (calo_rsp),
      .count_events_i   (count_events),
      .summary_valid_i  (summary_valid),
      .summary_i        (summary),
      .summary_frame_i  (summary_frame),
      .scrub_log_valid_i(scrub_log_valid),
      .scrub_log_i      (scrub_log),
      .spy_log_valid_i  (spy_log_valid),
      .spy_log_i        (spy_log),
      .fifo_ded_i       (fifo_ded),
      .fifo_ded_addr_i  (AXIL_DATA_W'(fifo_ded_addr)),
      .lane_locked_i    (lane_locked),
      .calo_locked_i    (calo_locked),
      .fifo_frames_i    (fifo_frames),
      .spy_arm_o        (spy_arm),
      .spy_request_o    (spy_request),
      .spy_trigger_o    (spy_trigger),
      .spy_armed_i      (spy_armed),
      .spy_frozen_i     (spy_frozen),
      .spy_freeze_i     (spy_freeze),
      .spy_frame_i      (spy_frame),
      .scrub_enable_o   (scrub_enable),
      .scrub_interval_o (scrub_interval),
      .irq_o            (irq_o)
  );

  // Lockstep units
  for (genvar sl = 1; sl < SUPERLAYERS; sl++) begin : g_lockstep_superlayer
    `FSY_ASSERT(superlayers_in_step,
                seg_done[sl] == seg_done[0] && (!seg_done[0] || seg_ctl[sl] == seg_ctl[0]), clk_i,
                rst_n)
  end

  for (genvar region = 1; region < REGIONS; region++) begin : g_lockstep_region
    `FSY_ASSERT(
        regions_in_step,
        pair_done[region] == pair_done[0] && (!pair_done[0] || pair_ctl[region] == pair_ctl[0]),
        clk_i, rst_n)
  end

  // Halos of both edges arrive together, one per released frame, in release order
  logic [SLOT_W-1:0] halo_slot_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      halo_slot_q <= '0;
    end else if (halo_valid[EDGE_LOWER]) begin
      halo_slot_q <= halo_slot_q + 1'b1;
    end
  end

  logic halos_agree;

  assign halos_agree = halo_valid[EDGE_UPPER] == halo_valid[EDGE_LOWER] &&
      (!halo_valid[EDGE_LOWER] || halo_ctl[EDGE_UPPER] == halo_ctl[EDGE_LOWER]);

  `FSY_ASSERT(halos_in_step, halos_agree, clk_i, rst_n)
  `FSY_ASSERT(halos_in_release_order,
              halo_valid[EDGE_LOWER] |-> halo_ctl[EDGE_LOWER].slot == halo_slot_q, clk_i, rst_n)

  // Share ports held in reset. These checks run while the reset is asserted, so their reset
  // argument is tied high. They start at the second edge in reset, because a two-state simulator
  // may begin in reset with random register contents that the first edge clears.
  `FSY_ASSERT(share_idle_in_reset,
              !rst_n ##1 !rst_n |-> !share_lower_valid_o && !share_upper_valid_o, clk_i, 1'b1)
  `FSY_ASSERT(share_ignored_in_reset, !rst_n ##1 !rst_n |-> halo_valid == '0 && share_events == '0,
              clk_i, 1'b1)

  // Every fitted frame leaves the refinement in order, a fixed time later
  logic [SLOT_W-1:0] polar_slot_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      polar_slot_q <= '0;
    end else if (polar_done) begin
      polar_slot_q <= polar_slot_q + 1'b1;
    end
  end

  `FSY_ASSERT(polar_done_after_fit, fit_done |-> ##POLAR_DELAY polar_done, clk_i, rst_n)
  `FSY_ASSERT(polar_done_of_fit, polar_done |-> $past(fit_done, POLAR_DELAY), clk_i, rst_n)
  `FSY_ASSERT(polar_done_in_release_order, polar_done |-> polar_ctl.slot == polar_slot_q, clk_i,
              rst_n)
  `FSY_ASSERT(polar_track_after_fit, track_valid |-> ##POLAR_DELAY polar_track_valid, clk_i, rst_n)
  `FSY_ASSERT(polar_track_of_fit, polar_track_valid |-> $past(track_valid, POLAR_DELAY), clk_i,
              rst_n)
  `FSY_ASSERT(polar_counts_one_word, !(polar_sec && polar_ded), clk_i, rst_n)

  // Every refined frame leaves the matching in order, a fixed time later
  logic [SLOT_W-1:0] calo_slot_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      calo_slot_q <= '0;
    end else if (calo_done) begin
      calo_slot_q <= calo_slot_q + 1'b1;
    end
  end

  `FSY_ASSERT(calo_done_after_polar, polar_done |-> ##CALO_DELAY calo_done, clk_i, rst_n)
  `FSY_ASSERT(calo_done_of_polar, calo_done |-> $past(polar_done, CALO_DELAY), clk_i, rst_n)
  `FSY_ASSERT(calo_ctl_of_polar, calo_done |-> calo_ctl == $past(polar_ctl, CALO_DELAY), clk_i,
              rst_n)
  `FSY_ASSERT(calo_done_in_release_order, calo_done |-> calo_ctl.slot == calo_slot_q, clk_i, rst_n)

  // Every released frame gets its clusters at its deadline, in release order, before its first
  // refined track or its refinement's done reaches the matching
  logic [SLOT_W-1:0] clusters_slot_q;
  logic [ SLOTS-1:0] clusters_seen_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      clusters_slot_q <= '0;
      clusters_seen_q <= '0;
    end else begin
      if (release_pulse) begin
        clusters_seen_q[release_ctl.slot] <= 1'b0;
      end
      if (clusters_valid) begin
        clusters_slot_q <= clusters_slot_q + 1'b1;
        clusters_seen_q[clusters_ctl.slot] <= 1'b1;
      end
    end
  end

  `FSY_ASSERT(clusters_in_release_order, clusters_valid |-> clusters_ctl.slot == clusters_slot_q,
              clk_i, rst_n)
  `FSY_ASSERT(clusters_before_track, polar_track_valid |-> clusters_seen_q[polar_track_ctl.slot],
              clk_i, rst_n)
  `FSY_ASSERT(clusters_before_done, polar_done |-> clusters_seen_q[polar_ctl.slot], clk_i, rst_n)

  // Cluster lane held in reset, checked from the second edge in reset as for the share ports
  logic [6:0] calo_events;

  assign calo_events = {
    calo_crc, calo_timeout, calo_seq, calo_cadence, calo_absent, calo_late, calo_replaced
  };

  `FSY_ASSERT(calo_ignored_in_reset,
              !rst_n ##1 !rst_n |-> !clusters_valid && !calo_locked && calo_events == '0, clk_i,
              1'b1)

  // Port invariants
  `FSY_ASSERT(stream_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                             (m_axis_tdata_o) && $stable(m_axis_tlast_o), clk_i, rst_n)

endmodule
