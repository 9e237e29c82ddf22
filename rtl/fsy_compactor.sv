// Region segment compactor

`include "fsy_assert.svh"

module fsy_compactor
  import fsy_pkg::*;
#(
    localparam int unsigned GROUP = 16,
    localparam int unsigned GROUPS = POSITIONS / GROUP,
    localparam int unsigned LOCAL_W = $clog2(GROUP),
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1),
    localparam int unsigned TOTAL_W = $clog2(POSITIONS + 1),
    localparam int unsigned RANK_W = $clog2(SEG_CAP) + 1,
    localparam int unsigned REGION_COUNT_W = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  frame_ctl_t                             ctl_i,
    input  rseg_cell_t    [REGIONS-1:0][WIRES-1:0] rseg_i,
    output logic                                   done_o,
    output frame_ctl_t                             ctl_o,
    output rseg_list_t    [REGIONS-1:0]            list_o,
    output region_flags_t                          flags_o
);

  localparam logic [RANK_W-1:0] CAP = RANK_W'(SEG_CAP);
  localparam logic [REGION_COUNT_W-1:0] REGION_COUNT_MAX = '1;

  // Position occupancy and its prefix counts
  logic          [REGIONS-1:0][POSITIONS-1:0]                    present;
  logic          [REGIONS-1:0][POSITIONS-1:0]                    present_q;
  logic          [REGIONS-1:0][POSITIONS-1:0][      LOCAL_W-1:0] local_d;
  logic          [REGIONS-1:0][POSITIONS-1:0][      LOCAL_W-1:0] local_q;
  logic          [REGIONS-1:0][   GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_d;
  logic          [REGIONS-1:0][   GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic          [REGIONS-1:0][   GROUPS-1:0][       RANK_W-1:0] base_d;
  logic          [REGIONS-1:0][   GROUPS-1:0][       RANK_W-1:0] base_q;
  logic          [REGIONS-1:0][  TOTAL_W-1:0]                    total_d;
  logic          [REGIONS-1:0][  TOTAL_W-1:0]                    total_q;
  rseg_list_t    [REGIONS-1:0]                                   list_d;

  // Stage strobes
  frame_ctl_t                                                    frame_ctl_q;
  logic                                                          base_valid_q;
  logic                                                          select_valid_q;

  // Outputs
  logic                                                          done_q;
  frame_ctl_t                                                    ctl_q;
  rseg_list_t    [REGIONS-1:0]                                   list_q;
  region_flags_t                                                 flags_q;

  // Mark the occupied positions, which hold at most one segment each
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      for (int k = 0; k < POSITIONS; k++) begin
        present[r][k] = rseg_i[r][2*k].valid || rseg_i[r][2*k+1].valid;
      end
    end
  end

  // Count the occupied positions below each one within its group
  always_comb begin
    logic [GROUP-1:0][LOCAL_W-1:0] inclusive;
    logic [GROUP-1:0][LOCAL_W-1:0] previous;
    for (int r = 0; r < REGIONS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int i = 0; i < GROUP; i++) begin
          inclusive[i] = LOCAL_W'(present[r][g*GROUP+i]);
        end
        for (int step = 1; step < GROUP; step = step * 2) begin
          previous = inclusive;
          for (int i = step; i < GROUP; i++) begin
            inclusive[i] = previous[i] + previous[i-step];
          end
        end
        for (int i = 0; i < GROUP; i++) begin
          local_d[r][g*GROUP+i] = i == 0 ? '0 : inclusive[i-1];
        end
        group_count_d[r][g] = GROUP_COUNT_W'(inclusive[GROUP-2]) +
            GROUP_COUNT_W'(present[r][g*GROUP+GROUP-1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      present_q     <= present;
      local_q       <= local_d;
      group_count_q <= group_count_d;
    end
  end

  // Count the occupied positions below each group, saturating at the cap
  always_comb begin
    logic [GROUPS-1:0][TOTAL_W-1:0] inclusive;
    logic [GROUPS-1:0][TOTAL_W-1:0] previous;
    for (int r = 0; r < REGIONS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        inclusive[g] = TOTAL_W'(group_count_q[r][g]);
      end
      for (int step = 1; step < GROUPS; step = step * 2) begin
        previous = inclusive;
        for (int g = step; g < GROUPS; g++) begin
          inclusive[g] = previous[g] + previous[g-step];
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        base_d[r][g] = '0;
        if (g > 0) begin
          base_d[r][g] = inclusive[g-1] > TOTAL_W'(SEG_CAP) ? CAP : RANK_W'(inclusive[g-1]);
        end
      end
      total_d[r] = inclusive[GROUPS-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (base_valid_q) begin
      base_q  <= base_d;
      total_q <= total_d;
    end
  end

  // Route each of the first eight segments to the slot named by its rank
  always_comb begin
    logic [RANK_W:0] rank;
    rseg_t entry;
    for (int r = 0; r < REGIONS; r++) begin
      list_d[r] = '0;
      for (int k = 0; k < POSITIONS; k++) begin
        rank  = (RANK_W + 1)'(base_q[r][k/GROUP]) + (RANK_W + 1)'(local_q[r][k]);
        entry = '0;
        if (rseg_i[r][2*k].valid) begin
          entry = cell_entry(rseg_i[r][2*k], WIRE_W'(2 * k));
        end else begin
          entry = cell_entry(rseg_i[r][2*k+1], WIRE_W'(2 * k + 1));
        end
        for (int slot = 0; slot < SEG_CAP; slot++) begin
          if (present_q[r][k] && rank == (RANK_W + 1)'(slot)) begin
            list_d[r][slot] = list_d[r][slot] | entry;
          end
        end
      end
    end
  end

  function automatic rseg_t cell_entry(input rseg_cell_t segment,
                                       input logic [WIRE_W-1:0] axial_wire);
    rseg_t entry;
    entry.valid       = segment.valid;
    entry.axial_wire  = axial_wire;
    entry.phi         = segment.phi;
    entry.sum         = segment.sum;
    entry.lo_axial    = segment.lo_axial;
    entry.lo_stereo   = segment.lo_stereo;
    entry.hits_axial  = segment.hits_axial;
    entry.hits_stereo = segment.hits_stereo;
    return entry;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_ctl_q    <= '0;
      base_valid_q   <= 1'b0;
      select_valid_q <= 1'b0;
      done_q         <= 1'b0;
      ctl_q          <= '0;
      list_q         <= '0;
      flags_q        <= '0;
    end else begin
      base_valid_q   <= start_i;
      select_valid_q <= base_valid_q;
      done_q         <= select_valid_q;
      if (start_i) begin
        frame_ctl_q <= ctl_i;
      end
      if (select_valid_q) begin
        ctl_q  <= frame_ctl_q;
        list_q <= list_d;
        for (int r = 0; r < REGIONS; r++) begin
          flags_q.count[r] <= total_q[r] > TOTAL_W'(REGION_COUNT_MAX) ? REGION_COUNT_MAX :
              REGION_COUNT_W'(total_q[r]);
          flags_q.overflow[r] <= total_q[r] > TOTAL_W'(SEG_CAP);
        end
      end
    end
  end

  assign done_o  = done_q;
  assign ctl_o   = ctl_q;
  assign list_o  = list_q;
  assign flags_o = flags_q;

  // Collect the checked conditions
  logic [REGIONS-1:0] shared_position;
  logic [REGIONS-1:0] list_unordered;
  logic [REGIONS-1:0] list_gap;
  logic [REGIONS-1:0] count_mismatch;
  logic [REGIONS-1:0][REGION_COUNT_W-1:0] kept;

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      shared_position[r] = 1'b0;
      for (int k = 0; k < POSITIONS; k++) begin
        shared_position[r] |= rseg_i[r][2*k].valid && rseg_i[r][2*k+1].valid;
      end
      list_unordered[r] = 1'b0;
      list_gap[r] = 1'b0;
      for (int slot = 1; slot < SEG_CAP; slot++) begin
        list_unordered[r] |= list_q[r][slot].valid &&
            list_q[r][slot].axial_wire <= list_q[r][slot-1].axial_wire;
        list_gap[r] |= list_q[r][slot].valid && !list_q[r][slot-1].valid;
      end
      kept[r] = '0;
      for (int slot = 0; slot < SEG_CAP; slot++) begin
        kept[r] += REGION_COUNT_W'(list_q[r][slot].valid);
      end
      count_mismatch[r] = flags_q.overflow[r] ? kept[r] != REGION_COUNT_W'(SEG_CAP) :
          kept[r] != flags_q.count[r];
    end
  end

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(StartWhileBusy, start_i && (base_valid_q || select_valid_q), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(SharedPosition, start_i && |shared_position, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListUnordered, done_q && |list_unordered, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListGap, done_q && |list_gap, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(CountMismatch, done_q && |count_mismatch, clk_i, rst_ni)
  `FSY_COVER(RegionOverflow, done_q && |flags_q.overflow, clk_i, rst_ni)
  `FSY_COVER(RegionCountSaturated, done_q && flags_q.count[0] == REGION_COUNT_MAX, clk_i, rst_ni)

endmodule
