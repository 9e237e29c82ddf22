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

    // Refinement
    input logic                                 polar_track_valid_i,
    input logic         [$clog2(TRACK_CAP)-1:0] polar_track_index_i,
    input track_t                               polar_track_i,
    input frame_ctl_t                           polar_track_ctl_i,
    input logic                                 polar_done_i,
    input frame_ctl_t                           polar_ctl_i,
    input polar_flags_t                         polar_flags_i,

    // Cluster matching
    input logic         calo_done_i,
    input frame_ctl_t   calo_ctl_i,
    input calo_result_t calo_result_i,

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

  // A packet ends with the match beat and the trailer
  localparam int unsigned TAIL_BEATS = MATCH_BEATS + TRAILER_BEATS;

  // The refinement gives each track and its done POLAR_DELAY cycles after the fitter, and the
  // matching gives its done CALO_DELAY cycles after the refinement's. Beat i of a packet is formed
  // i + 1 cycles after the launch, a result is readable in the cycle after its strobe, and the last
  // track can come with the fitter's done. A launch no earlier than RESULT_LEAD - total cycles after
  // that done therefore has every refined track written before its beat and the matching's done
  // before the match beat. The matching's bound is the later one, so it also covers the refinement.
  localparam int unsigned POLAR_LEAD = POLAR_DELAY + 1 + TAIL_BEATS;
  localparam int unsigned CALO_LEAD = POLAR_DELAY + CALO_DELAY + 1 + TRAILER_BEATS;
  localparam int unsigned RESULT_LEAD = CALO_LEAD > POLAR_LEAD ? CALO_LEAD : POLAR_LEAD;

  // The tightest frame on time (16 tracks and an input-loss gap record, 21 beats, released 40
  // cycles after its anchor) has its fitter's done 129 cycles after the anchor stamp and launches at
  // LAUNCH_OFFSET - 21 = 131, while its bound is 129 + RESULT_LEAD - 21, at most 130 within
  // MATCH_BUDGET. The match beat of every frame on time is formed LAUNCH_OFFSET - 1 = 151 cycles
  // after the stamp, so the matching's done may come up to 150, and POLAR_DELAY + CALO_DELAY may be
  // up to 21, without holding back a launch. MATCH_BUDGET keeps one cycle of that in hand.
  localparam int unsigned TIGHT_FIT_DONE = 129;
  localparam int unsigned MATCH_BEAT_OFFSET = LAUNCH_OFFSET - TRAILER_BEATS;

  if (POLAR_DELAY + CALO_DELAY > MATCH_BUDGET) begin : g_match_budget
    $error("POLAR_DELAY + CALO_DELAY exceeds MATCH_BUDGET");
  end

  if (TIGHT_FIT_DONE + MATCH_BUDGET + 1 > MATCH_BEAT_OFFSET) begin : g_match_schedule
    $error("MATCH_BUDGET does not fit the tightest frame's schedule");
  end

  localparam int unsigned TRACK_COUNT_W = 5;
  localparam int unsigned INDEX_W = 5;

  // Frame context
  typedef struct packed {
    frame_info_t info;
    logic mask_bank;
    logic table_bank;
    logic track_on;
    logic polar_on;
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
  logic [SLOTS-1:0][TIME_W-1:0] result_time_q;
  track_t [SLOTS-1:0][TRACK_CAP-1:0] tracks_q;
  polar_flags_t [SLOTS-1:0] polar_flags_q;
  calo_result_t [SLOTS-1:0] calo_result_q;
  logic [SLOTS-1:0] open_q;
  logic [SLOTS-1:0] polar_seen_q;
  logic [SLOTS-1:0] calo_seen_q;
  logic [SLOTS-1:0][TRACK_COUNT_W-1:0] polar_count_q;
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
  gap_record_t gap_record_q;
  logic [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_q;
  summary_t summary_q;
  logic tracking_q;
  logic polar_on_q;
  logic trailer;

  // Track count of a completing frame, with a track of the same cycle
  logic [TRACK_COUNT_W-1:0] fit_tracks;
  context_t fit_context;
  logic [INDEX_W-1:0] fit_total;

  assign fit_context = context_q[fit_ctl_i.slot];
  assign fit_tracks = track_valid_i && track_ctl_i.slot == fit_ctl_i.slot ?
      TRACK_COUNT_W'(track_index_i) + 1'b1 : fit_context.tracks;
  assign fit_total = INDEX_W'(STATUS_BEATS) + INDEX_W'(fit_context.info.gap_valid) +
      (fit_context.track_on ? fit_tracks : '0) + INDEX_W'(TAIL_BEATS);

  // Frame context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      halo_seen_q <= '0;
      open_q <= '0;
      polar_seen_q <= '0;
      calo_seen_q <= '0;
      polar_count_q <= '0;
      tail_q <= '0;
    end else begin
      if (launch) begin
        valid_q[head_q] <= 1'b0;
        ready_q[head_q] <= 1'b0;
      end
      if (active_q && trailer) begin
        open_q[slot_q] <= 1'b0;
      end
      if (release_i) begin
        valid_q[ctl_i.slot] <= 1'b1;
        ready_q[ctl_i.slot] <= 1'b0;
        halo_seen_q[ctl_i.slot] <= 1'b0;
        open_q[ctl_i.slot] <= 1'b1;
        polar_seen_q[ctl_i.slot] <= 1'b0;
        calo_seen_q[ctl_i.slot] <= 1'b0;
        polar_count_q[ctl_i.slot] <= '0;
        tail_q <= ctl_i.slot + 1'b1;
      end
      if (halo_valid_i) begin
        halo_seen_q[halo_ctl_i.slot] <= 1'b1;
      end
      if (fit_done_i) begin
        ready_q[fit_ctl_i.slot] <= 1'b1;
      end
      if (polar_track_valid_i) begin
        polar_count_q[polar_track_ctl_i.slot] <= TRACK_COUNT_W'(polar_track_index_i) + 1'b1;
      end
      if (polar_done_i) begin
        polar_seen_q[polar_ctl_i.slot] <= 1'b1;
      end
      if (calo_done_i) begin
        calo_seen_q[calo_ctl_i.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_i) begin
      context_q[ctl_i.slot].info <= info_i;
      context_q[ctl_i.slot].mask_bank <= ctl_i.mask_bank;
      context_q[ctl_i.slot].table_bank <= ctl_i.table_bank;
      context_q[ctl_i.slot].track_on <= ctl_i.cfg.track_on;
      context_q[ctl_i.slot].polar_on <= ctl_i.cfg.polar_on;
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
      context_q[track_ctl_i.slot].tracks <= TRACK_COUNT_W'(track_index_i) + 1'b1;
    end
    if (fit_done_i) begin
      context_q[fit_ctl_i.slot].fit <= fit_flags_i;
      context_q[fit_ctl_i.slot].tracks <= fit_tracks;
      launch_q[fit_ctl_i.slot] <= fit_context.info.anchor + TIME_W'(LAUNCH_OFFSET) -
          TIME_W'(fit_total);
      result_time_q[fit_ctl_i.slot] <= now_i + TIME_W'(RESULT_LEAD) - TIME_W'(fit_total);
    end
  end

  // Refined tracks, flags and matches
  always_ff @(posedge clk_i) begin
    if (polar_track_valid_i) begin
      tracks_q[polar_track_ctl_i.slot][polar_track_index_i] <= polar_track_i;
    end
    if (polar_done_i) begin
      polar_flags_q[polar_ctl_i.slot] <= polar_flags_i;
    end
    if (calo_done_i) begin
      calo_result_q[calo_ctl_i.slot] <= calo_result_i;
    end
  end

  // Launch the oldest frame at its time, or as soon as it and the output are ready once late. The
  // bound of the refinement and the matching holds back only a frame that is late by its anchor time
  // already.
  context_t head;
  logic [TIME_W-1:0] wait_time;
  logic [TIME_W-1:0] result_wait;
  logic head_ready;
  logic emitter_free;

  assign head = context_q[head_q];
  assign head_ready = valid_q[head_q] && ready_q[head_q];
  assign wait_time = now_i - launch_q[head_q];
  assign result_wait = now_i - result_time_q[head_q];
  assign emitter_free = !active_q || trailer;
  assign launch = head_ready && !wait_time[TIME_W-1] && !result_wait[TIME_W-1] && emitter_free;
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
          calo: CALO_NONE,
          polar_ded: 1'b0,
          polar_sec: 1'b0,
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
      active_q <= !trailer;
      index_q  <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      slot_q <= head_q;
      gap_q <= head.info.gap_valid;
      total_q <= INDEX_W'(STATUS_BEATS) + INDEX_W'(head.info.gap_valid) + head_tracks +
          INDEX_W'(TAIL_BEATS);
      gap_record_q <= '{first: head.info.gap_first, last: head.info.gap_last};
      status_q <= {status1, status0};
      summary_q <= summary;
      tracking_q <= tracking;
      polar_on_q <= head.polar_on;
    end
  end

  // Form the beat of this cycle
  logic [INDEX_W-1:0] position;
  logic [INDEX_W-1:0] track_number;
  logic match_place;
  polar_flags_t polar_flags;
  calo_result_t calo_result;
  logic [TRACK_CAP-1:0] matched;
  match_beat_t match_record;
  trailer_t trailer_record;
  beat_t beat;

  assign position = index_q - INDEX_W'(gap_q);
  assign track_number = position - INDEX_W'(STATUS_BEATS);
  assign trailer = index_q == total_q - 1'b1;
  assign match_place = index_q == total_q - INDEX_W'(TAIL_BEATS);
  assign polar_flags = tracking_q ? polar_flags_q[slot_q] : '0;

  // Give the cluster state with tracking off too, but no match
  assign calo_result = calo_result_q[slot_q];
  assign matched = tracking_q ? calo_result.matched : '0;
  assign match_record = tracking_q ? calo_result.index : '0;
  assign trailer_record = '{
          reserved_high: '0,
          matched: matched,
          reserved_low: '0,
          calo_count: calo_result.count,
          calo_cause: calo_result.cause,
          calo_present: calo_result.present,
          calo_on: calo_result.enable,
          polar_ded: polar_flags.polar_ded,
          polar_on: polar_on_q
      };

  always_comb begin
    if (gap_q && index_q == '0) begin
      beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_INPUT},
          data: gap_record_q
      };
    end else if (position < INDEX_W'(STATUS_BEATS)) begin
      beat = '{
          last: 1'b0,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_STATUS},
          data: status_q[position[0]]
      };
    end else if (trailer) begin
      beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_STATUS},
          data: trailer_record
      };
    end else if (match_place) begin
      beat = '{
          last: 1'b0,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_STATUS},
          data: match_record
      };
    end else begin
      beat = '{
          last: 1'b0,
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

  // Give the summary with the trailer beat, and count a late frame at its launch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_valid_o <= 1'b0;
      late_o <= 1'b0;
    end else begin
      summary_valid_o <= active_q && trailer;
      late_o <= launch && late;
    end
  end

  summary_t frame_summary;

  always_comb begin
    frame_summary = summary_q;
    frame_summary.polar_sec = polar_flags.polar_sec;
    frame_summary.polar_ded = polar_flags.polar_ded;
    frame_summary.calo = calo_result.enable ? calo_result.cause : CALO_NONE;
  end

  always_ff @(posedge clk_i) begin
    if (active_q && trailer) begin
      summary_o <= frame_summary;
      summary_frame_o <= status_q[0][FRAME_W-1:0];
      status_o <= status_q;
      summary_slot_o <= slot_q;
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
          track_i,
          fit_ctl_i,
          fit_context,
          polar_track_ctl_i,
          polar_ctl_i,
          calo_ctl_i,
          track_number[INDEX_W-1]
      };

  // Slots follow the release order
  `FSY_ASSERT(ReleaseOrder, release_i |-> ctl_i.slot == tail_q, clk_i, rst_ni)
  `FSY_ASSERT(ReleaseFree, release_i |-> !open_q[ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT(HaloFrame, halo_valid_i |-> valid_q[halo_ctl_i.slot] && !ready_q[halo_ctl_i.slot],
              clk_i, rst_ni)
  `FSY_ASSERT(TrackFrame, track_valid_i |-> valid_q[track_ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT(FitFrame, fit_done_i |-> valid_q[fit_ctl_i.slot] && !ready_q[fit_ctl_i.slot], clk_i,
              rst_ni)
  `FSY_ASSERT(HaloBeforeFit, fit_done_i |-> halo_seen_q[fit_ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReleaseLaunch, release_i && launch && ctl_i.slot == head_q, clk_i, rst_ni)
  `FSY_ASSERT(OpenWhileValid, (valid_q & ~open_q) == '0, clk_i, rst_ni)

  // Refined tracks come in order, each frame's count matches the fitter's, and one done a frame
  logic [SLOT_W-1:0] polar_track_slot;
  logic [SLOT_W-1:0] polar_done_slot;
  logic [TRACK_COUNT_W-1:0] polar_done_tracks;
  logic polar_track_expected;
  logic polar_done_expected;
  logic track_beat;

  assign polar_track_slot = polar_track_ctl_i.slot;
  assign polar_done_slot = polar_ctl_i.slot;
  assign polar_track_expected = open_q[polar_track_slot] && !polar_seen_q[polar_track_slot] &&
      TRACK_COUNT_W'(polar_track_index_i) == polar_count_q[polar_track_slot];
  assign polar_done_expected = open_q[polar_done_slot] && !polar_seen_q[polar_done_slot] &&
      (ready_q[polar_done_slot] || !valid_q[polar_done_slot]);
  assign polar_done_tracks = polar_track_valid_i && polar_track_slot == polar_done_slot ?
      TRACK_COUNT_W'(polar_track_index_i) + 1'b1 : polar_count_q[polar_done_slot];
  assign track_beat = active_q && !(gap_q && index_q == '0) &&
      position >= INDEX_W'(STATUS_BEATS) && !match_place && !trailer;

  `FSY_ASSERT(PolarTrackFrame, polar_track_valid_i |-> polar_track_expected, clk_i, rst_ni)
  `FSY_ASSERT(PolarDoneFrame, polar_done_i |-> polar_done_expected, clk_i, rst_ni)
  `FSY_ASSERT(PolarTrackCount,
              polar_done_i |-> polar_done_tracks == context_q[polar_done_slot].tracks, clk_i,
              rst_ni)

  // One matching done a frame, after the refinement's, with no match where the frame has no track
  // and nothing at all with the matching off
  logic [SLOT_W-1:0] calo_done_slot;
  logic calo_done_expected;
  logic [TRACK_CAP-1:0] calo_places;
  logic [TRACK_CAP-1:0] calo_stray_index;

  assign calo_done_slot = calo_ctl_i.slot;
  assign calo_done_expected = open_q[calo_done_slot] && polar_seen_q[calo_done_slot] &&
      !calo_seen_q[calo_done_slot];

  always_comb begin
    for (int unsigned track_place = 0; track_place < TRACK_CAP; track_place++) begin
      calo_places[track_place] = TRACK_COUNT_W'(track_place) < context_q[calo_done_slot].tracks;
      calo_stray_index[track_place] = !calo_result_i.matched[track_place] &&
          calo_result_i.index[track_place] != '0;
    end
  end

  `FSY_ASSERT(CaloDoneFrame, calo_done_i |-> calo_done_expected, clk_i, rst_ni)
  `FSY_ASSERT(CaloOffClear, calo_done_i && !calo_result_i.enable |-> calo_result_i == '0, clk_i,
              rst_ni)
  `FSY_ASSERT(CaloMatchPlaces, calo_done_i |-> (calo_result_i.matched & ~calo_places) == '0, clk_i,
              rst_ni)
  `FSY_ASSERT(CaloIndexMatched, calo_done_i |-> calo_stray_index == '0, clk_i, rst_ni)
  `FSY_ASSERT(CaloAbsentUnmatched,
              calo_done_i && !calo_result_i.present |-> calo_result_i.matched == '0, clk_i, rst_ni)

  // A beat reads its refined track, the match beat the frame's matches and the trailer the frame's
  // flags, only once written
  `FSY_ASSERT(TrackRefined, track_beat |-> track_number < polar_count_q[slot_q], clk_i, rst_ni)
  `FSY_ASSERT(PolarBeforeTrailer, active_q && trailer |-> polar_seen_q[slot_q], clk_i, rst_ni)
  `FSY_ASSERT(MatchBeforeMatchBeat, active_q && match_place |-> calo_seen_q[slot_q], clk_i, rst_ni)
  `FSY_COVER(ResultBound, head_ready && !wait_time[TIME_W-1] && result_wait[TIME_W-1], clk_i,
             rst_ni)

  // Packets leave in one piece
  `FSY_ASSERT(PacketLength, active_q |-> total_q <= INDEX_W'(MAX_PACKET_BEATS + 1), clk_i, rst_ni)
  `FSY_ASSERT(SummaryAtTrailer,
              summary_valid_o |-> beat_valid_o && beat_o.last && beat_o.user.kind == REC_STATUS,
              clk_i, rst_ni)
  `FSY_ASSERT(LaunchFree, launch |-> emitter_free, clk_i, rst_ni)
  `FSY_COVER(OnTime, launch && !late, clk_i, rst_ni)
  `FSY_COVER(LateLaunch, launch && late, clk_i, rst_ni)

endmodule
