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
  // follows the frame's last track. The corrections are read with the class row and the offsets
  // are formed while the row is still in the store pipeline, so they cost no stage.

  localparam int unsigned TRACK_W = $clog2(TRACK_CAP);
  localparam int unsigned STORE_DELAY = 3;
  localparam int unsigned STAGES = STORE_DELAY + 3;
  localparam int unsigned TERMS_PER_CODE = FIT_TERMS + 1;
  localparam int unsigned WIDE_OFFSET_W = FIT_OFFSET_W + 1;
  localparam int unsigned PRODUCT_W = COEF_W + FIT_OFFSET_W;
  localparam int unsigned ACC_W = PRODUCT_W + 3;
  localparam int unsigned LOW_W = (ACC_W + 1) / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned BASE_W = COEF_W + FIT_SCALE;
  localparam int unsigned DIGITS = FIT_OFFSET_W / 2;
  localparam int unsigned PRODUCT_ROWS = DIGITS + 2;
  localparam int unsigned PRODUCT_SLOTS = 3 * PRODUCT_ROWS - 4;
  localparam int unsigned TOTAL_ROWS = 2 * FIT_TERMS + 1;
  localparam int unsigned TOTAL_SLOTS = 3 * TOTAL_ROWS - 4;
  localparam int unsigned SHIFTED_W = ACC_W - FIT_SCALE;
  localparam logic [FIT_SCALE-1:0] ROUND_HALF = FIT_SCALE'(1) << (FIT_SCALE - 1);
  localparam int unsigned AXIAL = 0;
  localparam int unsigned STEREO = 1;
  localparam int unsigned INNER = 0;
  localparam int unsigned MIDDLE = 1;
  localparam int unsigned OUTER = 2;
  localparam int CORR_MIN = -(1 << (NOMINAL_W - 1)) - ((1 << DISTANCE_W) - 1);
  localparam int CORR_MAX = (1 << (NOMINAL_W - 1)) - 1 + (1 << (NOMINAL_W - 1));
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
  typedef logic signed [CORR_W-1:0] corr_value_t;
  typedef logic signed [WIDE_OFFSET_W-1:0] wide_offset_t;
  typedef logic signed [FIT_OFFSET_W-1:0] fit_offset_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic negative;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [DIGITS-1:0] digits_t;

  typedef logic [ACC_W-1:0] word_t;

  typedef struct packed {
    word_t sum_word;
    word_t carry_word;
  } carry_save_t;

  typedef struct packed {
    logic [PRODUCT_W-1:0] sum_word;
    logic [PRODUCT_W-1:0] carry_word;
  } product_pair_t;

  typedef logic [LOW_W:0] low_t;

  typedef struct packed {
    logic [HIGH_W-1:0] sum_word;
    logic [HIGH_W-1:0] carry_word;
  } high_pair_t;

  // Sum the weights of the rows' inverted sign bits
  function automatic logic [PRODUCT_W-1:0] row_bias();
    logic [PRODUCT_W-1:0] bias;
    bias = '0;
    for (int unsigned d = 0; d < DIGITS; d++) begin
      bias[COEF_W+2*d] = 1'b1;
    end
    return bias;
  endfunction

  localparam logic [PRODUCT_W-1:0] ROW_BIAS = row_bias();
  localparam logic [BASE_W-1:0] BASE_BIAS = BASE_W'(1) << (BASE_W - 1);
  localparam acc_t SUM_BIAS = -(acc_t'(FIT_TERMS) * acc_t'(ROW_BIAS) + acc_t'(BASE_BIAS));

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

  // Read the corrections of the match's three region segments
  assign corr_read_o  = match_valid_i;
  assign corr_slot_o  = link_ctl_i.slot;
  assign corr_index_o = match_i.rseg_index;

  // Carry the tokens and cell offsets over the store read
  fit_token_t [STAGES:0] token_q;
  offset_t [1:0][FIT_TERMS-1:0] offset_q;
  logic [REGIONS-1:0] halo_q;
  rseg_corr_t [REGIONS-1:0] corr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[STAGES-1:0], fit_token};
    end
  end

  // Give a halo segment no correction, whatever the read returned for its index
  always_ff @(posedge clk_i) begin
    offset_q <= {offset_q[0], match_i.offset};
    halo_q   <= match_i.halo;
    if (token_q[0].valid) begin
      for (int unsigned r = 0; r < REGIONS; r++) begin
        corr_q[r] <= halo_q[r] ? '0 : corr_i[r];
      end
    end
  end

  // Form the offsets in 1/16 cell from the cell offsets and the corrections
  function automatic wide_offset_t fit_term(input offset_t cells, input corr_value_t plus,
                                            input corr_value_t minus);
    return (wide_offset_t'(cells) <<< SUBCELL_BITS) + wide_offset_t'(plus) - wide_offset_t'(minus);
  endfunction

  wide_offset_t [FIT_TERMS-1:0] wide_offset;
  fit_offset_t  [FIT_TERMS-1:0] fit_offset;
  logic         [FIT_TERMS-1:0] offset_overflow;
  logic                         all_refined;

  always_comb begin
    corr_value_t inner_axial;
    corr_value_t inner_stereo;
    corr_value_t middle_axial;
    corr_value_t middle_stereo;
    corr_value_t outer_axial;
    corr_value_t outer_stereo;

    inner_axial = $signed(corr_q[INNER][AXIAL].value);
    inner_stereo = $signed(corr_q[INNER][STEREO].value);
    middle_axial = $signed(corr_q[MIDDLE][AXIAL].value);
    middle_stereo = $signed(corr_q[MIDDLE][STEREO].value);
    outer_axial = $signed(corr_q[OUTER][AXIAL].value);
    outer_stereo = $signed(corr_q[OUTER][STEREO].value);

    wide_offset[0] = fit_term(offset_q[1][0], inner_axial, '0);
    wide_offset[1] = fit_term(offset_q[1][1], inner_stereo, inner_axial);
    wide_offset[2] = fit_term(offset_q[1][2], middle_axial, inner_axial);
    wide_offset[3] = fit_term(offset_q[1][3], middle_stereo, middle_axial);
    wide_offset[4] = fit_term(offset_q[1][4], outer_axial, inner_axial);
    wide_offset[5] = fit_term(offset_q[1][5], outer_stereo, outer_axial);

    for (int unsigned t = 0; t < FIT_TERMS; t++) begin
      fit_offset[t] = fit_offset_t'(wide_offset[t]);
      offset_overflow[t] = wide_offset[t][FIT_OFFSET_W] != wide_offset[t][FIT_OFFSET_W-1];
    end

    all_refined = 1'b1;
    for (int unsigned r = 0; r < REGIONS; r++) begin
      all_refined &= corr_q[r][AXIAL].refined && corr_q[r][STEREO].refined;
    end
  end

  // Recode the offsets into radix-4 Booth digits
  // The digits are registered rather than the offsets, so that the multiply stage starts at its
  // selects. Each select drives one bit of every code's row.
  function automatic digits_t booth_digits(input fit_offset_t offset);
    logic    [FIT_OFFSET_W:0] groups;
    digits_t                  digits;

    groups = {offset, 1'b0};
    for (int unsigned d = 0; d < DIGITS; d++) begin
      logic [2:0] group;
      group = groups[2*d+:3];
      digits[d].one = group[1] ^ group[0];
      digits[d].two = (group[2] ^ group[1]) && !(group[1] ^ group[0]);
      digits[d].negative = group[2] && !(group[1] && group[0]);
    end
    return digits;
  endfunction

  digits_t [FIT_TERMS-1:0] digits_q;
  logic [STAGES:STORE_DELAY-1] refined_q;

  always_ff @(posedge clk_i) begin
    if (token_q[1].valid) begin
      for (int unsigned t = 0; t < FIT_TERMS; t++) begin
        digits_q[t] <= booth_digits(fit_offset[t]);
      end
    end
    refined_q <= {refined_q[STAGES-1:STORE_DELAY-1], all_refined};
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
  // Each product leaves this stage as a sum word and a carry word from 3:2 compressors alone, so
  // no carry chain runs here. A digit's row is the coefficient, its double or zero, inverted for a
  // negative digit, and one more row holds the negation bits. The first product also takes the
  // base with its rounding half. Every row holds its sign bit inverted instead of sign-extended,
  // and the sum stage takes the bias that this adds back out.
  function automatic carry_save_t compress(input word_t first, input word_t second,
                                           input word_t third);
    carry_save_t result;
    result.sum_word   = first ^ second ^ third;
    result.carry_word = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  function automatic word_t booth_row(input coef_t factor, input digit_t digit);
    logic [COEF_W:0] magnitude;
    logic [COEF_W:0] row;

    magnitude = digit.one ? {factor[COEF_W-1], factor} : digit.two ? {factor, 1'b0} : '0;
    row = digit.negative ? ~magnitude : magnitude;
    return word_t'({~row[COEF_W], row[COEF_W-1:0]});
  endfunction

  product_pair_t [CODES-1:0][FIT_TERMS-1:0] product_d;

  always_comb begin
    for (int unsigned c = 0; c < CODES; c++) begin
      for (int unsigned t = 0; t < FIT_TERMS; t++) begin
        word_t       [PRODUCT_SLOTS-1:0] slots;
        carry_save_t                     reduced;

        // Form the digit rows, the negation bits and the base
        slots = '0;
        for (int unsigned d = 0; d < DIGITS; d++) begin
          slots[d] = booth_row(coef[c][t+1], digits_q[t][d]) << (2 * d);
          slots[DIGITS][2*d] = digits_q[t][d].negative;
        end
        if (t == 0) begin
          slots[DIGITS+1] = word_t'({~coef[c][0][COEF_W-1], coef[c][0][COEF_W-2:0], ROUND_HALF});
        end

        // Reduce three rows to two at a time, oldest first, which keeps the tree shallow
        for (int unsigned step = 0; step < PRODUCT_ROWS - 2; step++) begin
          reduced = compress(slots[3*step], slots[3*step+1], slots[3*step+2]);
          slots[PRODUCT_ROWS+2*step] = reduced.sum_word;
          slots[PRODUCT_ROWS+2*step+1] = reduced.carry_word;
        end
        product_d[c][t].sum_word   = PRODUCT_W'(slots[PRODUCT_SLOTS-2]);
        product_d[c][t].carry_word = PRODUCT_W'(slots[PRODUCT_SLOTS-1]);
      end
    end
  end

  product_pair_t [CODES-1:0][FIT_TERMS-1:0] product_q;
  logic                                     product_sec_q;
  logic                                     product_ded_q;

  always_ff @(posedge clk_i) begin
    if (coef_valid) begin
      product_q <= product_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_sec_q <= 1'b0;
      product_ded_q <= 1'b0;
    end else begin
      product_sec_q <= coef_valid && |coef_single;
      product_ded_q <= coef_valid && |coef_double;
    end
  end

  // Sum stage
  // The products' words and the bias are reduced to one sum word and one carry word per code,
  // which the two add stages add in a low and a high half.
  carry_save_t [CODES-1:0] total_d;

  always_comb begin
    for (int unsigned c = 0; c < CODES; c++) begin
      word_t       [TOTAL_SLOTS-1:0] slots;
      carry_save_t                   reduced;

      slots = '0;
      for (int unsigned t = 0; t < FIT_TERMS; t++) begin
        slots[2*t]   = word_t'(product_q[c][t].sum_word);
        slots[2*t+1] = word_t'(product_q[c][t].carry_word);
      end
      slots[2*FIT_TERMS] = SUM_BIAS;

      for (int unsigned step = 0; step < TOTAL_ROWS - 2; step++) begin
        reduced = compress(slots[3*step], slots[3*step+1], slots[3*step+2]);
        slots[TOTAL_ROWS+2*step] = reduced.sum_word;
        slots[TOTAL_ROWS+2*step+1] = reduced.carry_word;
      end
      total_d[c].sum_word   = slots[TOTAL_SLOTS-2];
      total_d[c].carry_word = slots[TOTAL_SLOTS-1];
    end
  end

  carry_save_t [CODES-1:0] total_q;
  logic                    total_sec_q;
  logic                    total_ded_q;

  always_ff @(posedge clk_i) begin
    if (token_q[STORE_DELAY].valid) begin
      total_q <= total_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_sec_q <= 1'b0;
      total_ded_q <= 1'b0;
    end else begin
      total_sec_q <= product_sec_q;
      total_ded_q <= product_ded_q;
    end
  end

  // Low add stage, with the high halves carried beside it
  low_t       [CODES-1:0] low_q;
  high_pair_t [CODES-1:0] high_q;
  logic                   low_sec_q;
  logic                   low_ded_q;

  always_ff @(posedge clk_i) begin
    if (token_q[STORE_DELAY+1].valid) begin
      for (int unsigned c = 0; c < CODES; c++) begin
        low_q[c] <= low_t'(total_q[c].sum_word[LOW_W-1:0]) + low_t'(total_q[c].carry_word[LOW_W-1:0]);
        high_q[c].sum_word <= total_q[c].sum_word[ACC_W-1:LOW_W];
        high_q[c].carry_word <= total_q[c].carry_word[ACC_W-1:LOW_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_sec_q <= 1'b0;
      low_ded_q <= 1'b0;
    end else begin
      low_sec_q <= total_sec_q;
      low_ded_q <= total_ded_q;
    end
  end

  // High add stage
  acc_t [CODES-1:0] acc_q;
  logic             acc_sec_q;
  logic             acc_ded_q;

  always_ff @(posedge clk_i) begin
    if (token_q[STORE_DELAY+2].valid) begin
      for (int unsigned c = 0; c < CODES; c++) begin
        acc_q[c] <= {
          high_q[c].sum_word + high_q[c].carry_word + HIGH_W'(low_q[c][LOW_W]), low_q[c][LOW_W-1:0]
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sec_q <= 1'b0;
      acc_ded_q <= 1'b0;
    end else begin
      acc_sec_q <= low_sec_q;
      acc_ded_q <= low_ded_q;
    end
  end

  // Shift, saturate, and zero the codes of a damaged class
  fit_token_t                         result_token;
  logic       [CODES-1:0][CODE_W-1:0] code;
  logic       [CODES-1:0]             saturated;
  track_t                             track;

  assign result_token = token_q[STAGES];

  always_comb begin
    for (int unsigned c = 0; c < CODES; c++) begin
      logic signed [SHIFTED_W-1:0] shifted;
      shifted = SHIFTED_W'(acc_q[c] >>> FIT_SCALE);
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
    track.refined = refined_q[STAGES];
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
  `FSY_ASSERT(CtlSteadyInFrame, match_valid_i && $past(match_valid_i) && !$past(link_done_i)
                                |-> link_ctl_i == $past(link_ctl_i), clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(InputsKnown, {match_valid_i, link_done_i}, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(InnerHalo, match_valid_i && match_i.halo[INNER], clk_i, rst_ni)

  // Correction and offset checks
  logic [REGIONS-1:0][1:0] corr_legal;

  always_comb begin
    for (int unsigned r = 0; r < REGIONS; r++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        corr_legal[r][k] = corr_i[r][k].refined ? int'($signed(corr_i[r][k].value))
            inside {[CORR_MIN : CORR_MAX]} : corr_i[r][k].value == '0;
      end
    end
  end

  `FSY_ASSERT(CorrectionsInRange, token_q[0].valid |-> &corr_legal, clk_i, rst_ni)
  `FSY_ASSERT(OffsetsInRange, token_q[1].valid |-> offset_overflow == '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(CorrectionsKnown, token_q[0].valid ? corr_i : '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {track_valid_o, done_o}, clk_i, rst_ni)

  // Error bit checks
  logic [3:0] errors_without_read;

  assign errors_without_read = {
    (product_sec_q || product_ded_q) && !token_q[STORE_DELAY].valid,
    (total_sec_q || total_ded_q) && !token_q[STORE_DELAY+1].valid,
    (low_sec_q || low_ded_q) && !token_q[STORE_DELAY+2].valid,
    (acc_sec_q || acc_ded_q) && !token_q[STAGES].valid
  };

  `FSY_ASSERT_NEVER(ErrorsWithReads, errors_without_read != '0, clk_i, rst_ni)

  // Digit and sum checks
  fit_offset_t [FIT_TERMS-1:0]                digit_value;
  logic        [FIT_TERMS-1:0][   DIGITS-1:0] digit_legal;
  acc_t        [    CODES-1:0][FIT_TERMS-1:0] product_expected;
  acc_t        [    CODES-1:0][FIT_TERMS-1:0] product_value;
  acc_t        [    CODES-1:0]                acc_expected;

  always_comb begin
    for (int unsigned t = 0; t < FIT_TERMS; t++) begin
      digit_value[t] = '0;
      for (int unsigned d = 0; d < DIGITS; d++) begin
        fit_offset_t magnitude;
        magnitude = digits_q[t][d].two ? 2 : fit_offset_t'(digits_q[t][d].one);
        digit_value[t] += (digits_q[t][d].negative ? -magnitude : magnitude) <<< (2 * d);
        digit_legal[t][d] = !(digits_q[t][d].one && digits_q[t][d].two)
            && (!digits_q[t][d].negative || digits_q[t][d].one || digits_q[t][d].two);
      end
    end
    for (int unsigned c = 0; c < CODES; c++) begin
      acc_expected[c] = acc_t'($signed({coef[c][0], ROUND_HALF}));
      for (int unsigned t = 0; t < FIT_TERMS; t++) begin
        product_expected[c][t] = acc_t'(coef[c][t+1]) * acc_t'(digit_value[t]) + acc_t'(ROW_BIAS);
        product_value[c][t] = acc_t'(product_q[c][t].sum_word) + acc_t'(product_q[c][t].carry_word);
        acc_expected[c] += acc_t'(coef[c][t+1]) * acc_t'(digit_value[t]);
      end
      product_expected[c][0] += acc_t'($signed({coef[c][0], ROUND_HALF})) + acc_t'(BASE_BIAS);
    end
  end

  `FSY_ASSERT(DigitsGiveOffsets, token_q[1].valid |=> digit_value == $past(fit_offset), clk_i,
              rst_ni)
  `FSY_ASSERT(DigitsLegal, coef_valid |-> &digit_legal, clk_i, rst_ni)
  `FSY_ASSERT(ProductWords, coef_valid |=> product_value == $past(product_expected), clk_i, rst_ni)
  `FSY_ASSERT(SumsFollow, coef_valid |-> ##4 acc_q == $past(acc_expected, 4), clk_i, rst_ni)

endmodule
