// Single-port RAM

`include "fsy_assert.svh"

module fsy_sp_ram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Read data comes one cycle after a request and holds while req_i is low. A write returns the
  // word it replaces (read-first), in both the flop array and the macro models. The macros have no
  // write mask, so a partial write must be a read-modify-write by the user.

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACROS = 6;

  // Macro table
  function automatic int unsigned macro_depth(input int unsigned index);
    case (index)
      0: return 128;
      1: return 256;
      2: return 256;
      3: return 64;
      4: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned index);
    case (index)
      0: return 64;
      1: return 32;
      2: return 34;
      3: return 256;
      4: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned tiles(input int unsigned size, input int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // Choose the fewest macros, then the least spare capacity
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_count;
    int unsigned best_bits;
    int unsigned count;
    int unsigned bits;
    best = 0;
    best_count = 0;
    best_bits = 0;
    for (int unsigned index = 0; index < MACROS; index++) begin
      count = tiles(DEPTH, macro_depth(index)) * tiles(WIDTH, macro_width(index));
      bits  = count * macro_depth(index) * macro_width(index);
      if (index == 0 || count < best_count || (count == best_count && bits < best_bits)) begin
        best = index;
        best_count = count;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [    PADDED_W-1:0]               padded_wdata;
    logic [        ROWS-1:0]               row_enable;
    logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [    PADDED_W-1:0]               padded_rdata;

    // Fit the address to the macro
    if (MACRO_ADDR_W > ADDR_W) begin : g_short_addr
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr_i};
    end else begin : g_long_addr
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    end

    // Tie the spare columns to zero
    if (PADDED_W > WIDTH) begin : g_spare
      logic [PADDED_W-WIDTH-1:0] unused_rdata;
      assign padded_wdata = {{(PADDED_W - WIDTH) {1'b0}}, wdata_i};
      assign unused_rdata = padded_rdata[PADDED_W-1:WIDTH];
    end else begin : g_full
      assign padded_wdata = wdata_i;
    end

    // Select the row by the upper address bits, and remember it for the read
    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_W = $clog2(ROWS);
      localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] row_q;
      logic [ROW_SLOTS-1:0][PADDED_W-1:0] slot_rdata;

      assign row = addr_i[MACRO_ADDR_W+:ROW_W];

      always_ff @(posedge clk_i) begin
        if (req_i) begin
          row_q <= row;
        end
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_enable[r] = req_i && row == ROW_W'(r);
      end

      // Pad the rows to a power of two with zeros, so that every row select reads a defined word
      assign slot_rdata   = (ROW_SLOTS * PADDED_W)'(row_rdata);
      assign padded_rdata = slot_rdata[row_q];

    end else begin : g_one_row
      assign row_enable   = req_i;
      assign padded_rdata = row_rdata[0];
    end

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        case (MACRO)
          0: begin : g_macro
            fakeram7_128x64 u_ram (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_macro
            fakeram7_256x32 u_ram (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_macro
            fakeram7_256x34 u_ram (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_macro
            fakeram7_64x256 u_ram (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_macro
            fakeram7_256x256 u_ram (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_macro
            fakeram7_2048x39 u_ram (
                .clk    (clk_i),
                .ce_in  (row_enable[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    assign rdata_o = padded_rdata[WIDTH-1:0];

  end

  // The reset only disables these checks, since a start from random state holds the requesters'
  // flops until the first edge in reset
  `FSY_ASSERT_KNOWN(RequestKnown, req_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(AccessKnown, req_i ? {we_i, addr_i} : '0, clk_i, rst_ni)
  `FSY_ASSERT(AddressInRange, !req_i || 32'(addr_i) < DEPTH, clk_i, rst_ni)

endmodule
