// Prediction table

`include "fsy_assert.svh"

module fsy_predict_table
  import fsy_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned ROWS  = BANKS * PREDICT_ENTRIES,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned WORDS = $bits(predict_t) / AXIL_DATA_W
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Pipeline read, the entry a cycle later
    input  logic                 read_i,
    input  logic     [ROW_W-1:0] read_row_i,
    output predict_t             entry_o,
    // Banks that a frame in the matching reads
    input  logic     [BANKS-1:0] bank_busy_i,
    // Window
    input  cfg_req_t             cfg_req_i,
    output cfg_rsp_t             cfg_rsp_o
);

  // Window address: 0x100 bank + 8 entry + 4 word
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned ROW_LSB = WORD_LSB + WORD_W;

  typedef logic [WORDS-1:0][AXIL_DATA_W-1:0] row_words_t;

  // Entries of both banks
  row_words_t [       ROWS-1:0] rows_q;

  // Bus request register
  logic                         bus_accept;
  logic                         bus_active_q;
  logic                         bus_write_q;
  logic       [      ROW_W-1:0] bus_row_q;
  logic       [     WORD_W-1:0] bus_word_q;
  logic       [AXIL_DATA_W-1:0] bus_wdata_q;
  logic                         table_write;
  cfg_rsp_t                     bus_rsp_d;
  cfg_rsp_t                     bus_rsp_q;

  // Take a request when idle, and not in the cycle its predecessor's response shows
  assign bus_accept = cfg_req_i.valid && !bus_active_q && !bus_rsp_q.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_active_q <= 1'b0;
      bus_write_q  <= 1'b0;
      bus_row_q    <= '0;
      bus_word_q   <= '0;
      bus_wdata_q  <= '0;
    end else if (bus_accept) begin
      bus_active_q <= 1'b1;
      bus_write_q  <= cfg_req_i.write;
      bus_row_q    <= cfg_req_i.addr[ROW_LSB+:ROW_W];
      bus_word_q   <= cfg_req_i.addr[WORD_LSB+:WORD_W];
      bus_wdata_q  <= cfg_req_i.wdata;
    end else begin
      bus_active_q <= 1'b0;
    end
  end

  // Write one word of an entry
  assign table_write = bus_active_q && bus_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (table_write) begin
      rows_q[bus_row_q][bus_word_q] <= bus_wdata_q;
    end
  end

  // Answer the access a cycle after it is taken
  always_comb begin
    bus_rsp_d = '0;
    if (bus_active_q) begin
      bus_rsp_d.ready = 1'b1;
      if (!bus_write_q) begin
        bus_rsp_d.rdata = rows_q[bus_row_q][bus_word_q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_rsp_q <= '0;
    end else begin
      bus_rsp_q <= bus_rsp_d;
    end
  end

  assign cfg_rsp_o = bus_rsp_q;

  // Register the entry that a track reads
  predict_t entry_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      entry_q <= rows_q[read_row_i];
    end
  end

  assign entry_o = entry_q;

  // Unused request bits
  logic unused_request;
  assign unused_request = ^{cfg_req_i.addr[AXIL_ADDR_W-1:ROW_LSB+ROW_W],
                            cfg_req_i.addr[WORD_LSB-1:0], cfg_req_i.target};

  // Bus checks
  `FSY_ASSERT(CaloTarget, cfg_req_i.valid |-> cfg_req_i.target == CFG_CALO, clk_i, rst_ni)
  `FSY_ASSERT(HeldUntilAnswer, bus_active_q |-> cfg_req_i.valid && $stable(cfg_req_i), clk_i,
              rst_ni)
  `FSY_ASSERT(AnswerBounded, bus_accept |=> ##1 bus_rsp_q.ready, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ResponseIdle, bus_rsp_q.ready && !$past(bus_active_q), clk_i, rst_ni)

  // The register block refuses writes to the active bank and to both banks while a swap is
  // pending, so a bank that a frame in the matching reads is never written
  `FSY_ASSERT_NEVER(WriteBusyBank, table_write && bank_busy_i[bus_row_q[ROW_W-1]], clk_i, rst_ni)

  `FSY_ASSERT_KNOWN(RequestKnown, cfg_req_i.valid, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ReadKnown, read_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ReadRowKnown, read_i ? read_row_i : '0, clk_i, rst_ni)

endmodule
