// Road linker test harness

module fsy_linker_harness
  import fsy_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  frame_ctl_t                          ctl_i,
    input  rseg_list_t  [          REGIONS-1:0] list_i,
    input  logic                                refine_done_i,
    input  frame_ctl_t                          refine_ctl_i,
    input  logic                                halo_valid_i,
    input  frame_ctl_t                          halo_ctl_i,
    input  halo_pair_t                          halo_i,
    output logic                                match_valid_o,
    output match_t                              match_o,
    output logic        [$clog2(TRACK_CAP)-1:0] match_index_o,
    output logic                                done_o,
    output frame_ctl_t                          ctl_o,
    output link_flags_t                         flags_o,
    output logic        [                  3:0] repeat_count_o,
    input  cfg_req_t                            cfg_req_i,
    output cfg_rsp_t                            cfg_rsp_o,
    input  scrub_req_t                          scrub_req_i,
    output logic                                scrub_ready_o,
    output scrub_rsp_t                          scrub_rsp_o,
    output logic                                init_done_o,
    output logic        [                  3:0] sec_count_o,
    output logic        [                  3:0] ded_count_o
);

  // Hold the linker in reset until the testbench first asserts it. Verilator starts from a random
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

  fsy_road_linker u_linker (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (start_i),
      .ctl_i         (ctl_i),
      .list_i        (list_i),
      .refine_done_i (refine_done_i),
      .refine_ctl_i  (refine_ctl_i),
      .halo_valid_i  (halo_valid_i),
      .halo_ctl_i    (halo_ctl_i),
      .halo_i        (halo_i),
      .match_valid_o (match_valid_o),
      .match_o       (match_o),
      .match_index_o (match_index_o),
      .done_o        (done_o),
      .ctl_o         (ctl_o),
      .flags_o       (flags_o),
      .repeat_count_o(repeat_count_o),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .scrub_req_i   (scrub_req_i),
      .scrub_ready_o (scrub_ready_o),
      .scrub_rsp_o   (scrub_rsp_o),
      .init_done_o   (init_done_o),
      .sec_count_o   (sec_count_o),
      .ded_count_o   (ded_count_o)
  );

endmodule
