// Polar-angle refinement test harness

module fsy_polar_harness
  import fsy_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 track_valid_i,
    input  logic         [$clog2(TRACK_CAP)-1:0] track_index_i,
    input  track_t                               track_i,
    input  frame_ctl_t                           track_ctl_i,
    input  logic                                 fit_done_i,
    input  frame_ctl_t                           fit_ctl_i,
    output logic                                 track_valid_o,
    output logic         [$clog2(TRACK_CAP)-1:0] track_index_o,
    output track_t                               track_o,
    output frame_ctl_t                           track_ctl_o,
    output logic                                 done_o,
    output frame_ctl_t                           ctl_o,
    output polar_flags_t                         flags_o,
    input  cfg_req_t                             cfg_req_i,
    output cfg_rsp_t                             cfg_rsp_o,
    input  scrub_req_t                           scrub_req_i,
    output logic                                 scrub_ready_o,
    output scrub_rsp_t                           scrub_rsp_o,
    output logic                                 init_done_o,
    output logic                                 sec_o,
    output logic                                 ded_o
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

  fsy_polar_refine u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .track_valid_i(track_valid_i),
      .track_index_i(track_index_i),
      .track_i      (track_i),
      .track_ctl_i  (track_ctl_i),
      .fit_done_i   (fit_done_i),
      .fit_ctl_i    (fit_ctl_i),
      .track_valid_o(track_valid_o),
      .track_index_o(track_index_o),
      .track_o      (track_o),
      .track_ctl_o  (track_ctl_o),
      .done_o       (done_o),
      .ctl_o        (ctl_o),
      .flags_o      (flags_o),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .scrub_req_i  (scrub_req_i),
      .scrub_ready_o(scrub_ready_o),
      .scrub_rsp_o  (scrub_rsp_o),
      .init_done_o  (init_done_o),
      .sec_o        (sec_o),
      .ded_o        (ded_o)
  );

endmodule
