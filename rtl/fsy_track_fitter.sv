// Track fitter

`include "fsy_assert.svh"

module fsy_track_fitter
  import fsy_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                match_valid_i,
    input  match_t                                              match_i,
    input  logic       [$clog2(TRACK_CAP)-1:0]                  match_index_i,
    input  logic                                                link_done_i,
    input  frame_ctl_t                                          link_ctl_i,
    output logic                                                corr_read_o,
    output logic       [           SLOT_W-1:0]                  corr_slot_o,
    output logic       [          REGIONS-1:0][SEG_INDEX_W-1:0] corr_index_o,
    input  rseg_corr_t [          REGIONS-1:0]                  corr_i,
    output logic                                                track_valid_o,
    output logic       [$clog2(TRACK_CAP)-1:0]                  track_index_o,
    output track_t                                              track_o,
    output frame_ctl_t                                          track_ctl_o,
    output logic                                                done_o,
    output frame_ctl_t                                          ctl_o,
    output fit_flags_t                                          flags_o,
    input  cfg_req_t                                            cfg_req_i,
    output cfg_rsp_t                                            cfg_rsp_o,
    input  scrub_req_t                                          scrub_req_i,
    output logic                                                scrub_ready_o,
    output scrub_rsp_t                                          scrub_rsp_o,
    output logic                                                init_done_o,
    output logic       [                  3:0]                  sec_count_o,
    output logic       [                  3:0]                  ded_count_o
);

  // A link done strobe travels down the pipeline behind the frame's last match, so done_o
  // follows the frame's last track.

  localparam int unsigned TRACK_W = $clog2(TRACK_CAP);
  localparam int unsigned STORE_DELAY = 3;
  localparam int unsigned STAGES = STORE_DELAY + 3;
  localparam int unsigned TERMS_PER_CODE = FIT_TERMS + 1;
  localparam int unsigned PRODUCT_W = COEF_W + OFFSET_W;
  localparam int unsigned OFFSET_LOW_W = OFFSET_W / 2 + 1;
  localparam int unsigned LOW_PRODUCT_W = COEF_W + OFFSET_LOW_W + 1;
  localparam int unsigned HIGH_PRODUCT_W = COEF_W + OFFSET_W - OFFSET_LOW_W;
  localparam int unsigned ACC_W = PRODUCT_W + 3;
  localparam int unsigned SHIFTED_W = ACC_W - FIT_FRAC;
  localparam logic [FIT_FRAC-1:0] ROUND_HALF = FIT_FRAC'(1) << (FIT_FRAC - 1);
  localparam logic signed [SHIFTED_W-1:0] CODE_MAX = SHIFTED_W'((1 << (CODE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] CODE_MIN = -SHIFTED_W'(1 << (CODE_W - 1));

  typedef struct packed {
    logic valid;
    logic done;
    logic [TRACK_W-1:0] index;
    road_addr_t road;
    frame_ctl_t ctl;
  } fit_token_t;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Read the class row of each match
  fit_token_t fit_token;

  assign fit_token = '{
          valid: match_valid_i,
          done: link_done_i,
          index: match_index_i,
          road: match_i.road,
          ctl: link_ctl_i
      };

  logic [COEF_WORDS-1:0][AXIL_DATA_W-1:0] coef_word;
  logic                                   coef_valid;
  logic [COEF_WORDS-1:0]                  coef_single;
  logic [COEF_WORDS-1:0]                  coef_double;

  fsy_coef_store u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (match_valid_i),
      .read_row_i   ({link_ctl_i.table_bank, match_i.class_id}),
      .read_valid_o (coef_valid),
      .read_data_o  (coef_word),
      .read_single_o(coef_single),
      .read_double_o(coef_double),
      .sec_count_o  (sec_count_o),
      .ded_count_o  (ded_count_o),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .scrub_req_i  (scrub_req_i),
      .scrub_ready_o(scrub_ready_o),
      .scrub_rsp_o  (scrub_rsp_o),
      .init_done_o  (init_done_o)
  );

  // Carry the tokens and offsets over the store read
  fit_token_t [STAGES:0] token_q;
  offset_t [STORE_DELAY-1:0][FIT_TERMS-1:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[STAGES-1:0], fit_token};
    end
  end

  always_ff @(posedge clk_i) begin
    offset_q <= {offset_q[STORE_DELAY-2:0], match_i.offset};
  end

  // Split the words into coefficients
  coef_t [CODES-1:0][TERMS_PER_CODE-1:0] coef;

  always_comb begin
    for (int unsigned c = 0; c < CODES; c++) begin
      for (int unsigned t = 0; t < TERMS_PER_CODE; t++) begin
        coef[c][t] = coef_word[(c*TERMS_PER_CODE+t)/2][((c*TERMS_PER_CODE+t)%2)*COEF_W+:COEF_W];
      end
    end
  end

  // Multiply stage
  // Each product is taken in two halves, the offset's unsigned low bits and its
  // signed high bits, and the halves are added in the next stage. A whole
  // 16 x 9 product with its carry chain does not fit one cycle at the slow corner.
  coef_t         [CODES-1:0]                base_split_q;
  low_product_t  [CODES-1:0][FIT_TERMS-1:0] low_q;
  high_product_t [CODES-1:0][FIT_TERMS-1:0] high_q;
  logic                                     split_sec_q;
  logic                                     split_ded_q;

  always_ff @(posedge clk_i) begin
    if (coef_valid) begin
      for (int unsigned c = 0; c < CODES; c++) begin
        base_split_q[c] <= coef[c][0];
        for (int unsigned t = 0; t < FIT_TERMS; t++) begin
          low_q[c][t] <= coef[c][t+1] * $signed(
              {1'b0, offset_q[STORE_DELAY-1][t][OFFSET_LOW_W-1:0]}
          );
          high_q[c][t] <= coef[c][t+1] * $signed(
              offset_q[STORE_DELAY-1][t][OFFSET_W-1:OFFSET_LOW_W]
          );
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_sec_q <= 1'b0;
      split_ded_q <= 1'b0;
    end else begin
      split_sec_q <= coef_valid && |coef_single;
      split_ded_q <= coef_valid && |coef_double;
    end
  end

  // Product stage
  coef_t    [CODES-1:0]                base_q;
  product_t [CODES-1:0][FIT_TERMS-1:0] product_q;
  logic                                product_sec_q;
  logic                                product_ded_q;

  always_ff @(posedge clk_i) begin
    if (token_q[STORE_DELAY].valid) begin
      for (int unsigned c = 0; c < CODES; c++) begin
        base_q[c] <= base_split_q[c];
        for (int unsigned t = 0; t < FIT_TERMS; t++) begin
          product_q[c][t] <= (product_t'(high_q[c][t]) <<< OFFSET_LOW_W) + product_t'(low_q[c][t]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_sec_q <= 1'b0;
      product_ded_q <= 1'b0;
    end else begin
      product_sec_q <= split_sec_q;
      product_ded_q <= split_ded_q;
    end
  end

  // First sum stage, with the rounding half folded into the base
  acc_t [CODES-1:0][2:0] partial_q;
  logic                  partial_sec_q;
  logic                  partial_ded_q;

  always_ff @(posedge clk_i) begin
    if (token_q[STORE_DELAY+1].valid) begin
      for (int unsigned c = 0; c < CODES; c++) begin
        partial_q[c][0] <= acc_t'($signed(
            {base_q[c], ROUND_HALF}
        )) + acc_t'(product_q[c][0]) + acc_t'(product_q[c][1]);
        partial_q[c][1] <= acc_t'(product_q[c][2]) + acc_t'(product_q[c][3]);
        partial_q[c][2] <= acc_t'(product_q[c][4]) + acc_t'(product_q[c][5]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_sec_q <= 1'b0;
      partial_ded_q <= 1'b0;
    end else begin
      partial_sec_q <= product_sec_q;
      partial_ded_q <= product_ded_q;
    end
  end

  // Second sum stage
  acc_t [CODES-1:0] acc_q;
  logic             acc_sec_q;
  logic             acc_ded_q;

  always_ff @(posedge clk_i) begin
    if (token_q[STORE_DELAY+2].valid) begin
      for (int unsigned c = 0; c < CODES; c++) begin
        acc_q[c] <= partial_q[c][0] + partial_q[c][1] + partial_q[c][2];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sec_q <= 1'b0;
      acc_ded_q <= 1'b0;
    end else begin
      acc_sec_q <= partial_sec_q;
      acc_ded_q <= partial_ded_q;
    end
  end

  // Shift, saturate, and zero the codes of a damaged class
  fit_token_t                         result_token;
  logic       [CODES-1:0][CODE_W-1:0] code;
  logic       [CODES-1:0]             saturated;
  track_t                             track;

  assign result_token = token_q[STAGES];

  assign corr_read_o  = 1'b0;
  assign corr_slot_o  = '0;
  assign corr_index_o = '0;

  logic unused_corr;
  assign unused_corr = ^{corr_i, match_i.rseg_index};

  always_comb begin
    for (int unsigned c = 0; c < CODES; c++) begin
      logic signed [SHIFTED_W-1:0] shifted;
      shifted = SHIFTED_W'(acc_q[c] >>> FIT_FRAC);
      saturated[c] = shifted > CODE_MAX || shifted < CODE_MIN;
      if (shifted > CODE_MAX) begin
        code[c] = CODE_W'(CODE_MAX);
      end else if (shifted < CODE_MIN) begin
        code[c] = CODE_W'(CODE_MIN);
      end else begin
        code[c] = CODE_W'(shifted);
      end
    end
    track = '0;
    track.road = result_token.road;
    track.coef_error = acc_ded_q;
    if (!acc_ded_q) begin
      track.momentum = code[0];
      track.polar = code[1];
      track.azimuth = code[2];
      track.saturated = |saturated;
    end
  end

  // Output registers
  logic                     track_valid_q;
  logic       [TRACK_W-1:0] track_index_q;
  track_t                   track_q;
  frame_ctl_t               track_ctl_q;
  logic                     done_q;
  frame_ctl_t               ctl_q;
  fit_flags_t               flags_q;
  fit_flags_t               frame_flags_q;
  fit_flags_t               result_flags;

  always_comb begin
    result_flags = frame_flags_q;
    if (result_token.valid) begin
      result_flags.coef_sec |= acc_sec_q;
      result_flags.coef_ded |= acc_ded_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= 1'b0;
      track_index_q <= '0;
      track_q       <= '0;
      track_ctl_q   <= '0;
      done_q        <= 1'b0;
      ctl_q         <= '0;
      flags_q       <= '0;
      frame_flags_q <= '0;
    end else begin
      track_valid_q <= result_token.valid;
      done_q <= result_token.done;
      if (result_token.valid) begin
        track_index_q <= result_token.index;
        track_q       <= track;
        track_ctl_q   <= result_token.ctl;
      end
      if (result_token.done) begin
        ctl_q         <= result_token.ctl;
        flags_q       <= result_flags;
        frame_flags_q <= '0;
      end else begin
        frame_flags_q <= result_flags;
      end
    end
  end

  assign track_valid_o = track_valid_q;
  assign track_index_o = track_index_q;
  assign track_o = track_q;
  assign track_ctl_o = track_ctl_q;
  assign done_o = done_q;
  assign ctl_o = ctl_q;
  assign flags_o = flags_q;

  // Pipeline checks
  `FSY_ASSERT(ReadAligned, coef_valid == token_q[STORE_DELAY-1].valid, clk_i, rst_ni)
  `FSY_ASSERT(TracksInOrder, track_valid_q && $past(track_valid_q) && !$past(done_q)
                             |-> track_index_q == $past(track_index_q) + 1'b1, clk_i, rst_ni)
  `FSY_ASSERT(
      DedZeroCodes,
      track_valid_q && track_q.coef_error |-> track_q.momentum == '0 && track_q.polar == '0 && track_q.azimuth == '0 && !track_q.saturated,
      clk_i, rst_ni)
  `FSY_ASSERT(CtlSteadyInFrame, match_valid_i && $past(match_valid_i) |-> link_ctl_i == $past
                                (link_ctl_i), clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(InputsKnown, {match_valid_i, link_done_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {track_valid_o, done_o}, clk_i, rst_ni)

endmodule
