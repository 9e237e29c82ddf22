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

  logic unused_inputs;
  assign unused_inputs = ^{start_i, ctl_i, raw_i, cfg_req_i};

  assign cfg_rsp_o = '0;
  assign done_o = 1'b0;
  assign ctl_o = '0;

  for (genvar s = 0; s < SUPERLAYERS; s++) begin : g_zero
    assign hits_o[s] = '0;
    assign dead_o[s] = '0;
  end

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)

endmodule
