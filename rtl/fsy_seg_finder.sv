// Segment finder

`include "fsy_assert.svh"

module fsy_seg_finder
  import fsy_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned OFFSET_MIN = 4,
    localparam int unsigned OFFSETS = 8,
    localparam int unsigned PAD_W = WIRES + OFFSETS - 1,
    localparam int unsigned SLOPE_INDEX_W = $clog2(SLOPES)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  frame_ctl_t                  ctl_i,
    input  sl_plane_t                   hits_i,
    input  sl_plane_t                   dead_i,
    input  shift_table_t  [  BANKS-1:0] table_i,
    output logic                        pattern_valid_o,
    output logic          [SLOPE_W-1:0] pattern_index_o,
    output logic                        pattern_last_o,
    output pattern_cell_t [  WIRES-1:0] pattern_o,
    output frame_ctl_t                  ctl_o
);

  localparam logic [SLOPE_W-1:0] LAST_SLOPE = SLOPE_W'(SLOPES - 1);

  // Frame register
  sl_plane_t                    hits_q;
  sl_plane_t                    dead_q;
  frame_ctl_t                   ctl_q;

  // Pattern select stage
  logic                         busy_q;
  logic           [SLOPE_W-1:0] next_q;
  logic                         select_valid_q;
  logic           [SLOPE_W-1:0] select_index_q;
  logic                         select_last_q;
  shift_pattern_t               select_pattern_q;

  // Sum stage
  logic                         pattern_valid_q;
  logic           [SLOPE_W-1:0] pattern_index_q;
  logic                         pattern_last_q;
  pattern_cell_t  [  WIRES-1:0] pattern_d;
  pattern_cell_t  [  WIRES-1:0] pattern_q;

  logic                         bank;
  logic           [SLOPE_W-1:0] slope;
  logic                         issue;
  logic                         last;

  // Load the frame at start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else if (start_i) begin
      ctl_q <= ctl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      hits_q <= hits_i;
      dead_q <= dead_i;
    end
  end

  // Issue one pattern a cycle, the first in the start cycle
  assign bank  = start_i ? ctl_i.mask_bank : ctl_q.mask_bank;
  assign slope = start_i ? '0 : next_q;
  assign issue = start_i || busy_q;
  assign last  = slope == LAST_SLOPE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      next_q           <= '0;
      select_valid_q   <= 1'b0;
      select_index_q   <= '0;
      select_last_q    <= 1'b0;
      select_pattern_q <= '0;
    end else begin
      busy_q         <= issue && !last;
      next_q         <= slope + SLOPE_W'(1);
      select_valid_q <= issue;
      if (issue) begin
        select_index_q   <= slope;
        select_last_q    <= last;
        select_pattern_q <= table_i[bank][slope[SLOPE_INDEX_W-1:0]];
      end
    end
  end

  // Sum the shifted layers of every cell
  always_comb begin
    logic [LAYERS-1:0][PAD_W-1:0] hits_padded;
    logic [LAYERS-1:0][PAD_W-1:0] dead_padded;
    logic [LAYERS-1:0][WIRES-1:0] hits_shifted;
    logic [LAYERS-1:0][WIRES-1:0] dead_shifted;
    logic [COUNT_W-1:0] real_count;
    logic [COUNT_W-1:0] dead_count;
    logic [COUNT_W-1:0] credited;

    // Shift each layer by its offset, reading zero past the edges
    for (int layer = 0; layer < LAYERS; layer++) begin
      hits_padded[layer] = {3'b000, hits_q[layer], 4'b0000};
      dead_padded[layer] = {3'b000, dead_q[layer], 4'b0000};
      hits_shifted[layer] =
          WIRES'(hits_padded[layer] >> (OFFSET_MIN + 32'($signed(select_pattern_q[layer]))));
      dead_shifted[layer] =
          WIRES'(dead_padded[layer] >> (OFFSET_MIN + 32'($signed(select_pattern_q[layer]))));
    end

    for (int w = 0; w < WIRES; w++) begin
      real_count = '0;
      dead_count = '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        real_count = real_count + COUNT_W'(hits_shifted[layer][w]);
        dead_count = dead_count + COUNT_W'(dead_shifted[layer][w]);
        pattern_d[w].hits[layer] = hits_shifted[layer][w];
      end
      credited = dead_count < ctl_q.cfg.dead_credit ? dead_count : ctl_q.cfg.dead_credit;
      pattern_d[w].count = real_count + credited;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_valid_q <= 1'b0;
      pattern_index_q <= '0;
      pattern_last_q  <= 1'b0;
    end else begin
      pattern_valid_q <= select_valid_q;
      pattern_index_q <= select_index_q;
      pattern_last_q  <= select_valid_q && select_last_q;
    end
  end

  // Hold the last pattern between frames
  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      pattern_q <= pattern_d;
    end
  end

  assign pattern_valid_o = pattern_valid_q;
  assign pattern_index_o = pattern_index_q;
  assign pattern_last_o  = pattern_last_q;
  assign pattern_o       = pattern_q;
  assign ctl_o           = ctl_q;

  // Flag impossible counts for the checks
  logic [WIRES-1:0] count_above_layers;

  always_comb begin
    for (int w = 0; w < WIRES; w++) begin
      count_above_layers[w] = pattern_q[w].count > COUNT_W'(LAYERS);
    end
  end

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(StartWhileBusy, start_i && (busy_q || select_valid_q), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(HitOnDeadWire, start_i && |(hits_i & dead_i), clk_i, rst_ni)
  `FSY_ASSERT(PatternsInOrder,
              pattern_valid_q && !pattern_last_q |=> pattern_valid_q && pattern_index_q == $past
              (pattern_index_q) + SLOPE_W'(1), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(CountAboveLayers, pattern_valid_q && |count_above_layers, clk_i, rst_ni)
  `FSY_ASSERT(LastIsLastSlope, pattern_last_q |-> pattern_valid_q && pattern_index_q == LAST_SLOPE,
              clk_i, rst_ni)

endmodule
