// Calorimeter cluster matching

`include "fsy_assert.svh"

module fsy_calo_match
  import fsy_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Deadline copy
    input  logic                                 clusters_valid_i,
    input  frame_ctl_t                           clusters_ctl_i,
    input  calo_frame_t                          clusters_i,
    // Refined tracks
    input  logic                                 track_valid_i,
    input  logic         [$clog2(TRACK_CAP)-1:0] track_index_i,
    input  track_t                               track_i,
    input  frame_ctl_t                           track_ctl_i,
    input  logic                                 done_i,
    input  frame_ctl_t                           ctl_i,
    // Record formatter
    output logic                                 done_o,
    output frame_ctl_t                           ctl_o,
    output calo_result_t                         result_o,
    // Counter event
    output logic                                 matched_o,
    // Table window
    input  cfg_req_t                             cfg_req_i,
    output cfg_rsp_t                             cfg_rsp_o
);

  // Delay the done
  logic       [CALO_DELAY-1:0] done_q;
  frame_ctl_t [CALO_DELAY-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      ctl_q  <= '0;
    end else begin
      done_q <= {done_q[CALO_DELAY-2:0], done_i};
      ctl_q  <= {ctl_q[CALO_DELAY-2:0], ctl_i};
    end
  end

  assign done_o = done_q[CALO_DELAY-1];
  assign ctl_o = ctl_q[CALO_DELAY-1];
  assign result_o = '0;
  assign matched_o = 1'b0;

  // Answer every window access at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_o <= '0;
    end else begin
      cfg_rsp_o <= '0;
      cfg_rsp_o.ready <= cfg_req_i.valid && !cfg_rsp_o.ready;
    end
  end

  // Inputs the first version leaves unused
  logic unused_inputs;
  assign unused_inputs = ^{clusters_valid_i, clusters_ctl_i, clusters_i, track_valid_i, track_index_i,
                           track_i, track_ctl_i, cfg_req_i};

  `FSY_ASSERT_KNOWN(InputsKnown, {track_valid_i, done_i, clusters_valid_i}, clk_i, rst_ni)

endmodule
