// Register file

`include "fsy_assert.svh"

module fsy_regs
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request from the AXI-Lite slave
    input  logic                   req_valid_i,
    input  logic                   req_write_i,
    input  logic [AXIL_ADDR_W-1:0] req_addr_i,
    input  logic [AXIL_DATA_W-1:0] req_wdata_i,
    input  logic [            3:0] req_wstrb_i,
    output logic                   rsp_valid_o,
    output logic                   rsp_error_o,
    output logic [AXIL_DATA_W-1:0] rsp_rdata_o,

    // Datapath registers
    output cfg_t       cfg_o,
    output logic [5:0] timeout_o,

    // Banks and swaps
    output logic       table_bank_next_o,
    output logic       mask_bank_next_o,
    input  logic       release_i,
    input  frame_ctl_t release_ctl_i,
    input  logic       finder_done_i,
    input  frame_ctl_t finder_ctl_i,
    input  logic       fit_done_i,
    input  frame_ctl_t fit_ctl_i,

    // Memory initialization
    input logic road_init_done_i,
    input logic coef_init_done_i,
    input logic spy_init_done_i,

    // Config bus, one pair per target
    output cfg_req_t shift_req_o,
    input  cfg_rsp_t shift_rsp_i,
    output cfg_req_t mask_req_o,
    input  cfg_rsp_t mask_rsp_i,
    output cfg_req_t road_req_o,
    input  cfg_rsp_t road_rsp_i,
    output cfg_req_t coef_req_o,
    input  cfg_rsp_t coef_rsp_i,
    output cfg_req_t spy_req_o,
    input  cfg_rsp_t spy_rsp_i,

    // Counters
    input count_events_t count_events_i,

    // Frame summary from the formatter
    input logic                   summary_valid_i,
    input summary_t               summary_i,
    input logic     [FRAME_W-1:0] summary_frame_i,

    // Error log sources
    input logic                         scrub_log_valid_i,
    input log_entry_t                   scrub_log_i,
    input logic                         spy_log_valid_i,
    input log_entry_t                   spy_log_i,
    input logic                         fifo_ded_i,
    input logic       [AXIL_DATA_W-1:0] fifo_ded_addr_i,

    // Status
    input logic [LANES-1:0] lane_locked_i,
    input logic [      6:0] fifo_frames_i,

    // Spy control and status
    output logic                   spy_arm_o,
    output logic                   spy_request_o,
    output summary_t               spy_trigger_o,
    input  logic                   spy_armed_i,
    input  logic                   spy_frozen_i,
    input  logic                   spy_freeze_i,
    input  logic     [FRAME_W-1:0] spy_frame_i,

    // Scrubber control
    output logic       scrub_enable_o,
    output logic [7:0] scrub_interval_o,

    output logic irq_o
);

  assign rsp_valid_o = 1'b0;
  assign rsp_error_o = 1'b0;
  assign rsp_rdata_o = '0;
  assign cfg_o = default_cfg();
  assign timeout_o = 6'(TIMEOUT_DEFAULT);
  assign table_bank_next_o = 1'b0;
  assign mask_bank_next_o = 1'b0;
  assign shift_req_o = '0;
  assign mask_req_o = '0;
  assign road_req_o = '0;
  assign coef_req_o = '0;
  assign spy_req_o = '0;
  assign spy_arm_o = 1'b0;
  assign spy_request_o = 1'b0;
  assign spy_trigger_o = '0;
  assign scrub_enable_o = 1'b1;
  assign scrub_interval_o = 8'd16;
  assign irq_o = 1'b0;

endmodule
