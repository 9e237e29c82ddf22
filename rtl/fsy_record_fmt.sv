// Record formatter

`include "fsy_assert.svh"

module fsy_record_fmt
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Aligner
    input logic [TIME_W-1:0] now_i,
    input logic release_i,
    input frame_ctl_t ctl_i,
    input frame_info_t info_i,

    // Suppressors
    input logic seg_done_i,
    input frame_ctl_t seg_ctl_i,
    input logic [SUPERLAYERS-1:0][6:0] seg_count_i,

    // Compactor
    input logic region_done_i,
    input frame_ctl_t region_ctl_i,
    input region_flags_t region_flags_i,

    // Receive ports
    input logic halo_valid_i,
    input frame_ctl_t halo_ctl_i,
    input halo_pair_t halo_i,

    // Linker
    input logic link_done_i,
    input frame_ctl_t link_ctl_i,
    input link_flags_t link_flags_i,

    // Fitter
    input logic track_valid_i,
    input logic [3:0] track_index_i,
    input track_t track_i,
    input frame_ctl_t track_ctl_i,
    input logic fit_done_i,
    input frame_ctl_t fit_ctl_i,
    input fit_flags_t fit_flags_i,

    // Output FIFO
    output logic  beat_valid_o,
    output beat_t beat_o,

    // Frame summary
    output logic summary_valid_o,
    output summary_t summary_o,
    output logic [FRAME_W-1:0] summary_frame_o,
    output logic [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_o,
    output logic [SLOT_W-1:0] summary_slot_o,
    output logic late_o
);

  // Output timing. A completion stamp is taken one cycle after the trailer is at the lane port. A
  // beat on beat_o enters the FIFO and reaches the stream port three cycles later with the FIFO
  // empty, and a launch puts the first beat on beat_o two cycles later.
  localparam int unsigned STAMP_OFFSET = 1;
  localparam int unsigned FIFO_DELAY = 3;
  localparam int unsigned LAUNCH_DELAY = 2;
  localparam int unsigned LAUNCH_OFFSET = LATENCY - STAMP_OFFSET - FIFO_DELAY - LAUNCH_DELAY + 1;

  localparam int unsigned TRACK_COUNT_W = 5;
  localparam int unsigned INDEX_W = 5;

  // Frame context
  typedef struct packed {
    frame_info_t info;
    logic mask_bank;
    logic table_bank;
    logic track_on;
    logic union_formed;
    logic [SUPERLAYERS-1:0][6:0] sl_count;
    logic [EDGES-1:0] halo_complete;
    halo_cause_e [EDGES-1:0] halo_cause;
    region_flags_t region;
    link_flags_t link;
    fit_flags_t fit;
    logic [TRACK_COUNT_W-1:0] tracks;
  } context_t;

  context_t [SLOTS-1:0] context_q;
  logic [SLOTS-1:0] valid_q;
  logic [SLOTS-1:0] ready_q;
  logic [SLOTS-1:0] halo_seen_q;
  logic [SLOTS-1:0][TIME_W-1:0] launch_q;
  track_t [SLOTS-1:0][TRACK_CAP-1:0] tracks_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] tail_q;
  logic launch;
  logic late;

  // Emitter
  logic active_q;
  logic [SLOT_W-1:0] slot_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] total_q;
  logic gap_q;
  logic [TRACK_COUNT_W-1:0] track_count_q;
  gap_record_t gap_record_q;
  logic [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_q;

  // Track count of a completing frame, with a track of the same cycle
  logic [TRACK_COUNT_W-1:0] fit_tracks;
  context_t fit_context;
  logic [INDEX_W-1:0] fit_total;

  assign fit_context = context_q[fit_ctl_i.slot];
  assign fit_tracks = track_valid_i && track_ctl_i.slot == fit_ctl_i.slot ?
      TRACK_COUNT_W'(track_index_i) + 1'b1 : fit_context.tracks;
  assign fit_total = INDEX_W'(STATUS_BEATS) + INDEX_W'(fit_context.info.gap_valid) +
      (fit_context.track_on ? fit_tracks : '0);

  // Frame context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      halo_seen_q <= '0;
      tail_q <= '0;
    end else begin
      if (launch) begin
        valid_q[head_q] <= 1'b0;
        ready_q[head_q] <= 1'b0;
      end
      if (release_i) begin
        valid_q[ctl_i.slot] <= 1'b1;
        ready_q[ctl_i.slot] <= 1'b0;
        halo_seen_q[ctl_i.slot] <= 1'b0;
        tail_q <= ctl_i.slot + 1'b1;
      end
      if (halo_valid_i) begin
        halo_seen_q[halo_ctl_i.slot] <= 1'b1;
      end
      if (fit_done_i) begin
        ready_q[fit_ctl_i.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_i) begin
      context_q[ctl_i.slot].info <= info_i;
      context_q[ctl_i.slot].mask_bank <= ctl_i.mask_bank;
      context_q[ctl_i.slot].table_bank <= ctl_i.table_bank;
      context_q[ctl_i.slot].track_on <= ctl_i.cfg.track_on;
      context_q[ctl_i.slot].tracks <= '0;
      context_q[ctl_i.slot].halo_complete <= '0;
      context_q[ctl_i.slot].halo_cause <= '{default: HALO_NONE};
    end
    if (halo_valid_i) begin
      for (int unsigned edge_index = 0; edge_index < EDGES; edge_index++) begin
        context_q[halo_ctl_i.slot].halo_complete[edge_index] <= halo_i[edge_index].complete;
        context_q[halo_ctl_i.slot].halo_cause[edge_index] <= halo_i[edge_index].cause;
      end
    end
    if (seg_done_i) begin
      context_q[seg_ctl_i.slot].sl_count <= seg_count_i;
      context_q[seg_ctl_i.slot].union_formed <= seg_ctl_i.union_formed;
    end
    if (region_done_i) begin
      context_q[region_ctl_i.slot].region <= region_flags_i;
    end
    if (link_done_i) begin
      context_q[link_ctl_i.slot].link <= link_flags_i;
    end
    if (track_valid_i) begin
      tracks_q[track_ctl_i.slot][track_index_i] <= track_i;
      context_q[track_ctl_i.slot].tracks <= TRACK_COUNT_W'(track_index_i) + 1'b1;
    end
    if (fit_done_i) begin
      context_q[fit_ctl_i.slot].fit <= fit_flags_i;
      context_q[fit_ctl_i.slot].tracks <= fit_tracks;
      launch_q[fit_ctl_i.slot] <= fit_context.info.anchor + TIME_W'(LAUNCH_OFFSET) -
          TIME_W'(fit_total);
    end
  end

  // Launch the oldest frame at its time, or as soon as it and the output are ready once late
  context_t head;
  logic [TIME_W-1:0] wait_time;
  logic head_ready;
  logic emitter_free;

  assign head = context_q[head_q];
  assign head_ready = valid_q[head_q] && ready_q[head_q];
  assign wait_time = now_i - launch_q[head_q];
  assign emitter_free = !active_q || index_q == total_q - 1'b1;
  assign launch = head_ready && !wait_time[TIME_W-1] && emitter_free;
  assign late = wait_time != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (launch) begin
      head_q <= head_q + 1'b1;
    end
  end

  // Form the status record
  status0_t status0;
  status1_t status1;
  summary_t summary;
  logic tracking;
  logic lane_error;

  assign tracking = head.track_on;

  always_comb begin
    lane_error = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_error |= !(head.info.lane_code[lane] inside {LANE_OK, LANE_ABSENT});
    end
  end

  assign status0 = '{
          restart: head.info.restart,
          tracking_off: !tracking,
          coef_ded: tracking && head.fit.coef_ded,
          road_ded: tracking && head.link.road_ded,
          track_overflow: tracking && head.link.overflow,
          region_overflow: head.region.overflow,
          lane_seq: head.info.lane_seq,
          lane_code: head.info.lane_code,
          frame: head.info.frame
      };

  assign status1 = '{
          union_formed: head.union_formed,
          halo_complete: head.halo_complete,
          mask_bank: head.mask_bank,
          table_bank: head.table_bank,
          track_count: tracking ? head.tracks : '0,
          region_count: head.region.count,
          sl_count: head.sl_count
      };

  assign summary = '{
          halo: head.halo_cause,
          late: late,
          coef_ded: status0.coef_ded,
          coef_sec: tracking && head.fit.coef_sec,
          road_ded: status0.road_ded,
          road_sec: tracking && head.link.road_sec,
          track_overflow: status0.track_overflow,
          region_overflow: |head.region.overflow,
          lane_seq: |head.info.lane_seq,
          restart: head.info.restart,
          input_gap: head.info.gap_valid,
          lane_error: lane_error
      };

  // Summary per launched frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_valid_o <= 1'b0;
      late_o <= 1'b0;
    end else begin
      summary_valid_o <= launch;
      late_o <= launch && late;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      summary_o <= summary;
      summary_frame_o <= head.info.frame;
      status_o <= {status1, status0};
      summary_slot_o <= head_q;
    end
  end

  // Emitter
  logic [TRACK_COUNT_W-1:0] head_tracks;

  assign head_tracks = tracking ? head.tracks : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (launch) begin
      active_q <= 1'b1;
      index_q  <= '0;
    end else if (active_q) begin
      active_q <= index_q != total_q - 1'b1;
      index_q  <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      slot_q <= head_q;
      gap_q <= head.info.gap_valid;
      total_q <= INDEX_W'(STATUS_BEATS) + INDEX_W'(head.info.gap_valid) + head_tracks;
      track_count_q <= head_tracks;
      gap_record_q <= '{first: head.info.gap_first, last: head.info.gap_last};
      status_q <= {status1, status0};
    end
  end

  // Form the beat of this cycle
  logic [INDEX_W-1:0] position;
  logic [INDEX_W-1:0] track_number;
  beat_t beat;

  assign position = index_q - INDEX_W'(gap_q);
  assign track_number = position - INDEX_W'(STATUS_BEATS);

  always_comb begin
    if (gap_q && index_q == '0) begin
      beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_INPUT},
          data: gap_record_q
      };
    end else if (position < INDEX_W'(STATUS_BEATS)) begin
      beat = '{
          last: position == INDEX_W'(STATUS_BEATS - 1) && track_count_q == '0,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_STATUS},
          data: status_q[position[0]]
      };
    end else begin
      beat = '{
          last: index_q == total_q - 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_TRACK},
          data: track_record_t'(tracks_q[slot_q][track_number[3:0]])
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
    end else begin
      beat_valid_o <= active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q) begin
      beat_o <= beat;
    end
  end

  // Only the slot of a unit's control is used here, and the union flag of the segments'
  logic unused_ctl;

  assign unused_ctl = ^{
          ctl_i.union_formed,
          halo_ctl_i,
          halo_i,
          seg_ctl_i,
          region_ctl_i,
          link_ctl_i,
          track_ctl_i,
          fit_ctl_i,
          fit_context,
          track_number[INDEX_W-1]
      };

  // Slots follow the release order
  `FSY_ASSERT(ReleaseOrder, release_i |-> ctl_i.slot == tail_q, clk_i, rst_ni)
  `FSY_ASSERT(ReleaseFree, release_i |-> !valid_q[ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT(HaloFrame, halo_valid_i |-> valid_q[halo_ctl_i.slot] && !ready_q[halo_ctl_i.slot],
              clk_i, rst_ni)
  `FSY_ASSERT(TrackFrame, track_valid_i |-> valid_q[track_ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT(FitFrame, fit_done_i |-> valid_q[fit_ctl_i.slot] && !ready_q[fit_ctl_i.slot], clk_i,
              rst_ni)
  `FSY_ASSERT(HaloBeforeFit, fit_done_i |-> halo_seen_q[fit_ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReleaseLaunch, release_i && launch && ctl_i.slot == head_q, clk_i, rst_ni)

  // Packets leave in one piece
  `FSY_ASSERT(PacketLength, active_q |-> total_q <= INDEX_W'(MAX_PACKET_BEATS + 1), clk_i, rst_ni)
  `FSY_ASSERT(LaunchFree, launch |-> emitter_free, clk_i, rst_ni)
  `FSY_COVER(OnTime, launch && !late, clk_i, rst_ni)
  `FSY_COVER(LateLaunch, launch && late, clk_i, rst_ni)

endmodule
