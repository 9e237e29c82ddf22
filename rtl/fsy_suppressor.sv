// Segment suppressor

`include "fsy_assert.svh"

module fsy_suppressor
  import fsy_pkg::*;
#(
    parameter int unsigned SUPERLAYER = 0,
    localparam int unsigned COUNT_OUT_W = 7,
    localparam int unsigned GROUP = 16,
    localparam int unsigned GROUPS = WIRES / GROUP,
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1),
    localparam int unsigned TOTAL_W = $clog2(WIRES + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pattern_valid_i,
    input  logic          [    SLOPE_W-1:0] pattern_index_i,
    input  logic                            pattern_last_i,
    input  pattern_cell_t [      WIRES-1:0] pattern_i,
    input  frame_ctl_t                      ctl_i,
    output logic                            done_o,
    output frame_ctl_t                      ctl_o,
    output seg_cell_t     [      WIRES-1:0] seg_o,
    output logic          [COUNT_OUT_W-1:0] count_o
);

  localparam logic [COUNT_OUT_W-1:0] COUNT_MAX = '1;

  // Running best per cell
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [SLOPE_W-1:0] lo;
    logic [SLOPE_W-1:0] hi;
    logic [LAYERS-1:0]  hits;
  } best_t;

  best_t      [      WIRES-1:0]                    best_d;
  best_t      [      WIRES-1:0]                    best_q;

  // Judge and count stages
  logic                                            judge_q;
  logic                                            total_q;
  frame_ctl_t                                      frame_ctl_q;
  logic       [      WIRES-1:0]                    pass;
  logic       [      WIRES-1:0]                    survive;
  logic       [      WIRES-1:0]                    survive_q;
  logic       [     GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_d;
  logic       [     GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic       [    TOTAL_W-1:0]                    total;

  // Output registers
  logic                                            done_q;
  frame_ctl_t                                      ctl_q;
  seg_cell_t  [      WIRES-1:0]                    seg_q;
  logic       [COUNT_OUT_W-1:0]                    count_q;

  logic       [    COUNT_W-1:0]                    minimum;

  // Track the best count and its slope range while the patterns stream in
  always_comb begin
    best_d = best_q;
    for (int w = 0; w < WIRES; w++) begin
      if (pattern_index_i == '0 || pattern_i[w].count > best_q[w].count) begin
        best_d[w].count = pattern_i[w].count;
        best_d[w].lo    = pattern_index_i;
        best_d[w].hi    = pattern_index_i;
        best_d[w].hits  = pattern_i[w].hits;
      end else if (pattern_i[w].count == best_q[w].count) begin
        best_d[w].hi = pattern_index_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pattern_valid_i) begin
      best_q <= best_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judge_q     <= 1'b0;
      total_q     <= 1'b0;
      frame_ctl_q <= '0;
    end else begin
      judge_q <= pattern_valid_i && pattern_last_i;
      total_q <= judge_q;
      if (pattern_valid_i && pattern_last_i) begin
        frame_ctl_q <= ctl_i;
      end
    end
  end

  // Threshold and suppress neighbours on the unsuppressed counts
  assign minimum = frame_ctl_q.cfg.sl_min[SUPERLAYER];

  always_comb begin
    for (int w = 0; w < WIRES; w++) begin
      pass[w] = best_q[w].count >= minimum;
    end
    for (int w = 0; w < WIRES; w++) begin
      survive[w] = pass[w];
      if (w < WIRES - 1) begin
        if (pass[w+1] && best_q[w+1].count >= best_q[w].count) begin
          survive[w] = 1'b0;
        end
      end
      if (w > 0) begin
        if (pass[w-1] && best_q[w-1].count > best_q[w].count) begin
          survive[w] = 1'b0;
        end
      end
    end
  end

  // Count survivors in groups, then in total, each as a tree of pairwise sums
  always_comb begin
    logic [GROUP-1:0][GROUP_COUNT_W-1:0] partial;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < GROUP; i++) begin
        partial[i] = GROUP_COUNT_W'(survive[g*GROUP+i]);
      end
      for (int step = 1; step < GROUP; step = step * 2) begin
        for (int i = 0; i + step < GROUP; i = i + 2 * step) begin
          partial[i] = partial[i] + partial[i+step];
        end
      end
      group_count_d[g] = partial[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (judge_q) begin
      survive_q     <= survive;
      group_count_q <= group_count_d;
    end
  end

  always_comb begin
    logic [GROUPS-1:0][TOTAL_W-1:0] partial;
    for (int g = 0; g < GROUPS; g++) begin
      partial[g] = TOTAL_W'(group_count_q[g]);
    end
    for (int step = 1; step < GROUPS; step = step * 2) begin
      for (int g = 0; g + step < GROUPS; g = g + 2 * step) begin
        partial[g] = partial[g] + partial[g+step];
      end
    end
    total = partial[0];
  end

  // Publish the segments with the done strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      ctl_q   <= '0;
      count_q <= '0;
    end else begin
      done_q <= total_q;
      if (total_q) begin
        ctl_q   <= frame_ctl_q;
        count_q <= total > TOTAL_W'(COUNT_MAX) ? COUNT_MAX : COUNT_OUT_W'(total);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (total_q) begin
      for (int w = 0; w < WIRES; w++) begin
        seg_q[w].valid <= survive_q[w];
        seg_q[w].count <= best_q[w].count;
        seg_q[w].lo    <= best_q[w].lo;
        seg_q[w].hi    <= best_q[w].hi;
        seg_q[w].hits  <= best_q[w].hits;
      end
    end
  end

  assign done_o  = done_q;
  assign ctl_o   = ctl_q;
  assign seg_o   = seg_q;
  assign count_o = count_q;

  // Count survivors for the checks
  int survivors;
  assign survivors = $countones(survive_q);

  `FSY_ASSERT_KNOWN(PatternKnown, {pattern_valid_i, pattern_last_i}, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(LastWithoutValid, pattern_last_i && !pattern_valid_i, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(AdjacentSurvivors, judge_q && |(survive[WIRES-1:1] & survive[WIRES-2:0]),
                    clk_i, rst_ni)
  `FSY_ASSERT_NEVER(SurvivorBelowMinimum, judge_q && |(survive & ~pass), clk_i, rst_ni)
  `FSY_ASSERT(RangeOrdered, total_q |-> best_q[0].lo <= best_q[0].hi, clk_i, rst_ni)
  `FSY_ASSERT(
      CountMatches,
      done_q |-> count_q == (survivors > 32'(COUNT_MAX) ? COUNT_MAX : COUNT_OUT_W'(survivors)),
      clk_i, rst_ni)
  `FSY_COVER(CountSaturated, done_q && count_q == COUNT_MAX, clk_i, rst_ni)
  `FSY_COVER(EdgeSurvivors, total_q && survive_q[0] && survive_q[WIRES-1], clk_i, rst_ni)

endmodule
