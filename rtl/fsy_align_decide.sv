// Sector frame decision

`include "fsy_assert.svh"

module fsy_align_decide
  import fsy_pkg::*;
#(
    localparam int unsigned RANK_W = 3
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         close_i,
    input  logic        [  LANES-1:0]                    taken_i,
    input  lane_event_t [  LANES-1:0]                    entry_i,
    input  logic        [  LANES-1:0]                    open_held_i,
    input  logic        [ RANK_W-1:0]                    rank_i,
    input  logic        [  LANES-1:0]                    late_i,
    input  logic        [  LANES-1:0]                    pending_valid_i,
    input  lane_code_e  [  LANES-1:0]                    pending_code_i,
    input  logic        [FRAME_W-1:0]                    expected_i,
    input  logic                                         expected_known_i,
    output logic                                         decided_o,
    output logic                                         discard_o,
    output logic        [  LANES-1:0]                    taken_o,
    output logic        [  LANES-1:0][LANE_BUFFER_W-1:0] buffer_o,
    output logic        [  LANES-1:0]                    keep_o,
    output frame_info_t                                  info_o
);

  // The close cycle compares every pair of taken completions. The next three stages rank them,
  // vote on the frame number and form the codes.

  localparam int unsigned STAGES = 3;
  localparam int unsigned VOTE_W = 3;
  localparam logic signed [TIME_W-1:0] SKEW = TIME_W'(SKEW_WINDOW);

  typedef logic [LANES-1:0][LANES-1:0] pairs_t;

  function automatic logic [RANK_W-1:0] count_ones(input logic [LANES-1:0] bits);
    logic [RANK_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count += RANK_W'(bits[lane]);
    end
    return count;
  endfunction

  // Stage 1 inputs
  pairs_t                                       before_d;
  pairs_t                                       far_d;
  pairs_t                                       same_d;
  logic        [  LANES-1:0]                    match_d;

  // Stage 1 registers
  logic        [ STAGES-1:0]                    stage_q;
  pairs_t                                       before_q;
  pairs_t                                       far_q;
  pairs_t                                       same_q;
  logic        [  LANES-1:0]                    match_q;
  logic        [  LANES-1:0]                    taken_q;
  logic        [  LANES-1:0]                    crc_ok_q;
  logic        [  LANES-1:0]                    seq_q;
  logic        [  LANES-1:0][LANE_BUFFER_W-1:0] buffer_q;
  logic        [  LANES-1:0][      FRAME_W-1:0] frame_q;
  logic        [  LANES-1:0][       TIME_W-1:0] stamp_q;
  logic        [  LANES-1:0]                    open_held_q;
  logic        [ RANK_W-1:0]                    rank_q;
  logic        [  LANES-1:0]                    late_q;
  logic        [  LANES-1:0]                    pending_valid_q;
  lane_code_e  [  LANES-1:0]                    pending_code_q;

  // Stage 2
  logic        [  LANES-1:0]                    reference;
  logic        [  LANES-1:0]                    skewed_d;
  logic        [  LANES-1:0]                    good_d;
  logic        [  LANES-1:0][       VOTE_W-1:0] votes_d;
  logic        [  LANES-1:0][      FRAME_W-1:0] difference_d;
  logic        [  LANES-1:0][      FRAME_W-1:0] last_d;
  logic        [  LANES-1:0]                    skewed_q;
  logic        [  LANES-1:0]                    good_q;
  logic        [  LANES-1:0][       VOTE_W-1:0] votes_q;
  logic        [  LANES-1:0][      FRAME_W-1:0] difference_q;
  logic        [  LANES-1:0][      FRAME_W-1:0] last_q;

  // Stage 3
  logic        [  LANES-1:0]                    best;
  logic        [  LANES-1:0]                    preferred;
  logic        [  LANES-1:0]                    settled;
  logic        [  LANES-1:0]                    winner_d;
  logic        [  LANES-1:0]                    latest_d;
  logic        [  LANES-1:0]                    winner_q;
  logic        [  LANES-1:0]                    latest_q;
  logic                                         any_good_q;

  // Stage 4
  logic        [FRAME_W-1:0]                    number;
  logic        [FRAME_W-1:0]                    difference;
  logic        [FRAME_W-1:0]                    last;
  logic        [ TIME_W-1:0]                    anchor;
  logic        [  LANES-1:0]                    agrees;
  lane_code_e  [  LANES-1:0]                    code;
  frame_info_t                                  info_d;
  frame_info_t                                  info_q;
  logic                                         decided_q;
  logic                                         discard_q;
  logic        [  LANES-1:0]                    keep_q;

  // Compare every pair of held completions
  always_comb begin
    before_d = '0;
    far_d = '0;
    same_d = '0;
    for (int i = 0; i < LANES; i++) begin
      same_d[i][i] = 1'b1;
      for (int j = i + 1; j < LANES; j++) begin
        logic signed [TIME_W-1:0] delta;
        delta = entry_i[j].stamp - entry_i[i].stamp;
        before_d[i][j] = delta >= 0;
        before_d[j][i] = delta < 0;
        far_d[i][j] = delta > SKEW;
        far_d[j][i] = delta < -SKEW;
        same_d[i][j] = entry_i[i].frame == entry_i[j].frame;
        same_d[j][i] = same_d[i][j];
      end
      match_d[i] = expected_known_i && entry_i[i].frame == expected_i;
    end
  end

  // Capture the window at its close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      before_q <= '0;
      far_q <= '0;
      same_q <= '0;
      match_q <= '0;
      taken_q <= '0;
      crc_ok_q <= '0;
      seq_q <= '0;
      buffer_q <= '0;
      frame_q <= '0;
      stamp_q <= '0;
      open_held_q <= '0;
      rank_q <= '0;
      late_q <= '0;
      pending_valid_q <= '0;
      pending_code_q <= {LANES{LANE_ABSENT}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], close_i};
      if (close_i) begin
        before_q <= before_d;
        far_q <= far_d;
        same_q <= same_d;
        match_q <= match_d;
        taken_q <= taken_i;
        for (int lane = 0; lane < LANES; lane++) begin
          crc_ok_q[lane] <= entry_i[lane].crc_ok;
          seq_q[lane] <= entry_i[lane].seq_error;
          buffer_q[lane] <= entry_i[lane].buffer;
          frame_q[lane] <= entry_i[lane].frame;
          stamp_q[lane] <= entry_i[lane].stamp;
        end
        open_held_q <= open_held_i;
        rank_q <= rank_i;
        late_q <= late_i;
        pending_valid_q <= pending_valid_i;
        pending_code_q <= pending_code_i;
      end
    end
  end

  // Find the reference and the skewed lanes, and count the votes
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [LANES-1:0] ahead;
      for (int i = 0; i < LANES; i++) begin
        ahead[i] = open_held_q[i] && before_q[i][j];
      end
      reference[j] = open_held_q[j] && count_ones(ahead) == rank_q;
    end
    for (int i = 0; i < LANES; i++) begin
      skewed_d[i] = taken_q[i] && |(reference & far_q[i]);
      good_d[i]   = taken_q[i] && crc_ok_q[i] && !skewed_d[i];
    end
    for (int i = 0; i < LANES; i++) begin
      votes_d[i] = count_ones(good_d & same_q[i]);
    end
  end

  // Subtract from the held numbers, so the wide head register only feeds compares at the close
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      difference_d[i] = frame_q[i] - expected_i;
      last_d[i] = frame_q[i] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skewed_q     <= '0;
      good_q       <= '0;
      votes_q      <= '0;
      difference_q <= '0;
      last_q       <= '0;
    end else if (stage_q[0]) begin
      skewed_q     <= skewed_d;
      good_q       <= good_d;
      votes_q      <= votes_d;
      difference_q <= difference_d;
      last_q       <= last_d;
    end
  end

  // Pick the plurality number, the expected one or the lowest lane on a tie
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      best[i] = good_q[i];
      for (int j = 0; j < LANES; j++) begin
        if (good_q[j] && votes_q[j] > votes_q[i]) begin
          best[i] = 1'b0;
        end
      end
    end
    preferred = best & match_q;
    winner_d  = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (preferred != '0 ? preferred[i] : best[i]) begin
        winner_d = '0;
        winner_d[i] = 1'b1;
      end
    end
  end

  // Take the latest completion that is not skewed as the anchor
  always_comb begin
    settled = taken_q & ~skewed_q;
    for (int i = 0; i < LANES; i++) begin
      latest_d[i] = settled[i];
      for (int j = 0; j < LANES; j++) begin
        if (j != i && settled[j] && !before_q[j][i]) begin
          latest_d[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q   <= '0;
      latest_q   <= '0;
      any_good_q <= 1'b0;
    end else if (stage_q[1]) begin
      winner_q   <= winner_d;
      latest_q   <= latest_d;
      any_good_q <= good_q != '0;
    end
  end

  // Select the winner's number and differences
  always_comb begin
    number = '0;
    difference = '0;
    last = '0;
    anchor = '0;
    for (int i = 0; i < LANES; i++) begin
      number |= frame_q[i] & {FRAME_W{winner_q[i]}};
      difference |= difference_q[i] & {FRAME_W{winner_q[i]}};
      last |= last_q[i] & {FRAME_W{winner_q[i]}};
      anchor |= stamp_q[i] & {TIME_W{latest_q[i]}};
      agrees[i] = |(winner_q & same_q[i]);
    end
    if (!any_good_q) begin
      number = expected_i;
      difference = '0;
    end
  end

  // Give each lane its code
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (taken_q[i] && skewed_q[i]) begin
        code[i] = LANE_SKEWED;
      end else if (taken_q[i] && !crc_ok_q[i]) begin
        code[i] = LANE_CRC;
      end else if (taken_q[i] && !agrees[i]) begin
        code[i] = LANE_MISALIGNED;
      end else if (taken_q[i]) begin
        code[i] = LANE_OK;
      end else if (late_q[i]) begin
        code[i] = LANE_LATE;
      end else if (pending_valid_q[i]) begin
        code[i] = pending_code_q[i];
      end else begin
        code[i] = LANE_ABSENT;
      end
    end
  end

  // Form the frame information
  always_comb begin
    info_d.frame = number;
    for (int i = 0; i < LANES; i++) begin
      info_d.lane_code[i] = code[i];
    end
    info_d.lane_seq = taken_q & seq_q;
    info_d.restart = expected_known_i && difference[FRAME_W-1];
    info_d.gap_valid = expected_known_i && !difference[FRAME_W-1] && difference != '0;
    info_d.gap_first = expected_i;
    info_d.gap_last = last;
    info_d.anchor = anchor;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
      discard_q <= 1'b0;
      keep_q <= '0;
      info_q <= '0;
    end else begin
      decided_q <= stage_q[2];
      if (stage_q[2]) begin
        discard_q <= !any_good_q && !expected_known_i;
        for (int i = 0; i < LANES; i++) begin
          keep_q[i] <= code[i] == LANE_OK;
        end
        info_q <= info_d;
      end
    end
  end

  assign decided_o = decided_q;
  assign discard_o = discard_q;
  assign taken_o = taken_q;
  assign buffer_o = buffer_q;
  assign keep_o = keep_q;
  assign info_o = info_q;

  // Ignore the fields the decision does not use
  logic unused_entry;
  always_comb begin
    unused_entry = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      unused_entry ^= ^{entry_i[lane].kind, entry_i[lane].cause, entry_i[lane].cadence_error};
    end
  end

  `FSY_ASSERT(OneInFlight, close_i |-> stage_q == '0 && !decided_q, clk_i, rst_ni)
  `FSY_ASSERT(OpenLanesTaken, stage_q[0] |-> (open_held_q & ~taken_q) == '0, clk_i, rst_ni)
  `FSY_ASSERT(OneReference, stage_q[0] |-> $onehot(reference), clk_i, rst_ni)
  `FSY_ASSERT(OneWinner, stage_q[1] |-> $onehot0(winner_d), clk_i, rst_ni)
  `FSY_ASSERT(OneAnchor, stage_q[1] |-> $onehot(latest_d), clk_i, rst_ni)
  `FSY_ASSERT(TakenHasCompletion, close_i |-> taken_i != '0, clk_i, rst_ni)
  `FSY_ASSERT(ExpectedHeldAfterClose, stage_q[0] |-> $stable(expected_i), clk_i, rst_ni)

endmodule
