// Region pairer

`include "fsy_assert.svh"

module fsy_region_pairer
  import fsy_pkg::*;
#(
    parameter int unsigned REGION = 0,
    localparam int unsigned LANES_PER_PHASE = 4,
    localparam int unsigned PHASES = PHI_OFFSETS / LANES_PER_PHASE,
    localparam int unsigned PHASE_W = $clog2(PHASES),
    localparam int unsigned WIDE_W = SLOPE_W + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  frame_ctl_t             ctl_i,
    input  seg_cell_t  [WIRES-1:0] axial_i,
    input  seg_cell_t  [WIRES-1:0] stereo_i,
    output logic                   done_o,
    output frame_ctl_t             ctl_o,
    output rseg_cell_t [WIRES-1:0] rseg_o
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);

  localparam int unsigned PHASE_LANE_W = $clog2(LANES_PER_PHASE);

  // Best stereo cell of one phase
  typedef struct packed {
    logic ok;
    logic [COUNT_W-1:0] count;
    logic [PHASE_LANE_W-1:0] lane;
  } candidate_t;

  // Best stereo cell so far
  typedef struct packed {
    logic ok;
    logic [COUNT_W-1:0] count;
    logic [PHI_W-1:0] phi;
  } best_t;

  frame_ctl_t frame_ctl_q;
  logic busy_q;
  logic [PHASE_W-1:0] phase_q;
  logic merge_q;
  logic [PHASE_W-1:0] merge_phase_q;
  logic merge_last_q;
  logic gather_q;

  logic [WIRES-1:0][WIDE_W-1:0] wide_hi_axial_d;
  logic [WIRES-1:0][WIDE_W-1:0] wide_hi_stereo_d;
  logic [WIRES-1:0][WIDE_W-1:0] wide_hi_axial_q;
  logic [WIRES-1:0][WIDE_W-1:0] wide_hi_stereo_q;
  candidate_t [WIRES-1:0][LANES_PER_PHASE-1:0] lane_best;
  candidate_t [WIRES-1:0] candidate_d;
  candidate_t [WIRES-1:0] candidate_q;
  best_t [WIRES-1:0] best_d;
  best_t [WIRES-1:0] best_q;
  rseg_cell_t [WIRES-1:0] rseg_d;

  logic done_q;
  frame_ctl_t ctl_q;
  rseg_cell_t [WIRES-1:0] rseg_q;

  logic [SUM_W-1:0] minimum;
  logic [WIRES-1:0][SUM_W-1:0] best_sum;
  logic [WIRES-1:0] paired;
  logic [WIRES-1:0] stereo_found;
  logic [WIRES-1:0] axial_valid;
  logic [WIRES-1:0] paired_out;
  logic [WIRES-1:0] above_minimum;
  logic [WIRES-1:0] wide_stale;

  // Step through the phi offsets, four a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_ctl_q   <= '0;
      busy_q        <= 1'b0;
      phase_q       <= '0;
      merge_q       <= 1'b0;
      merge_phase_q <= '0;
      merge_last_q  <= 1'b0;
      gather_q      <= 1'b0;
    end else begin
      if (start_i) begin
        frame_ctl_q <= ctl_i;
        busy_q      <= 1'b1;
        phase_q     <= '0;
      end else if (busy_q) begin
        busy_q  <= phase_q != LAST_PHASE;
        phase_q <= phase_q + PHASE_W'(1);
      end
      merge_q       <= busy_q;
      merge_phase_q <= phase_q;
      merge_last_q  <= busy_q && phase_q == LAST_PHASE;
      gather_q      <= merge_q && merge_last_q;
    end
  end

  assign minimum = frame_ctl_q.cfg.region_min[REGION];

  // Widen the slope ranges by the tolerance at the start. Both superlayers are held from the
  // start on, and the tolerance reaches every cell, so its buffer tree stays out of the compares.
  always_comb begin
    for (int w = 0; w < WIRES; w++) begin
      wide_hi_axial_d[w]  = WIDE_W'(axial_i[w].hi) + WIDE_W'(ctl_i.cfg.slope_tol);
      wide_hi_stereo_d[w] = WIDE_W'(stereo_i[w].hi) + WIDE_W'(ctl_i.cfg.slope_tol);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      wide_hi_axial_q  <= wide_hi_axial_d;
      wide_hi_stereo_q <= wide_hi_stereo_d;
    end
  end

  // Prefer the higher offset only on a higher count
  function automatic candidate_t pick(candidate_t lower, candidate_t higher);
    return higher.ok && (!lower.ok || higher.count > lower.count) ? higher : lower;
  endfunction

  // Keep the best of this phase's four offsets for every axial cell. The axial
  // count is common to all offsets, so the stereo count ranks the sums, and the
  // region minimum is checked once on the winner, since no other sum exceeds it.
  always_comb begin
    logic stereo_valid;
    logic [COUNT_W-1:0] stereo_count;
    logic [SLOPE_W-1:0] stereo_lo;
    logic [WIDE_W-1:0] stereo_wide_hi;
    int stereo_wire;
    for (int w = 0; w < WIRES; w++) begin
      for (int j = 0; j < LANES_PER_PHASE; j++) begin
        stereo_valid = 1'b0;
        stereo_count = '0;
        stereo_lo = '0;
        stereo_wide_hi = '0;
        for (int phase = 0; phase < PHASES; phase++) begin
          stereo_wire = w + LANES_PER_PHASE * phase + j - PHI_CENTER;
          if (phase_q == PHASE_W'(phase) && stereo_wire >= 0 && stereo_wire < WIRES) begin
            stereo_valid = stereo_i[stereo_wire].valid;
            stereo_count = stereo_i[stereo_wire].count;
            stereo_lo = stereo_i[stereo_wire].lo;
            stereo_wide_hi = wide_hi_stereo_q[stereo_wire];
          end
        end
        lane_best[w][j].ok = stereo_valid && WIDE_W'(axial_i[w].lo) <= stereo_wide_hi &&
            WIDE_W'(stereo_lo) <= wide_hi_axial_q[w];
        lane_best[w][j].count = stereo_count;
        lane_best[w][j].lane = PHASE_LANE_W'(j);
      end

      // Reduce the offsets as a tree
      for (int step = 1; step < LANES_PER_PHASE; step *= 2) begin
        for (int j = 0; j + step < LANES_PER_PHASE; j += 2 * step) begin
          lane_best[w][j] = pick(lane_best[w][j], lane_best[w][j+step]);
        end
      end
      candidate_d[w] = lane_best[w][0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      candidate_q <= candidate_d;
    end
  end

  // Keep the highest sum, the lower offset on a tie
  always_comb begin
    for (int w = 0; w < WIRES; w++) begin
      best_d[w] = merge_phase_q == '0 ? '0 : best_q[w];
      if (candidate_q[w].ok && (!best_d[w].ok || candidate_q[w].count > best_d[w].count)) begin
        best_d[w].ok = 1'b1;
        best_d[w].count = candidate_q[w].count;
        best_d[w].phi = {merge_phase_q, candidate_q[w].lane};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_q) begin
      best_q <= best_d;
    end
  end

  // Pair each axial cell whose best sum reaches the minimum
  always_comb begin
    for (int w = 0; w < WIRES; w++) begin
      best_sum[w] = SUM_W'(axial_i[w].count) + SUM_W'(best_q[w].count);
      paired[w]   = axial_i[w].valid && best_q[w].ok && best_sum[w] >= minimum;
    end
  end

  // Gather the winning stereo cell of every paired axial cell
  always_comb begin
    int   stereo_wire;
    logic chosen;
    for (int w = 0; w < WIRES; w++) begin
      rseg_d[w] = '0;
      rseg_d[w].valid = paired[w];
      rseg_d[w].lo_axial = axial_i[w].lo;
      rseg_d[w].hits_axial = axial_i[w].hits;
      if (paired[w]) begin
        rseg_d[w].phi = best_q[w].phi;
        rseg_d[w].sum = best_sum[w];
      end
      stereo_found[w] = 1'b0;
      for (int phi = 0; phi < PHI_OFFSETS; phi++) begin
        stereo_wire = w + phi - PHI_CENTER;
        chosen = paired[w] && best_q[w].phi == PHI_W'(phi);
        if (chosen && stereo_wire >= 0 && stereo_wire < WIRES) begin
          rseg_d[w].lo_stereo   = stereo_i[stereo_wire].lo;
          rseg_d[w].hits_stereo = stereo_i[stereo_wire].hits;
          stereo_found[w]       = stereo_i[stereo_wire].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      ctl_q  <= '0;
    end else begin
      done_q <= gather_q;
      if (gather_q) begin
        ctl_q <= frame_ctl_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_q) begin
      rseg_q <= rseg_d;
    end
  end

  assign done_o = done_q;
  assign ctl_o  = ctl_q;
  assign rseg_o = rseg_q;

  // Collect the valid bits for the checks
  always_comb begin
    for (int w = 0; w < WIRES; w++) begin
      axial_valid[w] = axial_i[w].valid;
      paired_out[w] = rseg_q[w].valid;
      above_minimum[w] = rseg_q[w].sum >= ctl_q.cfg.region_min[REGION];
      wide_stale[w] =
          wide_hi_axial_q[w] != WIDE_W'(axial_i[w].hi) + WIDE_W'(frame_ctl_q.cfg.slope_tol) ||
          wide_hi_stereo_q[w] != WIDE_W'(stereo_i[w].hi) + WIDE_W'(frame_ctl_q.cfg.slope_tol);
    end
  end

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(StartWhileBusy, start_i && (busy_q || merge_q || gather_q), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(WideRangeStale, busy_q && |wide_stale, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(PairWithoutAxial, gather_q && |(paired & ~axial_valid), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(PairWithoutStereo, gather_q && |(paired & ~stereo_found), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(PairBelowMinimum, done_q && |(paired_out & ~above_minimum), clk_i, rst_ni)
  `FSY_COVER(RegionSegmentFound, done_q && |paired_out, clk_i, rst_ni)

endmodule
