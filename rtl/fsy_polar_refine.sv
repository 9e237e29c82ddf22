// Polar-angle refinement

`include "fsy_assert.svh"

module fsy_polar_refine
  import fsy_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Fitter
    input  logic                                 track_valid_i,
    input  logic         [$clog2(TRACK_CAP)-1:0] track_index_i,
    input  track_t                               track_i,
    input  frame_ctl_t                           track_ctl_i,
    input  logic                                 fit_done_i,
    input  frame_ctl_t                           fit_ctl_i,
    // Record formatter
    output logic                                 track_valid_o,
    output logic         [$clog2(TRACK_CAP)-1:0] track_index_o,
    output track_t                               track_o,
    output frame_ctl_t                           track_ctl_o,
    output logic                                 done_o,
    output frame_ctl_t                           ctl_o,
    output polar_flags_t                         flags_o,
    // Table window, scrubber, initializer
    input  cfg_req_t                             cfg_req_i,
    output cfg_rsp_t                             cfg_rsp_o,
    input  scrub_req_t                           scrub_req_i,
    output logic                                 scrub_ready_o,
    output scrub_rsp_t                           scrub_rsp_o,
    output logic                                 init_done_o,
    // Counter events
    output logic                                 sec_o,
    output logic                                 ded_o
);

  localparam int unsigned TRACK_W = $clog2(TRACK_CAP);

  typedef struct packed {
    logic track_valid;
    logic [TRACK_W-1:0] track_index;
    track_t track;
    frame_ctl_t track_ctl;
    logic done;
    frame_ctl_t ctl;
  } stage_t;

  // Carry tracks and dones unchanged
  stage_t [POLAR_DELAY-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= '{
          track_valid: track_valid_i,
          track_index: track_index_i,
          track: track_i,
          track_ctl: track_ctl_i,
          done: fit_done_i,
          ctl: fit_ctl_i
      };
      for (int unsigned s = 1; s < POLAR_DELAY; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign track_valid_o = stage_q[POLAR_DELAY-1].track_valid;
  assign track_index_o = stage_q[POLAR_DELAY-1].track_index;
  assign track_o = stage_q[POLAR_DELAY-1].track;
  assign track_ctl_o = stage_q[POLAR_DELAY-1].track_ctl;
  assign done_o = stage_q[POLAR_DELAY-1].done;
  assign ctl_o = stage_q[POLAR_DELAY-1].ctl;
  assign flags_o = '0;

  // Answer the window at once, with no table behind it
  cfg_rsp_t cfg_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_q <= '0;
    end else begin
      cfg_rsp_q <= '{ready: cfg_req_i.valid && !cfg_rsp_q.ready, error: 1'b0, rdata: '0};
    end
  end

  assign cfg_rsp_o = cfg_rsp_q;
  assign scrub_ready_o = 1'b1;
  assign init_done_o = 1'b1;
  assign sec_o = 1'b0;
  assign ded_o = 1'b0;

  // Answer every scrub read as clean
  scrub_rsp_t scrub_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_rsp_q <= '0;
    end else begin
      scrub_rsp_q <= '{
          valid: scrub_req_i.valid,
          corrected: 1'b0,
          uncorrectable: 1'b0,
          ram: scrub_req_i.ram,
          row: scrub_req_i.row
      };
    end
  end

  assign scrub_rsp_o = scrub_rsp_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_req_i.write, cfg_req_i.target, cfg_req_i.addr, cfg_req_i.wdata};

endmodule
