// Road linker used marks

`include "fsy_assert.svh"

module fsy_link_marks
  import fsy_pkg::*;
#(
    localparam int unsigned CANDIDATES = BAND + SEG_CAP + BAND,
    localparam int unsigned NUMBER_W   = $clog2(CANDIDATES),
    localparam int unsigned INDEX_W    = $clog2(SEG_CAP)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    seen_i,
    input  logic                                                    union_i,
    input  logic [       TOL_W-1:0]                                 pos_tol_i,
    input  logic [       TOL_W-1:0]                                 phi_tol_i,
    input  logic [     SEG_CAP-1:0][       POS_W-1:0]               inner_pos_i,
    input  logic [     SEG_CAP-1:0][       PHI_W-1:0]               inner_phi_i,
    input  logic [BAND_REGIONS-1:0][     SEG_CAP-1:0][   POS_W-1:0] kept_pos_i,
    input  logic [BAND_REGIONS-1:0][  CANDIDATES-1:0][   PHI_W-1:0] phi_i,
    input  logic                                                    mark_i,
    input  logic [     INDEX_W-1:0]                                 mark_index_i,
    input  logic [ROAD_ENTRIES-1:0]                                 entries_i,
    input  logic [ROAD_ENTRIES-1:0][BAND_REGIONS-1:0][NUMBER_W-1:0] numbers_i,
    output logic [     SEG_CAP-1:0]                                 inner_seen_o,
    output logic [BAND_REGIONS-1:0][  CANDIDATES-1:0]               seen_o
);

  localparam int unsigned KEPT_FIRST = BAND;
  localparam int unsigned UPPER_FIRST = BAND + SEG_CAP;

  typedef logic signed [EXT_POS_W-1:0] ext_pos_t;
  typedef logic signed [EXT_POS_W:0] pos_step_t;
  typedef logic signed [PHI_W:0] phi_step_t;

  // Place a candidate in the extended positions; the halo bands have fixed positions
  function automatic ext_pos_t candidate_pos(input int unsigned c, input logic [POS_W-1:0] kept);
    if (c < KEPT_FIRST) begin
      return ext_pos_t'(int'(c) - int'(BAND));
    end
    if (c < UPPER_FIRST) begin
      return ext_pos_t'({1'b0, kept});
    end
    return ext_pos_t'(POSITIONS + c - UPPER_FIRST);
  endfunction

  function automatic logic near(input ext_pos_t pos, input ext_pos_t old_pos,
                                input logic [PHI_W-1:0] phi, input logic [PHI_W-1:0] old_phi,
                                input logic [TOL_W-1:0] pos_tol, input logic [TOL_W-1:0] phi_tol);
    pos_step_t pos_step;
    phi_step_t phi_step;
    pos_step = pos_step_t'(pos) - pos_step_t'(old_pos);
    phi_step = phi_step_t'({1'b0, phi}) - phi_step_t'({1'b0, old_phi});
    return pos_step <= pos_step_t'({1'b0, pos_tol}) && -pos_step <= pos_step_t'({1'b0, pos_tol})
        && phi_step <= phi_step_t'({1'b0, phi_tol}) && -phi_step <= phi_step_t'({1'b0, phi_tol});
  endfunction

  // Previous frame's segments and their marks
  logic [     SEG_CAP-1:0][     POS_W-1:0]            old_inner_pos_q;
  logic [     SEG_CAP-1:0][     PHI_W-1:0]            old_inner_phi_q;
  logic [BAND_REGIONS-1:0][   SEG_CAP-1:0][POS_W-1:0] old_kept_pos_q;
  logic [BAND_REGIONS-1:0][CANDIDATES-1:0][PHI_W-1:0] old_phi_q;
  logic [     SEG_CAP-1:0]                            inner_marked_q;
  logic [BAND_REGIONS-1:0][CANDIDATES-1:0]            marked_q;

  // Seen stage
  logic [     SEG_CAP-1:0]                            inner_seen;
  logic [BAND_REGIONS-1:0][CANDIDATES-1:0]            seen;

  always_comb begin
    for (int unsigned i = 0; i < SEG_CAP; i++) begin
      inner_seen[i] = 1'b0;
      for (int unsigned j = 0; j < SEG_CAP; j++) begin
        inner_seen[i] |= inner_marked_q[j] && near(
            ext_pos_t'({1'b0, inner_pos_i[i]}),
            ext_pos_t'({1'b0, old_inner_pos_q[j]}),
            inner_phi_i[i],
            old_inner_phi_q[j],
            pos_tol_i,
            phi_tol_i
        );
      end
      inner_seen[i] &= union_i;
    end
    for (int unsigned r = 0; r < BAND_REGIONS; r++) begin
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        logic [POS_W-1:0] pos;
        pos = c >= KEPT_FIRST && c < UPPER_FIRST ? kept_pos_i[r][c-KEPT_FIRST] : '0;
        seen[r][c] = 1'b0;
        for (int unsigned d = 0; d < CANDIDATES; d++) begin
          logic [POS_W-1:0] old_pos;
          old_pos = d >= KEPT_FIRST && d < UPPER_FIRST ? old_kept_pos_q[r][d-KEPT_FIRST] : '0;
          seen[r][c] |= marked_q[r][d] && near(
              candidate_pos(
                  c, pos
              ),
              candidate_pos(
                  d, old_pos
              ),
              phi_i[r][c],
              old_phi_q[r][d],
              pos_tol_i,
              phi_tol_i
          );
        end
        seen[r][c] &= union_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_seen_o <= '0;
      seen_o <= '0;
    end else if (seen_i) begin
      inner_seen_o <= inner_seen;
      seen_o <= seen;
    end
  end

  // Take this frame's segments in its seen stage, and clear the marks there
  always_ff @(posedge clk_i) begin
    if (seen_i) begin
      old_inner_pos_q <= inner_pos_i;
      old_inner_phi_q <= inner_phi_i;
      for (int unsigned r = 0; r < BAND_REGIONS; r++) begin
        old_kept_pos_q[r] <= kept_pos_i[r];
        old_phi_q[r] <= phi_i[r];
      end
    end
  end

  // Mark the row's inner segment and the candidates that its marking entries picked
  logic [     SEG_CAP-1:0]                 inner_marks;
  logic [BAND_REGIONS-1:0][CANDIDATES-1:0] marks;

  always_comb begin
    inner_marks = '0;
    inner_marks[mark_index_i] = |entries_i;
    marks = '0;
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      for (int unsigned r = 0; r < BAND_REGIONS; r++) begin
        for (int unsigned c = 0; c < CANDIDATES; c++) begin
          marks[r][c] |= entries_i[e] && numbers_i[e][r] == NUMBER_W'(c);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_marked_q <= '0;
      marked_q <= '0;
    end else if (seen_i) begin
      inner_marked_q <= '0;
      marked_q <= '0;
    end else if (mark_i) begin
      inner_marked_q <= inner_marked_q | inner_marks;
      marked_q <= marked_q | marks;
    end
  end

  `FSY_ASSERT_NEVER(MarkInSeenStage, seen_i && mark_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(SeenKnown, seen_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(MarkKnown, mark_i, clk_i, rst_ni)

endmodule
