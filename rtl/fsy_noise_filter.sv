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

  logic unused_inputs;
  assign unused_inputs = ^{start_i, ctl_i, hits_i, dead_i};

  assign done_o = 1'b0;
  assign ctl_o = '0;

  for (genvar s = 0; s < SUPERLAYERS; s++) begin : g_zero
    assign hits_o[s] = '0;
    assign dead_o[s] = '0;
  end

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)

endmodule
