// Region segment compactor

`include "fsy_assert.svh"

module fsy_compactor
  import fsy_pkg::*;
#(
    localparam int unsigned GROUP = 16,
    localparam int unsigned GROUPS = POSITIONS / GROUP,
    localparam int unsigned POSITION_W = $clog2(POSITIONS),
    localparam int unsigned LOCAL_W = $clog2(GROUP),
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1),
    localparam int unsigned TOTAL_W = $clog2(POSITIONS + 1),
    localparam int unsigned RANK_W = $clog2(SEG_CAP) + 1,
    localparam int unsigned REGION_COUNT_W = 4,
    localparam int unsigned KINDS = 2,
    localparam int unsigned NEW = 0,
    localparam int unsigned OLD = 1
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
  localparam logic [RANK_W-1:0] BASE_MAX = REGION_COUNT_MAX;

  // Windows of the previous kept list
  logic          [REGIONS-1:0][  SEG_CAP-1:0][  POSITIONS-1:0]                    entry_position;
  logic          [REGIONS-1:0][  SEG_CAP-1:0][PHI_OFFSETS-1:0]                    entry_phi;
  logic          [REGIONS-1:0][  SEG_CAP-1:0][  POSITIONS-1:0]                    position_near;
  logic          [REGIONS-1:0][  SEG_CAP-1:0][PHI_OFFSETS-1:0]                    phi_near;

  // New and old segments by position
  logic          [  KINDS-1:0][  REGIONS-1:0][  POSITIONS-1:0]                    marks_d;
  logic          [  KINDS-1:0][  REGIONS-1:0][  POSITIONS-1:0]                    marks_q;

  // Prefix counts of each kind
  logic          [  KINDS-1:0][  REGIONS-1:0][  POSITIONS-1:0][      LOCAL_W-1:0] local_d;
  logic          [  KINDS-1:0][  REGIONS-1:0][  POSITIONS-1:0][      LOCAL_W-1:0] local_q;
  logic          [  KINDS-1:0][  REGIONS-1:0][     GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic          [  KINDS-1:0][  REGIONS-1:0][     GROUPS-1:0][       RANK_W-1:0] base_d;
  logic          [  KINDS-1:0][  REGIONS-1:0][     GROUPS-1:0][       RANK_W-1:0] base_q;
  logic          [  KINDS-1:0][  REGIONS-1:0][     RANK_W-1:0]                    kind_total_d;
  logic          [  KINDS-1:0][  REGIONS-1:0][     RANK_W-1:0]                    kind_total_q;

  // Kept segments and their slots
  logic          [REGIONS-1:0][POSITIONS-1:0]                                     keep_d;
  logic          [REGIONS-1:0][POSITIONS-1:0]                                     keep_q;
  logic          [REGIONS-1:0][POSITIONS-1:0][SEG_INDEX_W-1:0]                    slot_d;
  logic          [REGIONS-1:0][POSITIONS-1:0][SEG_INDEX_W-1:0]                    slot_q;
  logic          [REGIONS-1:0][  TOTAL_W-1:0]                                     total_d;
  logic          [REGIONS-1:0][  TOTAL_W-1:0]                                     total_q;
  rseg_list_t    [REGIONS-1:0]                                                    list_d;

  // Stage strobes
  frame_ctl_t                                                                     frame_ctl_q;
  logic                                                                           local_valid_q;
  logic                                                                           rank_valid_q;
  logic                                                                           select_valid_q;

  // Outputs
  logic                                                                           done_q;
  frame_ctl_t                                                                     ctl_q;
  rseg_list_t    [REGIONS-1:0]                                                    list_q;
  region_flags_t                                                                  flags_q;

  // Decode the previous kept list
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      for (int slot = 0; slot < SEG_CAP; slot++) begin
        entry_position[r][slot] = '0;
        entry_phi[r][slot]      = '0;
        if (list_q[r][slot].valid) begin
          entry_position[r][slot][list_q[r][slot].axial_wire[POSITION_W:1]] = 1'b1;
          entry_phi[r][slot][list_q[r][slot].phi] = 1'b1;
        end
      end
    end
  end

  // Widen each entry by the frame's tolerances
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      for (int slot = 0; slot < SEG_CAP; slot++) begin
        position_near[r][slot] = entry_position[r][slot];
        phi_near[r][slot]      = entry_phi[r][slot];
        for (int distance = 1; distance < 2 ** TOL_W; distance++) begin
          if (TOL_W'(distance) <= ctl_i.cfg.window.pos_tol) begin
            position_near[r][slot] |= entry_position[r][slot] << distance;
            position_near[r][slot] |= entry_position[r][slot] >> distance;
          end
          if (TOL_W'(distance) <= ctl_i.cfg.window.phi_tol) begin
            phi_near[r][slot] |= entry_phi[r][slot] << distance;
            phi_near[r][slot] |= entry_phi[r][slot] >> distance;
          end
        end
      end
    end
  end

  // Mark each occupied position new or old, a position holding at most one segment
  always_comb begin
    logic present;
    logic near;
    logic [PHI_W-1:0] phi;
    for (int r = 0; r < REGIONS; r++) begin
      for (int k = 0; k < POSITIONS; k++) begin
        present = rseg_i[r][2*k].valid || rseg_i[r][2*k+1].valid;
        phi = rseg_i[r][2*k].valid ? rseg_i[r][2*k].phi : rseg_i[r][2*k+1].phi;
        near = 1'b0;
        for (int slot = 0; slot < SEG_CAP; slot++) begin
          near |= position_near[r][slot][k] && phi_near[r][slot][phi];
        end
        marks_d[OLD][r][k] = present && ctl_i.union_formed && near;
        marks_d[NEW][r][k] = present && !marks_d[OLD][r][k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      marks_q <= marks_d;
    end
  end

  // Count the marks below each position within its group
  always_comb begin
    logic [GROUP-1:0][LOCAL_W-1:0] inclusive;
    logic [GROUP-1:0][LOCAL_W-1:0] previous;
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int r = 0; r < REGIONS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          for (int i = 0; i < GROUP; i++) begin
            inclusive[i] = LOCAL_W'(marks_q[kind][r][g*GROUP+i]);
          end
          for (int step = 1; step < GROUP; step = step * 2) begin
            previous = inclusive;
            for (int i = step; i < GROUP; i++) begin
              inclusive[i] = previous[i] + previous[i-step];
            end
          end
          for (int i = 0; i < GROUP; i++) begin
            local_d[kind][r][g*GROUP+i] = i == 0 ? '0 : inclusive[i-1];
          end

          // Take a full group from its marks, since the last prefix count wraps to zero there
          group_count[kind][r][g] = {&marks_q[kind][r][g*GROUP+:GROUP], inclusive[GROUP-1]};
        end
      end
    end
  end

  // Count the marks below each group and of each kind, saturating at the largest region count.
  // The counts keep four bits and a flag for 16 or more, so no carry runs past the fourth bit.
  always_comb begin
    logic [GROUPS-1:0][RANK_W:0] sum;
    logic [GROUPS-1:0][RANK_W-1:0] inclusive;
    logic [GROUPS-1:0][RANK_W-1:0] previous;
    logic [GROUPS-1:0] full;
    logic [GROUPS-1:0] previous_full;
    for (int r = 0; r < REGIONS; r++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int g = 0; g < GROUPS; g++) begin
          inclusive[g] = RANK_W'(group_count[kind][r][g]);
          full[g] = group_count[kind][r][g][GROUP_COUNT_W-1];
        end
        for (int step = 1; step < GROUPS; step = step * 2) begin
          previous = inclusive;
          previous_full = full;
          for (int g = step; g < GROUPS; g++) begin
            sum[g] = (RANK_W + 1)'(previous[g]) + (RANK_W + 1)'(previous[g-step]);
            inclusive[g] = sum[g][RANK_W-1:0];
            full[g] = previous_full[g] || previous_full[g-step] || sum[g][RANK_W];
          end
        end
        for (int g = 0; g < GROUPS; g++) begin
          base_d[kind][r][g] = '0;
          if (g > 0) begin
            base_d[kind][r][g] = full[g-1] ? BASE_MAX : inclusive[g-1];
          end
        end
        kind_total_d[kind][r] = full[GROUPS-1] ? BASE_MAX : inclusive[GROUPS-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (local_valid_q) begin
      local_q      <= local_d;
      base_q       <= base_d;
      kind_total_q <= kind_total_d;
    end
  end

  // Rank every segment within its kind and give the kept ones their slots
  always_comb begin
    logic [KINDS-1:0][RANK_W:0] sum;
    logic [KINDS-1:0][RANK_W-1:0] rank;
    logic [RANK_W-1:0] room;
    logic [RANK_W-1:0] old_before;
    for (int r = 0; r < REGIONS; r++) begin
      total_d[r] = TOTAL_W'(kind_total_q[NEW][r]) + TOTAL_W'(kind_total_q[OLD][r]);
      room = kind_total_q[NEW][r] > CAP ? '0 : CAP - kind_total_q[NEW][r];
      for (int k = 0; k < POSITIONS; k++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          sum[kind]  = (RANK_W + 1)'(base_q[kind][r][k/GROUP]) + (RANK_W + 1)'(local_q[kind][r][k]);
          rank[kind] = sum[kind] > (RANK_W + 1)'(SEG_CAP) ? CAP : RANK_W'(sum[kind]);
        end
        old_before = rank[OLD] < room ? rank[OLD] : room;
        keep_d[r][k] = (marks_q[NEW][r][k] && rank[NEW] < CAP) ||
            (marks_q[OLD][r][k] && rank[OLD] < room);
        slot_d[r][k] = SEG_INDEX_W'(rank[NEW] + old_before);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid_q) begin
      keep_q  <= keep_d;
      slot_q  <= slot_d;
      total_q <= total_d;
    end
  end

  // Route each kept segment to its slot
  always_comb begin
    rseg_t entry;
    for (int r = 0; r < REGIONS; r++) begin
      list_d[r] = '0;
      for (int k = 0; k < POSITIONS; k++) begin
        entry = '0;
        if (rseg_i[r][2*k].valid) begin
          entry = cell_entry(rseg_i[r][2*k], WIRE_W'(2 * k));
        end else begin
          entry = cell_entry(rseg_i[r][2*k+1], WIRE_W'(2 * k + 1));
        end
        for (int slot = 0; slot < SEG_CAP; slot++) begin
          if (keep_q[r][k] && slot_q[r][k] == SEG_INDEX_W'(slot)) begin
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
      local_valid_q  <= 1'b0;
      rank_valid_q   <= 1'b0;
      select_valid_q <= 1'b0;
      done_q         <= 1'b0;
      ctl_q          <= '0;
      list_q         <= '0;
      flags_q        <= '0;
    end else begin
      local_valid_q  <= start_i;
      rank_valid_q   <= local_valid_q;
      select_valid_q <= rank_valid_q;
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
  logic [REGIONS-1:0] old_kept;
  logic [REGIONS-1:0] new_dropped;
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
      old_kept[r] = |(keep_q[r] & marks_q[OLD][r]);
      new_dropped[r] = |(~keep_q[r] & marks_q[NEW][r]);
    end
  end

  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(StartWhileBusy, start_i && (local_valid_q || rank_valid_q || select_valid_q),
                    clk_i, rst_ni)
  `FSY_ASSERT(DoneOnSchedule, start_i |-> ##COMPACT_STEPS done_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListChangedBeforeSelect,
                    (local_valid_q || rank_valid_q || select_valid_q) && !$stable(rseg_i), clk_i,
                    rst_ni)
  `FSY_ASSERT_NEVER(SharedPosition, start_i && |shared_position, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(OldWithoutUnion, local_valid_q && !frame_ctl_q.union_formed && |marks_q[OLD],
                    clk_i, rst_ni)
  `FSY_ASSERT_NEVER(OldKeptBeforeNew, done_q && |(old_kept & new_dropped), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListUnordered, done_q && |list_unordered, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListGap, done_q && |list_gap, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(CountMismatch, done_q && |count_mismatch, clk_i, rst_ni)
  `FSY_COVER(RegionOverflow, done_q && |flags_q.overflow, clk_i, rst_ni)
  `FSY_COVER(RegionCountSaturated, done_q && flags_q.count[0] == REGION_COUNT_MAX, clk_i, rst_ni)
  `FSY_COVER(OldSegmentKept, done_q && |old_kept, clk_i, rst_ni)
  `FSY_COVER(OldSegmentDropped, done_q && |(marks_q[OLD] & ~keep_q), clk_i, rst_ni)

endmodule
