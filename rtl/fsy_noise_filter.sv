// Noise filter

`include "fsy_assert.svh"

module fsy_noise_filter
  import fsy_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  frame_ctl_t                   ctl_i,
    input  sl_plane_t  [SUPERLAYERS-1:0] hits_i,
    input  sl_plane_t  [SUPERLAYERS-1:0] dead_i,
    output logic                         done_o,
    output frame_ctl_t                   ctl_o,
    output sl_plane_t  [SUPERLAYERS-1:0] hits_o,
    output sl_plane_t  [SUPERLAYERS-1:0] dead_o
);

  localparam int unsigned LAYER_COUNT_W = 3;

  typedef logic [WIRES-1:0] wires_t;

  sl_plane_t  [SUPERLAYERS-1:0] bleed;
  wires_t     [SUPERLAYERS-1:0] keep;
  sl_plane_t  [SUPERLAYERS-1:0] hits_d;
  sl_plane_t  [SUPERLAYERS-1:0] hits_q;
  sl_plane_t  [SUPERLAYERS-1:0] dead_q;
  logic                         done_q;
  frame_ctl_t                   ctl_q;

  // Spread each hit over the bleed width
  always_comb begin
    for (int s = 0; s < SUPERLAYERS; s++) begin
      for (int l = 0; l < LAYERS; l++) begin
        wires_t hit;
        wires_t near;
        wires_t middle;
        wires_t far;
        hit = hits_i[s][l];
        near = hit | (hit << 1) | (hit >> 1);
        middle = near | (hit << 2) | (hit >> 2);
        far = middle | (hit << 3) | (hit >> 3);
        case (ctl_i.cfg.bleed)
          2'd1: bleed[s][l] = near;
          2'd2: bleed[s][l] = middle;
          2'd3: bleed[s][l] = far;
          default: bleed[s][l] = hit;
        endcase
      end
    end
  end

  // Keep hits on wires where enough layers see a bleed bit
  always_comb begin
    for (int s = 0; s < SUPERLAYERS; s++) begin
      for (int w = 0; w < WIRES; w++) begin
        logic [LAYER_COUNT_W-1:0] count;
        count = '0;
        for (int l = 0; l < LAYERS; l++) begin
          count += LAYER_COUNT_W'(bleed[s][l][w]);
        end
        keep[s][w] = count >= ctl_i.cfg.filter_min;
      end
      for (int l = 0; l < LAYERS; l++) begin
        hits_d[s][l] = hits_i[s][l] & keep[s];
      end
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
        dead_q <= dead_i;
      end
    end
  end

  assign done_o = done_q;
  assign ctl_o  = ctl_q;
  assign hits_o = hits_q;
  assign dead_o = dead_q;

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT(BleedInRange, start_i |-> ctl_i.cfg.bleed != '0, clk_i, rst_ni)
  `FSY_ASSERT(MinimumInRange, start_i |-> 32'(ctl_i.cfg.filter_min) <= LAYERS, clk_i, rst_ni)

endmodule
