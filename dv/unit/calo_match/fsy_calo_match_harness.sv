// Cluster matching test harness

module fsy_calo_match_harness
  import fsy_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clusters_valid_i,
    input  frame_ctl_t                           clusters_ctl_i,
    input  calo_frame_t                          clusters_i,
    input  logic                                 track_valid_i,
    input  logic         [$clog2(TRACK_CAP)-1:0] track_index_i,
    input  track_t                               track_i,
    input  frame_ctl_t                           track_ctl_i,
    input  logic                                 done_i,
    input  frame_ctl_t                           ctl_i,
    output logic                                 done_o,
    output frame_ctl_t                           ctl_o,
    output calo_result_t                         result_o,
    output logic                                 matched_o,
    input  cfg_req_t                             cfg_req_i,
    output cfg_rsp_t                             cfg_rsp_o
);

  // Hold the unit in reset until the testbench first asserts it. Verilator starts from a random
  // clock and reset and can see a clock edge before the testbench drives either.
  logic armed;
  logic rst_n;

  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  assign rst_n = rst_ni && armed;

  fsy_calo_match u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clusters_valid_i(clusters_valid_i),
      .clusters_ctl_i  (clusters_ctl_i),
      .clusters_i      (clusters_i),
      .track_valid_i   (track_valid_i),
      .track_index_i   (track_index_i),
      .track_i         (track_i),
      .track_ctl_i     (track_ctl_i),
      .done_i          (done_i),
      .ctl_i           (ctl_i),
      .done_o          (done_o),
      .ctl_o           (ctl_o),
      .result_o        (result_o),
      .matched_o       (matched_o),
      .cfg_req_i       (cfg_req_i),
      .cfg_rsp_o       (cfg_rsp_o)
  );

endmodule
