// Road store

`include "fsy_assert.svh"

module fsy_road_store
  import fsy_pkg::*;
#(
    localparam int unsigned POS_BITS = $clog2(POSITIONS),
    localparam int unsigned BIN_BITS = $clog2(SLOPE_BINS),
    localparam int unsigned ROWS     = 2 * POSITIONS * SLOPE_BINS,
    localparam int unsigned ROW_W    = $clog2(ROWS)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          read_i,
    input  logic       [       ROW_W-1:0] read_row_i,
    output logic                          read_valid_o,
    output road_t      [ROAD_ENTRIES-1:0] read_road_o,
    output logic       [ROAD_ENTRIES-1:0] read_single_o,
    output logic       [ROAD_ENTRIES-1:0] read_double_o,
    output logic       [             1:0] window_mode_o,
    output logic       [             3:0] sec_count_o,
    output logic       [             3:0] ded_count_o,
    input  cfg_req_t                      cfg_req_i,
    output cfg_rsp_t                      cfg_rsp_o,
    input  scrub_req_t                    scrub_req_i,
    output logic                          scrub_ready_o,
    output scrub_rsp_t                    scrub_rsp_o,
    output logic                          init_done_o
);

  // Road window address: 4 (64 position + 8 bin + entry) + 0x8000 bank. The window mode words
  // at 0x10000 above the roads reach this store under the same target.
  localparam int unsigned ENTRY_LSB = 2;
  localparam int unsigned BIN_LSB = ENTRY_LSB + ENTRY_W;
  localparam int unsigned POS_LSB = BIN_LSB + BIN_W;
  localparam int unsigned BANK_BIT = POS_LSB + POS_W;
  localparam int unsigned MODE_BIT = BANK_BIT + 1;
  localparam int unsigned MODE_BANK_BIT = 2;

  logic  [ENTRY_W-1:0] bus_entry;
  logic  [  BIN_W-1:0] bus_bin;
  logic  [  POS_W-1:0] bus_pos;
  logic                bus_bank;
  logic                bus_in_range;
  logic  [  ROW_W-1:0] bus_row;
  road_t               bus_road;

  // Decode the window
  assign bus_entry = cfg_req_i.addr[ENTRY_LSB+:ENTRY_W];
  assign bus_bin = cfg_req_i.addr[BIN_LSB+:BIN_W];
  assign bus_pos = cfg_req_i.addr[POS_LSB+:POS_W];
  assign bus_bank = cfg_req_i.addr[BANK_BIT];
  assign bus_in_range = 32'(bus_pos) < POSITIONS && 32'(bus_bin) < SLOPE_BINS;
  assign bus_row = {bus_bank, bus_pos[POS_BITS-1:0], bus_bin[BIN_BITS-1:0]};

  // Window mode of each bank
  logic           mode_access;
  logic           mode_in_range;
  logic           mode_bank;
  logic           mode_accept;
  logic     [1:0] mode_q;
  cfg_rsp_t       mode_rsp_q;
  cfg_rsp_t       store_rsp;

  assign mode_access = cfg_req_i.addr[MODE_BIT];
  assign mode_bank = cfg_req_i.addr[MODE_BANK_BIT];
  assign mode_in_range = cfg_req_i.addr[MODE_BIT-1:MODE_BANK_BIT+1] == '0 &&
      cfg_req_i.addr[ENTRY_LSB-1:0] == '0;

  // Answer a mode access in the next cycle, and not twice while the requester drops valid
  assign mode_accept = cfg_req_i.valid && mode_access && !mode_rsp_q.ready && init_done_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= '0;
      mode_rsp_q <= '0;
    end else begin
      mode_rsp_q <= '0;
      if (mode_accept) begin
        mode_rsp_q.ready <= 1'b1;
        mode_rsp_q.error <= !mode_in_range;
        if (mode_in_range && cfg_req_i.write) begin
          mode_q[mode_bank] <= cfg_req_i.wdata[0];
        end
        if (mode_in_range && !cfg_req_i.write) begin
          mode_rsp_q.rdata <= AXIL_DATA_W'(mode_q[mode_bank]);
        end
      end
    end
  end

  assign window_mode_o = mode_q;
  assign cfg_rsp_o = mode_rsp_q.ready ? mode_rsp_q : store_rsp;

  // Clear the reserved bit on write
  always_comb begin
    bus_road = road_t'(cfg_req_i.wdata);
    bus_road.reserved = 1'b0;
  end

  logic [ROAD_ENTRIES-1:0][AXIL_DATA_W-1:0] read_data;

  fsy_table_store #(
      .RAMS(ROAD_ENTRIES),
      .ROWS(ROWS)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (read_i),
      .read_row_i    (read_row_i),
      .read_valid_o  (read_valid_o),
      .read_data_o   (read_data),
      .read_single_o (read_single_o),
      .read_double_o (read_double_o),
      .sec_count_o   (sec_count_o),
      .ded_count_o   (ded_count_o),
      .bus_valid_i   (cfg_req_i.valid && !mode_access),
      .bus_write_i   (cfg_req_i.write),
      .bus_in_range_i(bus_in_range),
      .bus_ram_i     (STORE_RAM_W'(bus_entry)),
      .bus_row_i     (bus_row),
      .bus_wdata_i   (bus_road),
      .bus_rsp_o     (store_rsp),
      .scrub_req_i   (scrub_req_i),
      .scrub_ready_o (scrub_ready_o),
      .scrub_rsp_o   (scrub_rsp_o),
      .init_done_o   (init_done_o)
  );

  assign read_road_o = read_data;

  // Unused address bits
  logic unused_addr;
  assign unused_addr = ^cfg_req_i.addr[AXIL_ADDR_W-1:MODE_BIT+1];

  `FSY_ASSERT(RoadTarget, cfg_req_i.valid |-> cfg_req_i.target == CFG_ROAD, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(TwoResponses, mode_rsp_q.ready && store_rsp.ready, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(RequestKnown, cfg_req_i.valid, clk_i, rst_ni)

endmodule
