// Coefficient store

`include "fsy_assert.svh"

module fsy_coef_store
  import fsy_pkg::*;
#(
    localparam int unsigned ROWS  = 2 * CLASSES,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         read_i,
    input  logic       [     ROW_W-1:0]                  read_row_i,
    output logic                                         read_valid_o,
    output logic       [COEF_WORDS-1:0][AXIL_DATA_W-1:0] read_data_o,
    output logic       [COEF_WORDS-1:0]                  read_single_o,
    output logic       [COEF_WORDS-1:0]                  read_double_o,
    output logic       [           3:0]                  sec_count_o,
    output logic       [           3:0]                  ded_count_o,
    input  cfg_req_t                                     cfg_req_i,
    output cfg_rsp_t                                     cfg_rsp_o,
    input  scrub_req_t                                   scrub_req_i,
    output logic                                         scrub_ready_o,
    output scrub_rsp_t                                   scrub_rsp_o,
    output logic                                         init_done_o
);

  // Coefficient window address: 0x40 class + 4 word + 0x10000 bank
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_BITS = STORE_RAM_W;
  localparam int unsigned CLASS_LSB = WORD_LSB + WORD_BITS;
  localparam int unsigned BANK_BIT = CLASS_LSB + CLASS_W;
  localparam int unsigned LAST_WORD = COEF_WORDS - 1;
  localparam int unsigned HALF_W = AXIL_DATA_W / 2;

  logic [  WORD_BITS-1:0] bus_word;
  logic [    CLASS_W-1:0] bus_class;
  logic                   bus_bank;
  logic                   bus_in_range;
  logic [AXIL_DATA_W-1:0] bus_wdata;

  // Decode the window
  assign bus_word = cfg_req_i.addr[WORD_LSB+:WORD_BITS];
  assign bus_class = cfg_req_i.addr[CLASS_LSB+:CLASS_W];
  assign bus_bank = cfg_req_i.addr[BANK_BIT];
  assign bus_in_range = 32'(bus_word) < COEF_WORDS;

  // Clear the unused upper half of the last word on write
  always_comb begin
    bus_wdata = cfg_req_i.wdata;
    if (32'(bus_word) == LAST_WORD) begin
      bus_wdata[AXIL_DATA_W-1:HALF_W] = '0;
    end
  end

  fsy_table_store #(
      .RAMS(COEF_WORDS),
      .ROWS(ROWS)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (read_i),
      .read_row_i    (read_row_i),
      .read_valid_o  (read_valid_o),
      .read_data_o   (read_data_o),
      .read_single_o (read_single_o),
      .read_double_o (read_double_o),
      .sec_count_o   (sec_count_o),
      .ded_count_o   (ded_count_o),
      .bus_valid_i   (cfg_req_i.valid),
      .bus_write_i   (cfg_req_i.write),
      .bus_in_range_i(bus_in_range),
      .bus_ram_i     (bus_word),
      .bus_row_i     ({bus_bank, bus_class}),
      .bus_wdata_i   (bus_wdata),
      .bus_rsp_o     (cfg_rsp_o),
      .scrub_req_i   (scrub_req_i),
      .scrub_ready_o (scrub_ready_o),
      .scrub_rsp_o   (scrub_rsp_o),
      .init_done_o   (init_done_o)
  );

  // Unused address bits
  logic unused_addr;
  assign unused_addr = ^{cfg_req_i.addr[AXIL_ADDR_W-1:BANK_BIT+1], cfg_req_i.addr[WORD_LSB-1:0]};

  `FSY_ASSERT(CoefTarget, cfg_req_i.valid |-> cfg_req_i.target == CFG_COEF, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(RequestKnown, cfg_req_i.valid, clk_i, rst_ni)

endmodule
