// Sector frame aligner

`include "fsy_assert.svh"

module fsy_aligner
  import fsy_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [TIME_W-1:0]      now_i,
    input  lane_write_t [ LANES-1:0]      lane_write_i,
    input  lane_event_t [ LANES-1:0]      lane_event_i,
    input  lane_state_t [ LANES-1:0]      lane_state_i,
    output logic        [ LANES-1:0][1:0] buffer_free_o,
    input  cfg_t                          cfg_i,
    input  logic                          table_bank_i,
    input  logic                          mask_bank_i,
    output logic                          release_o,
    output frame_ctl_t                    ctl_o,
    output frame_info_t                   info_o,
    output sl_plane_t   [ LANES-1:0]      raw_o,
    output logic        [ LANES-1:0]      late_o,
    output logic        [ LANES-1:0]      skewed_o,
    output logic        [ LANES-1:0]      misaligned_o,
    output logic                          discarded_o
);

  logic unused_inputs;
  assign unused_inputs = ^{now_i, lane_write_i, lane_event_i, lane_state_i, cfg_i, table_bank_i,
                           mask_bank_i};

  assign buffer_free_o = '0;
  assign release_o = 1'b0;
  assign ctl_o = '0;
  assign info_o = '0;
  assign late_o = '0;
  assign skewed_o = '0;
  assign misaligned_o = '0;
  assign discarded_o = 1'b0;

  for (genvar s = 0; s < LANES; s++) begin : g_zero
    assign raw_o[s] = '0;
  end

  `FSY_ASSERT_KNOWN(NowKnown, now_i, clk_i, rst_ni)

endmodule
