// Output FIFO beat store

`include "fsy_assert.svh"

module fsy_fifo_store
  import fsy_pkg::*;
#(
    parameter  int unsigned BEATS  = FIFO_BEATS,
    parameter  int unsigned PUSHES = 3,
    localparam int unsigned ADDR_W = $clog2(BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats placed this cycle, in order
    input logic  [PUSHES-1:0] push_i,
    input beat_t [PUSHES-1:0] push_beat_i,

    // AXI4-Stream master
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic   [BEAT_BITS-1:0] m_axis_tdata_o,
    output tuser_t                 m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    // Last beat of a packet transferred
    output logic depart_frame_o,
    output logic depart_gap_o,
    output logic track_sent_o,

    // Read errors
    output logic              sec_o,
    output logic              ded_o,
    output logic [ADDR_W-1:0] ded_addr_o
);

  localparam int unsigned ROWS = BEATS / 2;
  localparam int unsigned ROW_W = ADDR_W - 1;
  localparam int unsigned COPIES = 4;
  localparam int unsigned APPEND_DEPTH = 4;
  localparam int unsigned APPEND_W = $clog2(APPEND_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);

  // Stored beat. The copies of the boundary bits let a double-bit upset leave the frame count intact.
  typedef struct packed {
    logic [COPIES-1:0] gap_copy;
    logic [COPIES-1:0] last_copy;
    logic last;
    logic merged;
    rec_type_e kind;
    logic [BEAT_BITS-1:0] data;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);
  localparam int unsigned CHECK_W = fsy_secded_pkg::check_width(WORD_W);
  localparam int unsigned CODEWORD_W = WORD_W + CHECK_W;

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    word_t word;
  } code_t;

  typedef struct packed {
    logic  frame_last;
    logic  gap_last;
    beat_t beat;
  } out_entry_t;

  // Vote five copies of a bit
  function automatic logic majority(input logic [COPIES:0] bits);
    int unsigned ones;
    ones = 0;
    for (int unsigned index = 0; index <= COPIES; index++) begin
      ones += int'(bits[index]);
    end
    return ones > COPIES / 2;
  endfunction

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return addr == ADDR_W'(BEATS - 1) ? '0 : addr + ADDR_W'(1);
  endfunction

  // Append queue
  beat_t [APPEND_DEPTH-1:0] append_q;
  logic [APPEND_W-1:0] append_rd_q;
  logic [APPEND_W-1:0] append_wr_q;
  logic [APPEND_W:0] append_count_q;
  logic [APPEND_W:0] push_count;
  logic append_pop;
  beat_t append_head;

  // Ring pointers
  logic [ADDR_W-1:0] wr_addr_q;
  logic [ADDR_W-1:0] rd_addr_q;
  logic [ADDR_W:0] avail_q;

  // Write staging
  logic stage_valid_q;
  logic [ADDR_W-1:0] stage_addr_q;
  code_t stage_code_q;

  // Read pipeline
  logic read;
  logic read_bank;
  logic [1:0] read_valid_q;
  logic read_bank_q;
  logic [ADDR_W-1:0] read_addr_q;
  code_t raw_code_q;
  logic [ADDR_W-1:0] raw_addr_q;
  code_t [1:0] bank_rdata;

  // Output buffer
  out_entry_t [OUT_DEPTH-1:0] out_q;
  logic [OUT_W-1:0] out_rd_q;
  logic [OUT_W-1:0] out_wr_q;
  logic [OUT_W:0] out_count_q;
  logic transfer;
  out_entry_t out_head;

  // Count the pushes
  always_comb begin
    push_count = '0;
    for (int unsigned push = 0; push < PUSHES; push++) begin
      push_count += (APPEND_W + 1)'(push_i[push]);
    end
  end

  // Append queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_rd_q <= '0;
      append_wr_q <= '0;
      append_count_q <= '0;
    end else begin
      append_rd_q <= append_rd_q + APPEND_W'(append_pop);
      append_wr_q <= append_wr_q + APPEND_W'(push_count);
      append_count_q <= append_count_q + push_count - (APPEND_W + 1)'(append_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned push = 0; push < PUSHES; push++) begin
      if (push_i[push]) begin
        append_q[append_wr_q+APPEND_W'(push)] <= push_beat_i[push];
      end
    end
  end

  assign append_head = append_q[append_rd_q];

  // Encode the head beat
  word_t new_word;
  code_t new_code;
  logic [CHECK_W-1:0] new_check;

  assign new_word = '{
          gap_copy: {COPIES{append_head.user.kind[1]}},
          last_copy: {COPIES{append_head.last}},
          last: append_head.last,
          merged: append_head.user.merged,
          kind: append_head.user.kind,
          data: append_head.data
      };

  fsy_secded_enc #(
      .DATA_W(WORD_W)
  ) u_encoder (
      .data_i (new_word),
      .check_o(new_check)
  );

  assign new_code = '{check: new_check, word: new_word};

  // Issue a read while the output buffer has room for every beat in flight
  logic [OUT_W:0] out_reserved;

  assign out_reserved = out_count_q + (OUT_W + 1)'(read_valid_q[0]) + (OUT_W + 1)'(read_valid_q[1]);
  assign read = avail_q != '0 && out_reserved < (OUT_W + 1)'(OUT_DEPTH);
  assign read_bank = rd_addr_q[0];

  // Give each bank free of the read one write, the staged beat first
  logic new_valid;
  logic [1:0] bank_free;
  logic [1:0] from_stage;
  logic [1:0] from_new;
  logic [1:0] bank_write;
  logic stage_done;
  logic new_direct;
  logic new_stage;

  assign new_valid = append_count_q != '0;

  // Pass a beat straight to the read pipeline when nothing older waits, so that a beat reaches the
  // port three cycles after it is placed. The beat is not written to its ring place, and the read
  // pointer steps past that place.
  logic cut;

  assign cut = new_valid && avail_q == '0 && !read_valid_q[0] && out_reserved < (OUT_W + 1)'(OUT_DEPTH);

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      logic hit;
      bank_free[bank] = !(read && read_bank == 1'(bank));
      hit = stage_valid_q && stage_addr_q[0] == 1'(bank);
      from_stage[bank] = bank_free[bank] && hit;
      from_new[bank] = bank_free[bank] && !hit && new_valid && !cut && wr_addr_q[0] == 1'(bank);
      bank_write[bank] = from_stage[bank] || from_new[bank];
    end
  end

  assign stage_done = |from_stage;
  assign new_direct = |from_new;
  assign new_stage  = new_valid && !cut && !new_direct;
  assign append_pop = cut || new_direct || new_stage;

  // Write staging. A staged beat is always written in the next cycle, so one place holds it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= new_stage;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_stage) begin
      stage_addr_q <= wr_addr_q;
      stage_code_q <= new_code;
    end
  end

  // Ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      avail_q   <= '0;
    end else begin
      if (append_pop) begin
        wr_addr_q <= next_addr(wr_addr_q);
      end
      if (read || cut) begin
        rd_addr_q <= next_addr(rd_addr_q);
      end
      avail_q <= avail_q + (ADDR_W + 1)'(append_pop && !cut) - (ADDR_W + 1)'(read);
    end
  end

  // Banks of even and odd beats
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_read;
    logic [ROW_W-1:0] row;
    code_t wdata;

    assign bank_read = read && read_bank == 1'(bank);

    always_comb begin
      row   = wr_addr_q[ADDR_W-1:1];
      wdata = new_code;
      if (bank_read) begin
        row = rd_addr_q[ADDR_W-1:1];
      end else if (from_stage[bank]) begin
        row   = stage_addr_q[ADDR_W-1:1];
        wdata = stage_code_q;
      end
    end

    fsy_sp_ram #(
        .DEPTH(ROWS),
        .WIDTH(CODEWORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || bank_write[bank]),
        .we_i   (bank_write[bank]),
        .addr_i (row),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Read pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0] || cut, read};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_bank_q <= read_bank;
      read_addr_q <= rd_addr_q;
    end
    if (read_valid_q[0]) begin
      raw_code_q <= bank_rdata[read_bank_q];
      raw_addr_q <= read_addr_q;
    end else if (cut) begin
      raw_code_q <= new_code;
      raw_addr_q <= wr_addr_q;
    end
  end

  // Correct the beat and vote its boundary bits
  word_t fixed_word;
  logic single;
  logic double;
  out_entry_t out_new;
  logic last_vote;
  logic gap_vote;

  fsy_secded_dec #(
      .DATA_W(WORD_W)
  ) u_decoder (
      .data_i  (raw_code_q.word),
      .check_i (raw_code_q.check),
      .data_o  (fixed_word),
      .single_o(single),
      .double_o(double)
  );

  assign last_vote = majority({fixed_word.last, fixed_word.last_copy});
  assign gap_vote = majority({fixed_word.kind[1], fixed_word.gap_copy});
  assign out_new = '{
          frame_last: last_vote && !gap_vote,
          gap_last: last_vote && gap_vote,
          beat: '{
              last: fixed_word.last,
              user: '{ecc_error: double, merged: fixed_word.merged, kind: fixed_word.kind},
              data: fixed_word.data
          }
      };

  // Error pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_o <= 1'b0;
      ded_o <= 1'b0;
    end else begin
      sec_o <= read_valid_q[1] && single;
      ded_o <= read_valid_q[1] && double;
    end
  end

  always_ff @(posedge clk_i) begin
    ded_addr_o <= raw_addr_q;
  end

  // Output buffer
  assign transfer = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q <= '0;
      out_wr_q <= '0;
      out_count_q <= '0;
    end else begin
      out_rd_q <= out_rd_q + OUT_W'(transfer);
      out_wr_q <= out_wr_q + OUT_W'(read_valid_q[1]);
      out_count_q <= out_count_q + (OUT_W + 1)'(read_valid_q[1]) - (OUT_W + 1)'(transfer);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q[1]) begin
      out_q[out_wr_q] <= out_new;
    end
  end

  // Stream from the head entry
  assign out_head = out_q[out_rd_q];
  assign m_axis_tvalid_o = out_count_q != '0;
  assign m_axis_tdata_o = out_head.beat.data;
  // Hold TUSER and TLAST low between beats, since the buffer entries have no reset
  assign m_axis_tuser_o = m_axis_tvalid_o ? out_head.beat.user : '0;
  assign m_axis_tlast_o = m_axis_tvalid_o && out_head.beat.last;
  assign depart_frame_o = transfer && out_head.frame_last;
  assign depart_gap_o = transfer && out_head.gap_last;
  assign track_sent_o = transfer && out_head.beat.user.kind == REC_TRACK;

  // Stream handshake
  `FSY_ASSERT(TvalidHeld, !$past(m_axis_tvalid_o && !m_axis_tready_i) || m_axis_tvalid_o, clk_i,
              rst_ni)
  `FSY_ASSERT(BeatHeld, !$past(m_axis_tvalid_o && !m_axis_tready_i)
              || {m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o} == $past
              ({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o}), clk_i, rst_ni)

  // Store bounds
  `FSY_ASSERT(AppendRoom, push_count <= (APPEND_W + 1)'(APPEND_DEPTH) - append_count_q, clk_i,
              rst_ni)
  `FSY_ASSERT(PushOrder, (push_i & (push_i + 1'b1)) == '0, clk_i, rst_ni)
  `FSY_ASSERT(RingRoom, avail_q <= (ADDR_W + 1)'(BEATS), clk_i, rst_ni)
  `FSY_ASSERT(OutRoom, out_count_q <= (OUT_W + 1)'(OUT_DEPTH), clk_i, rst_ni)

  // Read no staged beat. A beat is staged only while a read holds its bank, and the next read takes
  // the other bank, so the staged beat is written in the next cycle, before its own read.
  `FSY_ASSERT_NEVER(StageWaits, stage_valid_q && !stage_done, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReadStaged, read && stage_valid_q && stage_addr_q == rd_addr_q, clk_i, rst_ni)

  `FSY_COVER(StagedWrite, new_stage, clk_i, rst_ni)
  `FSY_COVER(CutThrough, cut, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(CutOutOfOrder, cut && (read || read_valid_q[0]), clk_i, rst_ni)

endmodule
