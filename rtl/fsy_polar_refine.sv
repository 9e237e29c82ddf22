// Polar-angle refinement

`include "fsy_assert.svh"

module fsy_polar_refine
  import fsy_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Fitter
    input  logic                                 track_valid_i,
    input  logic         [$clog2(TRACK_CAP)-1:0] track_index_i,
    input  track_t                               track_i,
    input  frame_ctl_t                           track_ctl_i,
    input  logic                                 fit_done_i,
    input  frame_ctl_t                           fit_ctl_i,
    // Record formatter
    output logic                                 track_valid_o,
    output logic         [$clog2(TRACK_CAP)-1:0] track_index_o,
    output track_t                               track_o,
    output frame_ctl_t                           track_ctl_o,
    output logic                                 done_o,
    output frame_ctl_t                           ctl_o,
    output polar_flags_t                         flags_o,
    // Table window, scrubber, initializer
    input  cfg_req_t                             cfg_req_i,
    output cfg_rsp_t                             cfg_rsp_o,
    input  scrub_req_t                           scrub_req_i,
    output logic                                 scrub_ready_o,
    output scrub_rsp_t                           scrub_rsp_o,
    output logic                                 init_done_o,
    // Counter events
    output logic                                 sec_o,
    output logic                                 ded_o
);

  // A track and a done travel together down one token pipeline, so the done of a frame leaves
  // with or after its last track. The fraction f is placed in the top sa bits of a 15-bit field
  // before the read, so (S f) >>> sa is the product's bits from 15 up and no variable shift
  // follows the table word. Adding p + V in at bit 15 before that shift is exact.

  localparam int unsigned TRACK_W = $clog2(TRACK_CAP);
  localparam int unsigned BANKS = 2;
  localparam int unsigned ROW_W = $clog2(BANKS * POLAR_WORDS);
  localparam int unsigned DIFF_W = CODE_W + 1;
  localparam int unsigned FRACTION_W = 2 ** POLAR_SHIFT_W - 1;
  localparam int unsigned PIECES = 8;
  localparam int unsigned PIECE_W = 2;
  localparam int unsigned PIECE_PRODUCT_W = CODE_W + PIECE_W + 1;
  localparam int unsigned HALF_W = PIECES / 2 * PIECE_W;
  localparam int unsigned HALF_PRODUCT_W = CODE_W + HALF_W;
  localparam int unsigned TOTAL_W = CODE_W + FRACTION_W + 2;
  localparam int unsigned REFINED_W = CODE_W + 2;
  localparam int unsigned BIN_MAX = POLAR_BINS - 1;
  localparam int unsigned READ_STAGE = 1;
  localparam int unsigned WORD_STAGE = 3;
  localparam int unsigned RESULT_STAGE = WORD_STAGE + 2;
  localparam logic signed [REFINED_W-1:0] CODE_MAX = REFINED_W'((1 << (CODE_W - 1)) - 1);
  localparam logic signed [REFINED_W-1:0] CODE_MIN = -REFINED_W'(1 << (CODE_W - 1));

  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [FRACTION_W-1:0] fraction_t;
  typedef logic signed [PIECE_PRODUCT_W-1:0] piece_product_t;
  typedef logic signed [HALF_PRODUCT_W-1:0] half_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [REFINED_W-1:0] sum_t;

  typedef struct packed {
    logic valid;
    logic done;
    logic read;
    logic [TRACK_W-1:0] index;
    track_t track;
    frame_ctl_t ctl;
  } polar_token_t;

  // Form the token; the fitter's last track may share the cycle of its done
  polar_token_t token;

  assign token = '{
          valid: track_valid_i,
          done: fit_done_i,
          read: track_valid_i && track_ctl_i.cfg.polar_on && !track_i.coef_error,
          index: track_index_i,
          track: track_i,
          ctl: track_valid_i ? track_ctl_i : fit_ctl_i
      };

  polar_token_t [RESULT_STAGE-1:0] token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[RESULT_STAGE-2:0], token};
    end
  end

  // The package's delay must match the stages below
  if (POLAR_DELAY != RESULT_STAGE + 1) begin : g_delay_mismatch
    $error("POLAR_DELAY must be %0d", RESULT_STAGE + 1);
  end

  // Keep the table and the bin words of both banks
  logic                          table_valid;
  logic        [AXIL_DATA_W-1:0] table_word;
  logic                          table_single;
  logic                          table_double;
  logic                          table_read;
  logic        [      ROW_W-1:0] table_row;
  polar_bins_t [      BANKS-1:0] bank_bins;
  logic        [      BANKS-1:0] bank_busy;

  fsy_polar_store u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (table_read),
      .read_row_i   (table_row),
      .read_valid_o (table_valid),
      .read_data_o  (table_word),
      .read_single_o(table_single),
      .read_double_o(table_double),
      .bins_o       (bank_bins),
      .bank_busy_i  (bank_busy),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .scrub_req_i  (scrub_req_i),
      .scrub_ready_o(scrub_ready_o),
      .scrub_rsp_o  (scrub_rsp_o),
      .init_done_o  (init_done_o)
  );

  // Stage 0: subtract the bases of both banks
  // Both differences are kept, so the widely fanned-out bank bit selects them a stage later and
  // stays off the subtractors' carry chains.
  diff_t [        BANKS-1:0] polar_diff_q;
  diff_t [        BANKS-1:0] azimuth_diff_q;
  logic  [POLAR_SHIFT_W-1:0] polar_shift_q;
  logic  [POLAR_SHIFT_W-1:0] azimuth_shift_q;

  always_ff @(posedge clk_i) begin
    if (token.read) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        polar_diff_q[b] <= diff_t'($signed(
            track_i.polar
        )) - diff_t'($signed(
            bank_bins[b].polar_base
        ));
        azimuth_diff_q[b] <= diff_t'($signed(
            track_i.azimuth
        )) - diff_t'($signed(
            bank_bins[b].azimuth_base
        ));
      end
      polar_shift_q   <= bank_bins[track_ctl_i.table_bank].polar_shift;
      azimuth_shift_q <= bank_bins[track_ctl_i.table_bank].azimuth_shift;
    end
  end

  // Stage 1: clamp the bins, align the fraction and read the table
  diff_t                       polar_diff;
  diff_t                       azimuth_diff;
  diff_t                       polar_step;
  diff_t                       azimuth_step;
  logic      [POLAR_BIN_W-1:0] polar_bin;
  logic      [POLAR_BIN_W-1:0] azimuth_bin;
  fraction_t                   fraction;
  fraction_t                   fraction_mask;
  fraction_t                   fraction_bits;

  always_comb begin
    polar_diff = polar_diff_q[token_q[READ_STAGE-1].ctl.table_bank];
    azimuth_diff = azimuth_diff_q[token_q[READ_STAGE-1].ctl.table_bank];
    polar_step = polar_diff >>> polar_shift_q;
    azimuth_step = azimuth_diff >>> azimuth_shift_q;

    // The top fraction bits hold the low sa bits of the offset, the largest fraction is all ones
    fraction_mask = {FRACTION_W{1'b1}} << ~azimuth_shift_q;
    fraction_bits = fraction_t'(azimuth_diff) << ~azimuth_shift_q;

    if (polar_step < 0) begin
      polar_bin = '0;
    end else if (polar_step > diff_t'(BIN_MAX)) begin
      polar_bin = POLAR_BIN_W'(BIN_MAX);
    end else begin
      polar_bin = POLAR_BIN_W'(polar_step);
    end

    if (azimuth_step < 0) begin
      azimuth_bin = '0;
      fraction = '0;
    end else if (azimuth_step > diff_t'(BIN_MAX)) begin
      azimuth_bin = POLAR_BIN_W'(BIN_MAX);
      fraction = fraction_mask;
    end else begin
      azimuth_bin = POLAR_BIN_W'(azimuth_step);
      fraction = fraction_bits;
    end
  end

  assign table_read = token_q[READ_STAGE-1].read;
  assign table_row  = {token_q[READ_STAGE-1].ctl.table_bank, polar_bin, azimuth_bin};

  // Carry the fraction over the read
  fraction_t [WORD_STAGE-READ_STAGE-1:0] fraction_q;

  always_ff @(posedge clk_i) begin
    fraction_q <= {fraction_q[WORD_STAGE-READ_STAGE-2:0], fraction};
  end

  // Stage 3: multiply by pieces of the fraction, and add the value to the code
  code_t                               slope;
  code_t                               value;
  logic           [PIECES*PIECE_W-1:0] fraction_padded;
  piece_product_t [        PIECES-1:0] piece_q;
  diff_t                               base_sum_q;
  logic                                piece_double_q;

  assign value = $signed(table_word[CODE_W-1:0]);
  assign slope = $signed(table_word[2*CODE_W-1:CODE_W]);
  assign fraction_padded = (PIECES * PIECE_W)'(fraction_q[WORD_STAGE-READ_STAGE-1]);

  always_ff @(posedge clk_i) begin
    if (token_q[WORD_STAGE-1].read) begin
      for (int unsigned k = 0; k < PIECES; k++) begin
        piece_q[k] <= slope * $signed({1'b0, fraction_padded[k*PIECE_W+:PIECE_W]});
      end
      base_sum_q <= diff_t'($signed(token_q[WORD_STAGE-1].track.polar)) + diff_t'(value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_double_q <= 1'b0;
      sec_o <= 1'b0;
      ded_o <= 1'b0;
    end else begin
      piece_double_q <= table_valid && table_double;
      sec_o <= table_valid && table_single;
      ded_o <= table_valid && table_double;
    end
  end

  // Stage 4: sum the products of the low and high fraction bytes
  half_t [1:0] half_d;
  half_t [1:0] half_q;
  diff_t       product_base_q;
  logic        product_double_q;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      half_d[h] = '0;
      for (int unsigned k = 0; k < PIECES / 2; k++) begin
        half_d[h] += half_t'(piece_q[h*PIECES/2+k]) <<< (k * PIECE_W);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_q[WORD_STAGE].read) begin
      half_q <= half_d;
      product_base_q <= base_sum_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_double_q <= 1'b0;
    end else begin
      product_double_q <= piece_double_q;
    end
  end

  // Stage 5: add the correction, saturate, and zero the codes of a damaged word
  polar_token_t result_token;
  total_t       total;
  sum_t         refined_sum;
  logic         refined_saturated;
  track_t       track;

  assign result_token = token_q[RESULT_STAGE-1];

  always_comb begin
    total = total_t'(half_q[0]) + (total_t'(half_q[1]) <<< HALF_W) +
        (total_t'(product_base_q) <<< FRACTION_W);
    refined_sum = sum_t'(total >>> FRACTION_W);
    refined_saturated = refined_sum > CODE_MAX || refined_sum < CODE_MIN;

    track = result_token.track;
    if (result_token.read) begin
      if (product_double_q) begin
        track.momentum = '0;
        track.polar = '0;
        track.azimuth = '0;
        track.coef_error = 1'b1;
        track.saturated = 1'b0;
      end else begin
        if (refined_sum > CODE_MAX) begin
          track.polar = CODE_W'(CODE_MAX);
        end else if (refined_sum < CODE_MIN) begin
          track.polar = CODE_W'(CODE_MIN);
        end else begin
          track.polar = CODE_W'(refined_sum);
        end
        track.saturated = result_token.track.saturated || refined_saturated;
      end
    end
  end

  // Gather the frame's table errors at the result stage
  logic         result_sec_q;
  polar_flags_t frame_flags_q;
  polar_flags_t result_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_sec_q <= 1'b0;
    end else begin
      result_sec_q <= sec_o;
    end
  end

  always_comb begin
    result_flags = frame_flags_q;
    if (result_token.read) begin
      result_flags.polar_sec |= result_sec_q;
      result_flags.polar_ded |= product_double_q;
    end
  end

  // Output registers
  logic                       track_valid_q;
  logic         [TRACK_W-1:0] track_index_q;
  track_t                     track_q;
  frame_ctl_t                 track_ctl_q;
  logic                       done_q;
  frame_ctl_t                 ctl_q;
  polar_flags_t               flags_q;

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

  // Count the frames of each bank inside the unit, from the first track or done in to the done out
  logic                  frame_open_q;
  logic                  frame_enter;
  logic [BANKS-1:0][3:0] bank_frames_q;

  assign frame_enter = (track_valid_i || fit_done_i) && !frame_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q  <= 1'b0;
      bank_frames_q <= '0;
    end else begin
      if (fit_done_i) begin
        frame_open_q <= 1'b0;
      end else if (track_valid_i) begin
        frame_open_q <= 1'b1;
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        bank_frames_q[b] <= bank_frames_q[b] +
            4'(frame_enter && token.ctl.table_bank == 1'(b)) -
            4'(done_q && ctl_q.table_bank == 1'(b));
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_busy
    assign bank_busy[b] = bank_frames_q[b] != '0;
  end

  // Pipeline checks
  `FSY_ASSERT(TrackDelay, track_valid_i |-> ##POLAR_DELAY track_valid_o && track_index_o == $past
                          (track_index_i, POLAR_DELAY) && track_ctl_o == $past(track_ctl_i,
                                                                               POLAR_DELAY), clk_i,
              rst_ni)
  `FSY_ASSERT(TrackFromInput, track_valid_o |-> $past(track_valid_i, POLAR_DELAY), clk_i, rst_ni)
  `FSY_ASSERT(DoneDelay, fit_done_i |-> ##POLAR_DELAY done_o && ctl_o == $past(fit_ctl_i,
                                                                               POLAR_DELAY), clk_i,
              rst_ni)
  `FSY_ASSERT(DoneFromInput, done_o |-> $past(fit_done_i, POLAR_DELAY), clk_i, rst_ni)
  `FSY_ASSERT(LastTrackOfDone, track_valid_i && fit_done_i |-> track_ctl_i == fit_ctl_i, clk_i,
              rst_ni)
  `FSY_ASSERT(WordAligned, table_valid == token_q[WORD_STAGE-1].read, clk_i, rst_ni)
  `FSY_ASSERT(UnreadUnchanged, track_valid_o && !$past(token.read, POLAR_DELAY)
                               |-> track_o == $past(track_i, POLAR_DELAY), clk_i, rst_ni)
  `FSY_ASSERT(ReadKeepsFields, track_valid_o |-> track_o.road == $past(track_i.road, POLAR_DELAY)
                               && track_o.refined == $past(track_i.refined, POLAR_DELAY), clk_i,
              rst_ni)
  `FSY_ASSERT(
      DedZeroCodes,
      track_valid_o && $past(token.read, POLAR_DELAY)
      && track_o.coef_error |-> track_o.momentum == '0 && track_o.polar == '0 && track_o.azimuth == '0 && !track_o.saturated,
      clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrameCountWrap, frame_enter && bank_frames_q[token.ctl.table_bank] == '1,
                    clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(InputsKnown, {track_valid_i, fit_done_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(TokenKnown, track_valid_i ? {track_i, track_ctl_i} : '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {track_valid_o, done_o, sec_o, ded_o}, clk_i, rst_ni)

endmodule
