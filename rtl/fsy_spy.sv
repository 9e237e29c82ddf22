// Spy buffer

`include "fsy_assert.svh"

module fsy_spy
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic     arm_i,
    input logic     request_i,
    input summary_t trigger_i,

    // Raw frame at release
    input logic                         release_i,
    input frame_ctl_t                   release_ctl_i,
    input sl_plane_t  [SUPERLAYERS-1:0] raw_i,

    // Superlayer segments
    input logic                                    seg_done_i,
    input frame_ctl_t                              seg_ctl_i,
    input logic       [SUPERLAYERS-1:0][WIRES-1:0] seg_i,

    // Kept region lists
    input logic                     list_done_i,
    input frame_ctl_t               list_ctl_i,
    input rseg_list_t [REGIONS-1:0] list_i,

    // Status from the formatter
    input logic                                       summary_valid_i,
    input logic     [      SLOT_W-1:0]                summary_slot_i,
    input summary_t                                   summary_i,
    input logic     [     FRAME_W-1:0]                summary_frame_i,
    input logic     [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_i,

    // Spy windows
    input  cfg_req_t cfg_req_i,
    output cfg_rsp_t cfg_rsp_o,

    // Status
    output logic               init_done_o,
    output logic               armed_o,
    output logic               frozen_o,
    output logic               freeze_o,
    output logic [FRAME_W-1:0] frame_o,

    // Errors
    output logic       sec_o,
    output logic       ded_o,
    output logic       log_valid_o,
    output log_entry_t log_o
);

  assign cfg_rsp_o = '0;
  assign init_done_o = 1'b0;
  assign armed_o = 1'b0;
  assign frozen_o = 1'b0;
  assign freeze_o = 1'b0;
  assign frame_o = '0;
  assign sec_o = 1'b0;
  assign ded_o = 1'b0;
  assign log_valid_o = 1'b0;
  assign log_o = '0;

endmodule
