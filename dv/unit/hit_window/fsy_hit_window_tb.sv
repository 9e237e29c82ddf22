// Hit window unit bench

module fsy_hit_window_tb
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                release_i,
    input logic                                discarded_i,
    input logic      [ $bits(frame_ctl_t)-1:0] ctl_bits_i,
    input logic                                two_frame_i,
    input logic      [$bits(frame_info_t)-1:0] info_bits_i,
    input logic      [            FRAME_W-1:0] frame_i,
    input logic      [            LANES*3-1:0] lane_code_i,
    input sl_plane_t [              LANES-1:0] raw_i,

    output logic                               start_o,
    output logic                               union_formed_o,
    output logic      [$bits(frame_ctl_t)-1:0] ctl_in_rest_o,
    output logic      [$bits(frame_ctl_t)-1:0] ctl_out_rest_o,
    output sl_plane_t [             LANES-1:0] raw_o,
    output logic      [             LANES-1:0] lane_ok_o,
    output logic                               union_o,
    output logic                               miss_o
);

  logic        armed;
  logic        rst_n;
  frame_ctl_t  ctl;
  frame_info_t info;
  frame_ctl_t  ctl_in_rest;
  frame_ctl_t  ctl_out;
  frame_ctl_t  ctl_out_rest;

  // Hold the unit in reset until the testbench first asserts it, since a simulator with a random
  // start can see a clock edge before the testbench drives the reset
  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  assign rst_n = rst_ni && armed;

  // Take the mode, frame number and lane codes from their own ports, the rest from free bits
  always_comb begin
    ctl = frame_ctl_t'(ctl_bits_i);
    ctl.cfg.window.two_frame = two_frame_i;
    info = frame_info_t'(info_bits_i);
    info.frame = frame_i;
    for (int lane = 0; lane < LANES; lane++) begin
      info.lane_code[lane] = lane_code_i[3*lane+:3];
    end
    ctl_in_rest = ctl;
    ctl_in_rest.union_formed = 1'b0;
    ctl_out_rest = ctl_out;
    ctl_out_rest.union_formed = 1'b0;
  end

  fsy_hit_window u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .release_i  (release_i),
      .ctl_i      (ctl),
      .info_i     (info),
      .raw_i      (raw_i),
      .discarded_i(discarded_i),
      .start_o    (start_o),
      .ctl_o      (ctl_out),
      .raw_o      (raw_o),
      .lane_ok_o  (lane_ok_o),
      .union_o    (union_o),
      .miss_o     (miss_o)
  );

  assign union_formed_o = ctl_out.union_formed;
  assign ctl_in_rest_o  = ctl_in_rest;
  assign ctl_out_rest_o = ctl_out_rest;

endmodule
