// Wire mask

`include "fsy_assert.svh"

module fsy_wire_mask
  import fsy_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  frame_ctl_t                   ctl_i,
    input  sl_plane_t  [SUPERLAYERS-1:0] raw_i,
    input  cfg_req_t                     cfg_req_i,
    output cfg_rsp_t                     cfg_rsp_o,
    output logic                         done_o,
    output frame_ctl_t                   ctl_o,
    output sl_plane_t  [SUPERLAYERS-1:0] hits_o,
    output sl_plane_t  [SUPERLAYERS-1:0] dead_o
);

  // A bus request stays valid until its response, which comes one cycle later with ready.

  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = SUPERLAYERS * LAYERS;
  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned WORDS = WIRES / WORD_W;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned WORD_INDEX_W = 3;

  // Mask window offsets
  localparam logic [1:0] WINDOW_BANK0 = 2'b01;
  localparam logic [1:0] WINDOW_BANK1 = 2'b10;

  typedef logic [ROWS-1:0][WORDS-1:0][WORD_W-1:0] mask_bank_t;

  mask_bank_t [       BANKS-1:0] dead_mask_q;
  mask_bank_t [       BANKS-1:0] hot_mask_q;

  // Bus decode
  logic                          accept;
  logic                          in_window;
  logic                          bank;
  logic                          hot;
  logic       [       ROW_W-1:0] row;
  logic       [WORD_INDEX_W-1:0] word;
  logic                          mapped;
  logic       [      WORD_W-1:0] read_word;
  cfg_rsp_t                      rsp_d;
  cfg_rsp_t                      rsp_q;

  // Frame path
  sl_plane_t  [ SUPERLAYERS-1:0] frame_dead;
  sl_plane_t  [ SUPERLAYERS-1:0] frame_hot;
  sl_plane_t  [ SUPERLAYERS-1:0] hits_d;
  sl_plane_t  [ SUPERLAYERS-1:0] hits_q;
  sl_plane_t  [ SUPERLAYERS-1:0] dead_q;
  logic                          done_q;
  frame_ctl_t                    ctl_q;

  // Decode the mask window address
  assign accept = cfg_req_i.valid && !rsp_q.ready;
  assign in_window = cfg_req_i.addr[19:16] == '0 &&
      (cfg_req_i.addr[15:14] == WINDOW_BANK0 || cfg_req_i.addr[15:14] == WINDOW_BANK1);
  assign bank = cfg_req_i.addr[15];
  assign hot = cfg_req_i.addr[13];
  assign row = cfg_req_i.addr[12:5];
  assign word = cfg_req_i.addr[4:2];
  assign mapped = in_window && cfg_req_i.addr[1:0] == '0 && 32'(row) < ROWS && 32'(word) < WORDS;

  // Read the addressed word, decoding rows and words so no index passes the array
  always_comb begin
    read_word = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int j = 0; j < WORDS; j++) begin
        if (mapped && 32'(row) == r && 32'(word) == j) begin
          read_word = hot ? hot_mask_q[bank][r][j] : dead_mask_q[bank][r][j];
        end
      end
    end
  end

  // Answer the request
  always_comb begin
    rsp_d.ready = accept;
    rsp_d.error = accept && !mapped;
    rsp_d.rdata = accept && !cfg_req_i.write ? read_word : '0;
  end

  // Write the masks, clear both banks at reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int r = 0; r < ROWS; r++) begin
          dead_mask_q[b][r] <= '0;
          hot_mask_q[b][r]  <= '0;
        end
      end
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
      for (int r = 0; r < ROWS; r++) begin
        for (int j = 0; j < WORDS; j++) begin
          if (accept && cfg_req_i.write && mapped && 32'(row) == r && 32'(word) == j) begin
            if (hot) begin
              hot_mask_q[bank][r][j] <= cfg_req_i.wdata;
            end else begin
              dead_mask_q[bank][r][j] <= cfg_req_i.wdata;
            end
          end
        end
      end
    end
  end

  // Remove hot and dead wires with the frame's bank
  always_comb begin
    frame_dead = dead_mask_q[ctl_i.mask_bank];
    frame_hot  = hot_mask_q[ctl_i.mask_bank];
    for (int s = 0; s < SUPERLAYERS; s++) begin
      hits_d[s] = raw_i[s] & ~frame_hot[s] & ~frame_dead[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      ctl_q  <= '0;
      for (int s = 0; s < SUPERLAYERS; s++) begin
        hits_q[s] <= '0;
        dead_q[s] <= '0;
      end
    end else begin
      done_q <= start_i;
      if (start_i) begin
        ctl_q  <= ctl_i;
        hits_q <= hits_d;
        dead_q <= frame_dead;
      end
    end
  end

  assign cfg_rsp_o = rsp_q;
  assign done_o = done_q;
  assign ctl_o = ctl_q;
  assign hits_o = hits_q;
  assign dead_o = dead_q;

  // Ignore the target, which the bus has already decoded
  logic unused_target;
  assign unused_target = ^cfg_req_i.target;

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(RequestKnown, cfg_req_i.valid, clk_i, rst_ni)
  `FSY_ASSERT(MaskTarget, cfg_req_i.valid |-> cfg_req_i.target == CFG_MASK, clk_i, rst_ni)
  `FSY_ASSERT(ResponseOnePulse, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)

endmodule
