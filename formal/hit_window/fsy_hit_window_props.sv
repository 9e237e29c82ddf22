// Hit window proof harness

module fsy_hit_window_props
  import fsy_pkg::*;
#(
    parameter int unsigned PLANE_WIRES = 1
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                release_i,
    input frame_ctl_t                                          ctl_i,
    input frame_info_t                                         info_i,
    input logic        [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] raw_i,
    input logic                                                discarded_i
);

  // Releases, discards, resets, frame numbers, modes and hits are all free, so releases may come
  // in any cycle. The aligner never releases and discards in one cycle.

  logic                                                started_q = 1'b0;
  logic                                                start;
  frame_ctl_t                                          ctl;
  logic        [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] raw;
  logic        [LANES-1:0]                             lane_ok;
  logic                                                union_formed;
  logic                                                union_missed;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!(release_i && discarded_i));
  end

  fsy_hit_window #(
      .PLANE_WIRES(PLANE_WIRES)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .release_i  (release_i),
      .ctl_i      (ctl_i),
      .info_i     (info_i),
      .raw_i      (raw_i),
      .discarded_i(discarded_i),
      .start_o    (start),
      .ctl_o      (ctl),
      .raw_o      (raw),
      .lane_ok_o  (lane_ok),
      .union_o    (union_formed),
      .miss_o     (union_missed)
  );

  // Reach a union whose lanes differ between the two frames, and a reset between two frames
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (start && ctl.union_formed && lane_ok != '1 && raw != '0);
      cover (start && !ctl.union_formed && ctl.cfg.window.two_frame && $past(!rst_ni, 2));
    end
  end

endmodule
