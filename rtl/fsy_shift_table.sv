// Shift table

`include "fsy_assert.svh"

module fsy_shift_table
  import fsy_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned PATTERN_W = $bits(shift_pattern_t),
    localparam int unsigned NOMINAL_ROW_W = $bits(nominal_pattern_t),
    localparam int unsigned INDEX_W = 6,
    localparam int unsigned ROW_W = 4,
    localparam int unsigned SLOPE_INDEX_W = $clog2(SLOPES),
    localparam int unsigned DISTANCE_WORDS = 2,
    localparam int unsigned DISTANCE_PER_WORD = DRIFT_BINS / DISTANCE_WORDS
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_req_t                    cfg_req_i,
    output cfg_rsp_t                    cfg_rsp_o,
    output shift_table_t    [BANKS-1:0] table_o,
    output nominal_table_t  [BANKS-1:0] nominal_o,
    output distance_table_t [BANKS-1:0] distance_o
);

  // Window layout
  localparam logic [AXIL_ADDR_W-1:0] WINDOW_BASE = 20'h0_1000;
  localparam int unsigned WINDOW_SPAN_W = 9;
  localparam int unsigned BANK_BIT = 8;
  localparam int unsigned INDEX_LSB = 2;

  // Sub-windows of 0x40 bytes each
  localparam logic [1:0] PART_SHIFT = 2'd0;
  localparam logic [1:0] PART_NOMINAL = 2'd1;
  localparam logic [1:0] PART_DISTANCE = 2'd2;

  shift_table_t    [            BANKS-1:0]                 table_d;
  shift_table_t    [            BANKS-1:0]                 table_q;
  nominal_table_t  [            BANKS-1:0]                 nominal_d;
  nominal_table_t  [            BANKS-1:0]                 nominal_q;
  distance_table_t [            BANKS-1:0]                 distance_d;
  distance_table_t [            BANKS-1:0]                 distance_q;
  cfg_rsp_t                                                rsp_d;
  cfg_rsp_t                                                rsp_q;

  logic                                                    accept;
  logic                                                    in_window;
  logic                                                    in_range;
  logic                                                    bank;
  logic            [          INDEX_W-1:0]                 index;
  logic            [                  1:0]                 part;
  logic            [            ROW_W-1:0]                 row;
  logic            [    SLOPE_INDEX_W-1:0]                 slope;
  logic                                                    word;
  logic            [DISTANCE_PER_WORD-1:0][DISTANCE_W-1:0] distance_word;

  // Decode the window address
  assign bank = cfg_req_i.addr[BANK_BIT];
  assign index = cfg_req_i.addr[INDEX_LSB+:INDEX_W];
  assign part = index[INDEX_W-1-:2];
  assign row = index[ROW_W-1:0];
  assign slope = row[SLOPE_INDEX_W-1:0];
  assign word = row[0];
  assign in_window = cfg_req_i.target == CFG_SHIFT &&
      cfg_req_i.addr[AXIL_ADDR_W-1:WINDOW_SPAN_W] == WINDOW_BASE[AXIL_ADDR_W-1:WINDOW_SPAN_W];

  always_comb begin
    case (part)
      PART_SHIFT, PART_NOMINAL: in_range = in_window && 32'(row) < SLOPES;
      PART_DISTANCE: in_range = in_window && 32'(row) < DISTANCE_WORDS;
      default: in_range = 1'b0;
    endcase
  end

  // Take each request once. A request held until its response is not taken a second time.
  assign accept = cfg_req_i.valid && !rsp_q.ready;

  always_comb begin
    table_d       = table_q;
    nominal_d     = nominal_q;
    distance_d    = distance_q;
    rsp_d         = '0;
    distance_word = distance_q[bank][word*DISTANCE_PER_WORD+:DISTANCE_PER_WORD];
    if (accept) begin
      rsp_d.ready = 1'b1;
      rsp_d.error = !in_range;
      if (in_range && cfg_req_i.write) begin
        case (part)
          PART_SHIFT: table_d[bank][slope] = cfg_req_i.wdata[PATTERN_W-1:0];
          PART_NOMINAL: nominal_d[bank][slope] = cfg_req_i.wdata[NOMINAL_ROW_W-1:0];
          default: distance_d[bank][word*DISTANCE_PER_WORD+:DISTANCE_PER_WORD] = cfg_req_i.wdata;
        endcase
      end else if (in_range) begin
        case (part)
          PART_SHIFT: rsp_d.rdata = AXIL_DATA_W'(table_q[bank][slope]);
          PART_NOMINAL: rsp_d.rdata = AXIL_DATA_W'(nominal_q[bank][slope]);
          default: rsp_d.rdata = AXIL_DATA_W'(distance_word);
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q    <= {BANKS{default_shift_table()}};
      nominal_q  <= {BANKS{fsy_drift_pkg::default_nominal_table()}};
      distance_q <= {BANKS{fsy_drift_pkg::DISTANCE_DEFAULT}};
      rsp_q      <= '0;
    end else begin
      table_q    <= table_d;
      nominal_q  <= nominal_d;
      distance_q <= distance_d;
      rsp_q      <= rsp_d;
    end
  end

  assign table_o = table_q;
  assign nominal_o = nominal_q;
  assign distance_o = distance_q;
  assign cfg_rsp_o = rsp_q;

  `FSY_ASSERT_KNOWN(RequestKnown, cfg_req_i.valid, clk_i, rst_ni)
  `FSY_ASSERT(ResponseOnce, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)
  `FSY_ASSERT(ResponseFollowsRequest, rsp_q.ready |-> $past(cfg_req_i.valid), clk_i, rst_ni)

endmodule
