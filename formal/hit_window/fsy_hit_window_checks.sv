// Hit window union checks

`include "fsy_assert.svh"

module fsy_hit_window_checks
  import fsy_pkg::*;
#(
    parameter int unsigned PLANE_WIRES = WIRES
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                release_i,
    input frame_ctl_t                                          ctl_i,
    input frame_info_t                                         info_i,
    input logic        [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] raw_i,
    input logic                                                discarded_i,
    input logic                                                start_i,
    input frame_ctl_t                                          window_ctl_i,
    input logic        [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] window_raw_i,
    input logic        [LANES-1:0]                             lane_ok_i,
    input logic                                                union_i,
    input logic                                                miss_i
);

  // The checks keep their own copy of the previous release and predict every output of the
  // window from it, so they see the unit through its ports only.

  typedef logic [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] planes_t;

  // Previous release
  logic                  previous_valid_q;
  logic                  released_q;
  logic    [FRAME_W-1:0] previous_frame_q;
  planes_t               previous_raw_q;
  logic    [  LANES-1:0] previous_ok_q;

  // Prediction for the cycle after a release
  logic                  union_allowed;
  logic    [  LANES-1:0] lane_ok;
  logic                  release_q;
  logic                  first_q;
  frame_ctl_t            expect_ctl_q;
  planes_t               expect_raw_q;
  logic    [  LANES-1:0] expect_ok_q;

  // Allow the union only after frame F - 1, released with no reset or discard since
  assign union_allowed = ctl_i.cfg.window.two_frame && previous_valid_q &&
      info_i.frame - previous_frame_q == FRAME_W'(1);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ok[lane] = info_i.lane_code[lane] == LANE_OK;
    end
  end

  // Track the previous release
  always_ff @(posedge clk_i) begin
    if (release_i) begin
      previous_raw_q <= raw_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      released_q <= 1'b0;
      previous_frame_q <= '0;
      previous_ok_q <= '0;
    end else begin
      if (discarded_i) begin
        previous_valid_q <= 1'b0;
      end
      if (release_i) begin
        previous_valid_q <= 1'b1;
        released_q <= 1'b1;
        previous_frame_q <= info_i.frame;
        previous_ok_q <= lane_ok;
      end
    end
  end

  // Predict the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      first_q <= 1'b0;
      expect_ctl_q <= '0;
      expect_raw_q <= '0;
      expect_ok_q <= '0;
    end else begin
      release_q <= release_i;
      if (release_i) begin
        first_q <= !released_q;
        expect_ctl_q <= ctl_i;
        expect_ctl_q.union_formed <= union_allowed;
        expect_raw_q <= union_allowed ? raw_i | previous_raw_q : raw_i;
        expect_ok_q <= union_allowed ? lane_ok & previous_ok_q : lane_ok;
      end
    end
  end

`ifdef FSY_PROOF

  // One-expression forms for the proof
  StartOneAfterRelease :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i == release_q);

  UnionRule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_ctl_i == expect_ctl_q);

  NoUnionAtFirstRelease :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(start_i && first_q && window_ctl_i.union_formed));

  UnionIsOr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_raw_i == expect_raw_q);

  LaneOkOfBoth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_ok_i == expect_ok_q);

  UnionEvents :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      union_i == (start_i && window_ctl_i.union_formed) &&
      miss_i == (start_i && window_ctl_i.cfg.window.two_frame && !window_ctl_i.union_formed));

  // Reach a union, a miss and a union across the wrap of the frame number
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (union_i);
      cover (miss_i && first_q);
      cover (union_i && previous_frame_q == '0);
    end
  end

`else

  // Concurrent forms for simulation
  `FSY_ASSERT(StartOneAfterRelease, start_i == release_q, clk_i, rst_ni)
  `FSY_ASSERT(UnionRule, start_i |-> window_ctl_i == expect_ctl_q, clk_i, rst_ni)
  `FSY_ASSERT(NoUnionAtFirstRelease, start_i && first_q |-> !window_ctl_i.union_formed, clk_i,
              rst_ni)
  `FSY_ASSERT(UnionIsOr, start_i |-> window_raw_i == expect_raw_q, clk_i, rst_ni)
  `FSY_ASSERT(HeldUntilNextStart, !start_i |-> $stable(window_raw_i) && $stable(lane_ok_i) &&
              $stable(window_ctl_i), clk_i, rst_ni)
  `FSY_ASSERT(LaneOkOfBoth, start_i |-> lane_ok_i == expect_ok_q, clk_i, rst_ni)
  `FSY_ASSERT(UnionEvents, union_i == (start_i && window_ctl_i.union_formed) && miss_i == (
              start_i && window_ctl_i.cfg.window.two_frame && !window_ctl_i.union_formed),
              clk_i, rst_ni)
  `FSY_COVER(UnionFormed, union_i, clk_i, rst_ni)

`endif

endmodule

// Attach the checks to the hit window
bind fsy_hit_window fsy_hit_window_checks #(
    .PLANE_WIRES(PLANE_WIRES)
) u_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .release_i   (release_i),
    .ctl_i       (ctl_i),
    .info_i      (info_i),
    .raw_i       (raw_i),
    .discarded_i (discarded_i),
    .start_i     (start_o),
    .window_ctl_i(ctl_o),
    .window_raw_i(raw_o),
    .lane_ok_i   (lane_ok_o),
    .union_i     (union_o),
    .miss_i      (miss_o)
);
