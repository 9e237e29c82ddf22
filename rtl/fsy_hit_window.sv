// Two-frame hit window

`include "fsy_assert.svh"

module fsy_hit_window
  import fsy_pkg::*;
#(
    parameter int unsigned PLANE_WIRES = WIRES
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 release_i,
    input  frame_ctl_t                                           ctl_i,
    input  frame_info_t                                          info_i,
    input  logic        [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] raw_i,
    input  logic                                                 discarded_i,
    output logic                                                 start_o,
    output frame_ctl_t                                           ctl_o,
    output logic        [LANES-1:0][LAYERS-1:0][PLANE_WIRES-1:0] raw_o,
    output logic        [LANES-1:0]                              lane_ok_o,
    output logic                                                 union_o,
    output logic                                                 miss_o
);

  typedef logic [LAYERS-1:0][PLANE_WIRES-1:0] plane_t;

  // Kept frame
  plane_t     [  LANES-1:0] kept_raw_q;
  logic       [FRAME_W-1:0] kept_next_q;
  logic       [  LANES-1:0] kept_ok_q;
  logic                     kept_valid_q;
  logic                     released_q;

  // Union of the released frame
  logic                     two_frame;
  logic                     union_formed;
  logic       [  LANES-1:0] lane_ok;
  plane_t     [  LANES-1:0] raw_d;
  frame_ctl_t               ctl_d;

  // Outputs
  logic                     start_q;
  frame_ctl_t               ctl_q;
  plane_t     [  LANES-1:0] raw_q;
  logic       [  LANES-1:0] lane_ok_q;
  logic                     union_q;
  logic                     miss_q;

  // Decide the union
  // The kept number is stored plus one, so the test against F - 1 is a plain equality.
  assign two_frame = ctl_i.cfg.window.two_frame;
  assign union_formed = two_frame && kept_valid_q && info_i.frame == kept_next_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ok[lane] = info_i.lane_code[lane] == LANE_OK;
    end
  end

  // Form the union or pass F's own hits
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      raw_d[lane] = union_formed ? raw_i[lane] | kept_raw_q[lane] : raw_i[lane];
    end
    ctl_d = ctl_i;
    ctl_d.union_formed = union_formed;
  end

  // Keep F's own hits at every release, whatever the mode
  always_ff @(posedge clk_i) begin
    if (release_i) begin
      kept_raw_q <= raw_i;
    end
  end

  // Drop the kept frame at reset and when a window releases nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_valid_q <= 1'b0;
      kept_next_q  <= '0;
      kept_ok_q    <= '0;
      released_q   <= 1'b0;
    end else begin
      if (discarded_i) begin
        kept_valid_q <= 1'b0;
      end
      if (release_i) begin
        kept_valid_q <= 1'b1;
        kept_next_q  <= info_i.frame + 1'b1;
        kept_ok_q    <= lane_ok;
        released_q   <= 1'b1;
      end
    end
  end

  // Register the frame for the masks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q   <= 1'b0;
      ctl_q     <= '0;
      lane_ok_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        raw_q[lane] <= '0;
      end
      union_q <= 1'b0;
      miss_q  <= 1'b0;
    end else begin
      start_q <= release_i;
      union_q <= release_i && union_formed;
      miss_q  <= release_i && two_frame && !union_formed;
      if (release_i) begin
        ctl_q     <= ctl_d;
        raw_q     <= raw_d;
        lane_ok_q <= union_formed ? lane_ok & kept_ok_q : lane_ok;
      end
    end
  end

  assign start_o   = start_q;
  assign ctl_o     = ctl_q;
  assign raw_o     = raw_q;
  assign lane_ok_o = lane_ok_q;
  assign union_o   = union_q;
  assign miss_o    = miss_q;

  // Union reference for the assertions
  // Follow releases and discards apart from the kept frame, so that a fault in the kept frame's
  // registers is not repeated in the check. Only the assertions read these registers.
  logic [FRAME_W-1:0] last_release_frame_q;
  logic               any_release_q;
  logic               discard_since_q;
  logic               union_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_release_frame_q <= '0;
      any_release_q        <= 1'b0;
      discard_since_q      <= 1'b0;
    end else begin
      if (release_i) begin
        last_release_frame_q <= info_i.frame;
        any_release_q        <= 1'b1;
        discard_since_q      <= 1'b0;
      end else if (discarded_i) begin
        discard_since_q <= 1'b1;
      end
    end
  end

  assign union_expected = ctl_i.cfg.window.two_frame && any_release_q && !discard_since_q &&
      last_release_frame_q == info_i.frame - 1'b1;

  // Fields of the release that the window does not use
  logic unused_info;
  assign unused_info = ^{info_i.lane_seq, info_i.restart, info_i.gap_valid, info_i.gap_first,
                         info_i.gap_last, info_i.anchor, ctl_i.union_formed};

  `FSY_ASSERT_KNOWN(ControlKnown, {release_i, discarded_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {start_o, union_o, miss_o}, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReleaseAndDiscard, release_i && discarded_i, clk_i, rst_ni)
  `FSY_ASSERT(StartAfterRelease, release_i |=> start_o, clk_i, rst_ni)
  `FSY_ASSERT(StartOnlyAfterRelease, !release_i |=> !start_o, clk_i, rst_ni)
  `FSY_ASSERT(UnionOfFollowingFrame, start_o && ctl_o.union_formed |-> $past(kept_valid_q) && $past
                                     (info_i.frame) == $past(kept_next_q), clk_i, rst_ni)
  `FSY_ASSERT(NoUnionAtFirstRelease, release_i && !released_q |=> !ctl_o.union_formed, clk_i,
              rst_ni)
  `FSY_ASSERT(UnionAfterPreviousRelease, release_i |=> ctl_o.union_formed == $past(union_expected),
              clk_i, rst_ni)
  `FSY_ASSERT(UnionOnlyInMode, ctl_o.union_formed |-> ctl_o.cfg.window.two_frame, clk_i, rst_ni)

endmodule
