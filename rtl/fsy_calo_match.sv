// Calorimeter cluster matching

`include "fsy_assert.svh"

module fsy_calo_match
  import fsy_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Deadline copy
    input  logic                                 clusters_valid_i,
    input  frame_ctl_t                           clusters_ctl_i,
    input  calo_frame_t                          clusters_i,
    // Refined tracks
    input  logic                                 track_valid_i,
    input  logic         [$clog2(TRACK_CAP)-1:0] track_index_i,
    input  track_t                               track_i,
    input  frame_ctl_t                           track_ctl_i,
    input  logic                                 done_i,
    input  frame_ctl_t                           ctl_i,
    // Record formatter
    output logic                                 done_o,
    output frame_ctl_t                           ctl_o,
    output calo_result_t                         result_o,
    // Counter event
    output logic                                 matched_o,
    // Table window
    input  cfg_req_t                             cfg_req_i,
    output cfg_rsp_t                             cfg_rsp_o
);

  // A track and a done travel together down one token pipeline, and the tracks of a frame all
  // enter before its done or with it, so one accumulator gathers the frame's result.

  localparam int unsigned TRACK_W = $clog2(TRACK_CAP);
  localparam int unsigned BANKS = 2;
  localparam int unsigned TABLE_ROW_W = $clog2(BANKS * PREDICT_ENTRIES);
  localparam int unsigned MOMENTUM_BIN_W = $clog2(MOMENTUM_BINS);
  localparam int unsigned MAGNITUDE_W = CODE_W + 1;
  localparam int unsigned DIFF_W = CODE_W + 2;
  localparam int unsigned ABS_W = CODE_W + 1;
  localparam int unsigned HALF_LEVELS = CLUSTER_INDEX_W / 2;
  localparam int unsigned HALF_WINNERS = CLUSTERS >> HALF_LEVELS;

  // The distance of a cluster in the window is at most twice the largest half-window, so one bit
  // above a code is enough. Clusters outside the window never compete.
  localparam int unsigned SUM_DISTANCE_W = CODE_W + 1;

  // Stages, counted in cycles after the input cycle
  localparam int unsigned BIN_STAGE = 1;
  localparam int unsigned READ_STAGE = 2;
  localparam int unsigned DIFF_STAGE = 3;
  localparam int unsigned WINDOW_STAGE = 4;
  localparam int unsigned PICK_STAGE = WINDOW_STAGE + 1;
  localparam int unsigned RESULT_STAGE = PICK_STAGE + 2;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [ABS_W-1:0] abs_t;

  typedef struct packed {
    logic valid;
    logic done;
    logic read;
    logic [TRACK_W-1:0] index;
    frame_ctl_t ctl;
  } calo_token_t;

  // Cluster state of a frame, besides the clusters
  typedef struct packed {
    logic enable;
    logic [MOM_SHIFT_W-1:0] mom_shift;
    logic present;
    calo_cause_e cause;
    logic [CLUSTER_COUNT_W-1:0] count;
  } frame_state_t;

  typedef struct packed {
    logic [CODE_W-1:0] azimuth;
    logic [CODE_W-1:0] polar;
  } codes_t;

  typedef codes_t [CLUSTERS-1:0] cluster_codes_t;

  typedef struct packed {
    logic valid;
    logic [SUM_DISTANCE_W-1:0] distance;
    logic [CLUSTER_INDEX_W-1:0] index;
  } candidate_t;

  // The package's delay must match the stages below, and fit the budget with the refinement's
  if (CALO_DELAY != RESULT_STAGE + 1) begin : g_delay_mismatch
    $error("CALO_DELAY must be %0d", RESULT_STAGE + 1);
  end

  if (POLAR_DELAY + CALO_DELAY > MATCH_BUDGET) begin : g_budget_exceeded
    $error("POLAR_DELAY + CALO_DELAY must be at most %0d", MATCH_BUDGET);
  end

  // Keep the clusters of each slot from the deadline copy
  frame_state_t   [SLOTS-1:0]               state_q;
  logic           [SLOTS-1:0][CLUSTERS-1:0] qualify_q;
  cluster_codes_t [SLOTS-1:0]               codes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= '0;
      qualify_q <= '0;
    end else if (clusters_valid_i) begin
      state_q[clusters_ctl_i.slot] <= '{
          enable: clusters_i.cfg.enable,
          mom_shift: clusters_i.cfg.mom_shift,
          present: clusters_i.present,
          cause: clusters_i.cause,
          count: clusters_i.count
      };
      qualify_q[clusters_ctl_i.slot] <= clusters_i.qualify;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clusters_valid_i) begin
      for (int unsigned i = 0; i < CLUSTERS; i++) begin
        codes_q[clusters_ctl_i.slot][i].polar   <= clusters_i.clusters[i].polar;
        codes_q[clusters_ctl_i.slot][i].azimuth <= clusters_i.clusters[i].azimuth;
      end
    end
  end

  // Form the token; the last track of a frame may share the cycle of its done
  calo_token_t                    token;
  calo_token_t [RESULT_STAGE-1:0] token_q;

  assign token = '{
          valid: track_valid_i,
          done: done_i,
          read: track_valid_i && !track_i.coef_error,
          index: track_index_i,
          ctl: track_valid_i ? track_ctl_i : ctl_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[RESULT_STAGE-2:0], token};
    end
  end

  // Input cycle: take the momentum's magnitude and sign, and the frame's shift
  logic signed [MAGNITUDE_W-1:0] momentum;
  logic        [MAGNITUDE_W-1:0] magnitude_q;
  logic                          charge_q;
  logic        [MOM_SHIFT_W-1:0] shift_q;
  codes_t      [ DIFF_STAGE-1:0] track_codes_q;

  assign momentum = MAGNITUDE_W'($signed(track_i.momentum));

  always_ff @(posedge clk_i) begin
    if (token.read) begin
      charge_q <= momentum < 0;
      magnitude_q <= momentum < 0 ? -momentum : momentum;
      shift_q <= state_q[track_ctl_i.slot].mom_shift;
      track_codes_q[0] <= '{azimuth: track_i.azimuth, polar: track_i.polar};
    end
  end

  // Carry the track's codes to the differences
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 1; s < DIFF_STAGE; s++) begin
      if (token_q[s-1].read) begin
        track_codes_q[s] <= track_codes_q[s-1];
      end
    end
  end

  // Bin stage: bin the magnitude and address the table
  logic [MAGNITUDE_W-1:0] step;
  logic [MOMENTUM_BIN_W-1:0] bin;
  logic [TABLE_ROW_W-1:0] table_row_q;

  always_comb begin
    step = magnitude_q >> shift_q;
    if (step > MAGNITUDE_W'(MOMENTUM_BINS - 1)) begin
      bin = MOMENTUM_BIN_W'(MOMENTUM_BINS - 1);
    end else begin
      bin = MOMENTUM_BIN_W'(step);
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_q[BIN_STAGE-1].read) begin
      table_row_q <= {token_q[BIN_STAGE-1].ctl.table_bank, charge_q, bin};
    end
  end

  // Read stage: read the prediction entry and select the slot's clusters
  predict_t                      entry;
  logic           [   BANKS-1:0] bank_busy;
  logic                          read_track;
  logic           [  SLOT_W-1:0] read_slot;
  cluster_codes_t                clusters_q;
  logic           [CLUSTERS-1:0] candidates_q;

  fsy_predict_table u_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (token_q[READ_STAGE-1].read),
      .read_row_i (table_row_q),
      .entry_o    (entry),
      .bank_busy_i(bank_busy),
      .cfg_req_i  (cfg_req_i),
      .cfg_rsp_o  (cfg_rsp_o)
  );

  assign read_track = token_q[READ_STAGE-1].read;
  assign read_slot  = token_q[READ_STAGE-1].ctl.slot;

  always_ff @(posedge clk_i) begin
    if (read_track) begin
      clusters_q <= codes_q[read_slot];
    end
  end

  // A track matches only in a frame with the matching on and its clusters present
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidates_q <= '0;
    end else if (read_track && state_q[read_slot].enable && state_q[read_slot].present) begin
      candidates_q <= qualify_q[read_slot];
    end else begin
      candidates_q <= '0;
    end
  end

  // Difference stage: the distance to the prediction on each axis, for every cluster
  // Each difference is formed as p + O - c in carry-save form, once with the carry-in for the
  // negated difference and once without for its complement, so the magnitude is a select after
  // two parallel adders and the prediction needs no stage of its own.
  abs_t [CLUSTERS-1:0] polar_abs_q;
  abs_t [CLUSTERS-1:0] azimuth_abs_q;
  logic [CLUSTERS-1:0] window_candidates_q;
  logic [  CODE_W-1:0] polar_window_q;
  logic [  CODE_W-1:0] azimuth_window_q;

  function automatic abs_t distance_to(input logic [CODE_W-1:0] track_code,
                                       input logic [CODE_W-1:0] offset,
                                       input logic [CODE_W-1:0] cluster_code);
    diff_t track_term;
    diff_t offset_term;
    diff_t cluster_term;
    diff_t save_sum;
    logic [DIFF_W-2:0] save_carry;
    diff_t below;
    diff_t negated;
    track_term = DIFF_W'($signed(track_code));
    offset_term = DIFF_W'($signed(offset));
    cluster_term = ~DIFF_W'($signed(cluster_code));
    save_sum = track_term ^ offset_term ^ cluster_term;
    save_carry = track_term[DIFF_W-2:0] & offset_term[DIFF_W-2:0] |
        track_term[DIFF_W-2:0] & cluster_term[DIFF_W-2:0] |
        offset_term[DIFF_W-2:0] & cluster_term[DIFF_W-2:0];

    // below = P - c - 1 and negated = P - c, so the difference c - P is ~below
    below = save_sum + {save_carry, 1'b0};
    negated = save_sum + {save_carry, 1'b1};
    return negated[DIFF_W-1] ? ABS_W'(~below) : ABS_W'(negated);
  endfunction

  always_ff @(posedge clk_i) begin
    if (token_q[DIFF_STAGE-1].read) begin
      for (int unsigned i = 0; i < CLUSTERS; i++) begin
        polar_abs_q[i] <= distance_to(
            track_codes_q[DIFF_STAGE-1].polar, entry.polar_offset, clusters_q[i].polar
        );
        azimuth_abs_q[i] <= distance_to(
            track_codes_q[DIFF_STAGE-1].azimuth, entry.azimuth_offset, clusters_q[i].azimuth
        );
      end
      polar_window_q   <= entry.polar_window;
      azimuth_window_q <= entry.azimuth_window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_candidates_q <= '0;
    end else begin
      window_candidates_q <= candidates_q;
    end
  end

  // Window stage: test the windows and sum the distances
  logic       [CLUSTERS-1:0]                     leaf_valid_q;
  logic       [CLUSTERS-1:0][SUM_DISTANCE_W-1:0] leaf_distance_q;
  candidate_t [CLUSTERS-1:0]                     leaf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < CLUSTERS; i++) begin
        leaf_valid_q[i] <= window_candidates_q[i] && polar_abs_q[i] <= ABS_W'(polar_window_q) &&
            azimuth_abs_q[i] <= ABS_W'(azimuth_window_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < CLUSTERS; i++) begin
      leaf_distance_q[i] <= SUM_DISTANCE_W'(polar_abs_q[i] + azimuth_abs_q[i]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < CLUSTERS; i++) begin
      leaf[i] = '{
          valid: leaf_valid_q[i],
          distance: leaf_distance_q[i],
          index: CLUSTER_INDEX_W'(i)
      };
    end
  end

  // Pick stages: a balanced tournament, two levels a stage
  // The lower half wins a tie, so the lowest index of the nearest clusters is kept.
  function automatic candidate_t pick(input candidate_t low, input candidate_t high);
    return high.valid && (!low.valid || high.distance < low.distance) ? high : low;
  endfunction

  candidate_t [   HALF_WINNERS-1:0] half_q;
  logic                             match_valid_q;
  logic       [CLUSTER_INDEX_W-1:0] match_index_q;
  candidate_t                       match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= '0;
      match_valid_q <= 1'b0;
      match_index_q <= '0;
    end else begin
      for (int unsigned k = 0; k < HALF_WINNERS; k++) begin
        half_q[k] <= pick(pick(leaf[4*k], leaf[4*k+1]), pick(leaf[4*k+2], leaf[4*k+3]));
      end
      match_valid_q <= match.valid;
      match_index_q <= match.index;
    end
  end

  assign match = pick(pick(half_q[0], half_q[1]), pick(half_q[2], half_q[3]));

  // Result stage: gather the frame's matches and give the frame's state at its done
  calo_token_t                                       result_token;
  frame_state_t                                      result_state;
  logic         [TRACK_CAP-1:0]                      matched_d;
  logic         [TRACK_CAP-1:0][CLUSTER_INDEX_W-1:0] index_d;
  logic         [TRACK_CAP-1:0]                      frame_matched_q;
  logic         [TRACK_CAP-1:0][CLUSTER_INDEX_W-1:0] frame_index_q;
  calo_result_t                                      result_d;

  assign result_token = token_q[RESULT_STAGE-1];
  assign result_state = state_q[result_token.ctl.slot];

  always_comb begin
    matched_d = frame_matched_q;
    index_d   = frame_index_q;
    if (result_token.read && match_valid_q) begin
      matched_d[result_token.index] = 1'b1;
      index_d[result_token.index]   = match_index_q;
    end

    result_d = '0;
    if (result_state.enable) begin
      result_d = '{
          enable: 1'b1,
          present: result_state.present,
          cause: result_state.cause,
          count: result_state.count,
          matched: matched_d,
          index: index_d
      };
    end
  end

  // Output registers
  logic         done_q;
  frame_ctl_t   ctl_q;
  calo_result_t result_q;
  logic         matched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q          <= 1'b0;
      ctl_q           <= '0;
      result_q        <= '0;
      matched_q       <= 1'b0;
      frame_matched_q <= '0;
      frame_index_q   <= '0;
    end else begin
      done_q <= result_token.done;
      matched_q <= result_token.read && match_valid_q;
      if (result_token.done) begin
        ctl_q           <= result_token.ctl;
        result_q        <= result_d;
        frame_matched_q <= '0;
        frame_index_q   <= '0;
      end else begin
        frame_matched_q <= matched_d;
        frame_index_q   <= index_d;
      end
    end
  end

  assign done_o = done_q;
  assign ctl_o = ctl_q;
  assign result_o = result_q;
  assign matched_o = matched_q;

  // Follow each frame from its first track or done in to its done out
  logic                         frame_open_q;
  logic                         frame_enter;
  logic [ SLOTS-1:0]            in_use_q;
  logic [ SLOTS-1:0]            slot_bank_q;
  logic [ SLOTS-1:0]            copied_q;
  logic [ SLOTS-1:0][TRACK_W:0] slot_tracks_q;
  logic [SLOT_W-1:0]            open_slot_q;
  logic [ TRACK_W:0]            tracks_in_q;
  logic [ TRACK_W:0]            done_tracks;
  logic                         done_seen_q;
  logic [SLOT_W-1:0]            next_slot_q;
  logic [ TRACK_W:0]            matched_out_q;

  assign frame_enter = (track_valid_i || done_i) && !frame_open_q;
  assign done_tracks = tracks_in_q + (TRACK_W + 1)'(track_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q  <= 1'b0;
      in_use_q      <= '0;
      slot_bank_q   <= '0;
      copied_q      <= '0;
      slot_tracks_q <= '0;
      open_slot_q   <= '0;
      tracks_in_q   <= '0;
      done_seen_q   <= 1'b0;
      next_slot_q   <= '0;
      matched_out_q <= '0;
    end else begin
      if (clusters_valid_i) begin
        copied_q[clusters_ctl_i.slot] <= 1'b1;
      end
      if (done_o) begin
        in_use_q[ctl_o.slot] <= 1'b0;
      end
      if (frame_enter) begin
        in_use_q[token.ctl.slot]    <= 1'b1;
        slot_bank_q[token.ctl.slot] <= token.ctl.table_bank;
        open_slot_q                 <= token.ctl.slot;
      end
      if (done_i) begin
        frame_open_q <= 1'b0;
        copied_q[ctl_i.slot] <= 1'b0;
        slot_tracks_q[ctl_i.slot] <= done_tracks;
        tracks_in_q <= '0;
        done_seen_q <= 1'b1;
        next_slot_q <= ctl_i.slot + 1'b1;
      end else if (track_valid_i) begin
        frame_open_q <= 1'b1;
        tracks_in_q  <= done_tracks;
      end
      if (done_o) begin
        matched_out_q <= '0;
      end else if (matched_o) begin
        matched_out_q <= matched_out_q + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_busy
    assign bank_busy[b] = |(in_use_q & (b == 1 ? slot_bank_q : ~slot_bank_q));
  end

  // Unused fields of the copy and the track, and the winner's distance
  logic unused_fields;
  assign unused_fields = ^{clusters_ctl_i, clusters_i.cfg.e_min, clusters_i.clusters, track_i.road,
                           track_i.refined, track_i.saturated, result_state.mom_shift, match.distance};

  // Does an index field of the result carry a value where no match is?
  function automatic logic stray_index(input logic [TRACK_CAP-1:0] matched,
                                       input logic [TRACK_CAP-1:0][CLUSTER_INDEX_W-1:0] index);
    logic [TRACK_CAP-1:0] nonzero;
    for (int unsigned t = 0; t < TRACK_CAP; t++) begin
      nonzero[t] = index[t] != '0;
    end
    return |(nonzero & ~matched);
  endfunction

  // Which clusters of a copy qualify under its own snapshot?
  function automatic logic [CLUSTERS-1:0] qualify_of(input cluster_list_t clusters,
                                                     input logic [ENERGY_W-1:0] e_min);
    logic [CLUSTERS-1:0] qualify;
    for (int unsigned i = 0; i < CLUSTERS; i++) begin
      qualify[i] = clusters[i].valid && clusters[i].energy >= e_min;
    end
    return qualify;
  endfunction

  logic [CLUSTERS-1:0] copy_qualify;
  assign copy_qualify = qualify_of(clusters_i.clusters, clusters_i.cfg.e_min);

  // Pipeline checks
  `FSY_ASSERT(TrackDelay,
              track_valid_i |-> ##RESULT_STAGE result_token.valid && result_token.index == $past
              (track_index_i, RESULT_STAGE) && result_token.ctl == $past(track_ctl_i, RESULT_STAGE),
              clk_i, rst_ni)
  `FSY_ASSERT(DoneDelay, done_i |-> ##CALO_DELAY done_o && ctl_o == $past(ctl_i, CALO_DELAY),
              clk_i, rst_ni)
  `FSY_ASSERT(DoneFromInput, done_o |-> $past(done_i, CALO_DELAY), clk_i, rst_ni)
  `FSY_ASSERT(MatchedFromTrack, matched_o |-> $past(token.read, CALO_DELAY), clk_i, rst_ni)
  `FSY_ASSERT(MatchedCounted, done_o |-> $countones(result_o.matched)
                              == 32'(matched_out_q) + 32'(matched_o), clk_i, rst_ni)

  // Frames arrive whole and in release order, their tracks numbered from 0
  `FSY_ASSERT(LastTrackOfDone, track_valid_i && done_i |-> track_ctl_i == ctl_i, clk_i, rst_ni)
  `FSY_ASSERT(TrackOrder, track_valid_i |-> (TRACK_W + 1)'(track_index_i) == tracks_in_q, clk_i,
              rst_ni)
  `FSY_ASSERT(FrameWhole,
              (track_valid_i || done_i) && frame_open_q |-> token.ctl.slot == open_slot_q, clk_i,
              rst_ni)
  `FSY_ASSERT(DoneInOrder, done_i && done_seen_q |-> ctl_i.slot == next_slot_q, clk_i, rst_ni)

  // The copy of a slot comes before the frame's first track, and stays until the frame has left
  `FSY_ASSERT(CopiedBeforeTracks, track_valid_i || done_i |-> copied_q[token.ctl.slot], clk_i,
              rst_ni)
  `FSY_ASSERT_NEVER(CopyInUse, clusters_valid_i && in_use_q[clusters_ctl_i.slot], clk_i, rst_ni)

  // The copy follows the cluster rules of the frame's snapshot
  `FSY_ASSERT(
      CopyCauseRule,
      clusters_valid_i |-> clusters_i.present == (clusters_i.cause == CALO_NONE) && clusters_i.cause != calo_cause_e'(2'd3),
      clk_i, rst_ni)
  `FSY_ASSERT(CopyAbsentEmpty,
              clusters_valid_i && !clusters_i.present |-> clusters_i.qualify == '0, clk_i, rst_ni)
  `FSY_ASSERT(
      CopyQualifyRule,
      clusters_valid_i && clusters_i.cfg.enable && clusters_i.present |-> clusters_i.qualify == copy_qualify,
      clk_i, rst_ni)
  `FSY_ASSERT(CopyCountRule,
              clusters_valid_i && clusters_i.cfg.enable |-> 32'(clusters_i.count) == $countones
              (clusters_i.qualify), clk_i, rst_ni)

  // Result rules
  `FSY_ASSERT(ResultZeroDisabled, done_o && !result_o.enable |-> result_o == '0, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(IndexWithoutMatch, done_o && stray_index(result_o.matched, result_o.index),
                    clk_i, rst_ni)
  `FSY_ASSERT(MatchedBelowCount,
              done_o |-> 32'(result_o.matched) < (32'd1 << slot_tracks_q[ctl_o.slot]), clk_i,
              rst_ni)

  `FSY_ASSERT_KNOWN(InputsKnown, {track_valid_i, done_i, clusters_valid_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(TokenKnown, track_valid_i ? {track_i, track_index_i, track_ctl_i} : '0, clk_i,
                    rst_ni)
  `FSY_ASSERT_KNOWN(DoneKnown, done_i ? ctl_i : '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(CopyKnown, clusters_valid_i ? {clusters_ctl_i.slot, clusters_i} : '0, clk_i,
                    rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {done_o, matched_o}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ResultKnown, done_o ? {ctl_o, result_o} : '0, clk_i, rst_ni)

endmodule
