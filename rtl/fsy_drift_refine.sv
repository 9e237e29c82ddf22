// Drift-time refinement

`include "fsy_assert.svh"

module fsy_drift_refine
  import fsy_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned KINDS = 2,
    localparam int unsigned INDEX_W = $clog2(SEG_CAP),
    localparam int unsigned SLOPE_INDEX_W = $clog2(SLOPES),
    localparam int unsigned CELL_W = WIRE_W + 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           release_i,
    input  frame_ctl_t                                     release_ctl_i,
    input  entry_list_t     [  LANES-1:0]                  entries_i,
    input  logic                                           list_done_i,
    input  frame_ctl_t                                     list_ctl_i,
    input  rseg_list_t      [REGIONS-1:0]                  list_i,
    input  shift_table_t    [  BANKS-1:0]                  shift_i,
    input  nominal_table_t  [  BANKS-1:0]                  nominal_i,
    input  distance_table_t [  BANKS-1:0]                  distance_i,
    output logic                                           done_o,
    output frame_ctl_t                                     ctl_o,
    input  logic                                           corr_read_i,
    input  logic            [ SLOT_W-1:0]                  corr_slot_i,
    input  logic            [REGIONS-1:0][SEG_INDEX_W-1:0] corr_index_i,
    output rseg_corr_t      [REGIONS-1:0]                  corr_o
);

  // Size the sets from the schedule. Release to the compactor's done takes one finder cycle per
  // pattern plus 18, and a frame's set is last read two cycles after its last issue.
  localparam int unsigned LIST_DELAY = SLOPES + 18;
  localparam int unsigned LOOKUP_DELAY = 2;
  localparam int unsigned SET_HOLD = LIST_DELAY + SEG_CAP - 1 + LOOKUP_DELAY;
  localparam int unsigned SETS = (SET_HOLD + RELEASE_FLOOR) / RELEASE_FLOOR;
  localparam int unsigned SET_W = SETS > 1 ? $clog2(SETS) : 1;

  // Done follows the eight issue cycles and four more stages
  localparam int unsigned DONE_DELAY = SEG_CAP + 4;

  localparam int unsigned AXIAL = 0;
  localparam int unsigned STEREO = 1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(SEG_CAP - 1);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS - 1);
  localparam int CORR_MIN = -(1 << (NOMINAL_W - 1)) - ((1 << DISTANCE_W) - 1);
  localparam int CORR_MAX = (1 << (NOMINAL_W - 1)) - 1 + (1 << (NOMINAL_W - 1));

  // Reference layers, first choice first
  localparam int unsigned REFERENCE_ORDER[LAYERS] = '{2, 3, 1, 4, 0, 5};

  // Stage contents of one superlayer segment
  typedef struct packed {
    logic [CELL_W-1:0] base_wire;
    shift_pattern_t pattern;
    logic [LAYERS-1:0] hits;
    logic [SLOPE_INDEX_W-1:0] slope;
  } select_seg_t;

  typedef struct packed {
    logic [LAYERS-1:0] eligible;
    logic [LAYERS-1:0][WIRE_W-1:0] hit_wire;
    logic [SLOPE_INDEX_W-1:0] slope;
  } wire_seg_t;

  typedef struct packed {
    logic [LAYERS-1:0] timed;
    logic [LAYERS-1:0][DRIFT_BIN_W-1:0] bin;
    logic [SLOPE_INDEX_W-1:0] slope;
  } match_seg_t;

  typedef struct packed {
    logic refined;
    logic [NOMINAL_W-1:0] zero_nominal;
    logic [NOMINAL_W-1:0] nominal;
    logic [DISTANCE_W-1:0] distance;
  } reference_seg_t;

  typedef struct packed {
    logic valid;
    logic [INDEX_W-1:0] index;
  } stage_tag_t;

  // Entry-list sets
  entry_list_t    [   SETS-1:0][  LANES-1:0]              entries_q;
  logic           [   SETS-1:0]                           set_busy_d;
  logic           [   SETS-1:0]                           set_busy_q;
  logic           [  SET_W-1:0]                           write_set_q;
  logic           [  SET_W-1:0]                           read_set_q;
  logic           [  SET_W-1:0]                           frame_set_q;
  logic                                                   set_free;

  // Frame and issue state
  frame_ctl_t                                             frame_q;
  logic                                                   issue_busy_q;
  logic           [INDEX_W-1:0]                           issue_index_q;
  logic                                                   issue;
  logic           [INDEX_W-1:0]                           index;
  logic                                                   bank;
  rseg_t          [REGIONS-1:0]                           segment;

  // Pipeline stages
  stage_tag_t                                             select_tag_q;
  stage_tag_t                                             wire_tag_q;
  stage_tag_t                                             match_tag_q;
  stage_tag_t                                             reference_tag_q;
  select_seg_t    [REGIONS-1:0][  KINDS-1:0]              select_d;
  select_seg_t    [REGIONS-1:0][  KINDS-1:0]              select_q;
  wire_seg_t      [REGIONS-1:0][  KINDS-1:0]              wire_d;
  wire_seg_t      [REGIONS-1:0][  KINDS-1:0]              wire_q;
  match_seg_t     [REGIONS-1:0][  KINDS-1:0]              match_d;
  match_seg_t     [REGIONS-1:0][  KINDS-1:0]              match_q;
  reference_seg_t [REGIONS-1:0][  KINDS-1:0]              reference_d;
  reference_seg_t [REGIONS-1:0][  KINDS-1:0]              reference_q;
  logic           [REGIONS-1:0][  KINDS-1:0][   CORR_W:0] corr_sum;
  rseg_corr_t     [REGIONS-1:0]                           corr_d;

  // Correction table and read port
  rseg_corr_t     [  SLOTS-1:0][REGIONS-1:0][SEG_CAP-1:0] table_q;
  rseg_corr_t     [REGIONS-1:0]                           corr_q;
  logic                                                   done_q;
  frame_ctl_t                                             ctl_q;

  // Copy the entry lists into the next set at release
  always_ff @(posedge clk_i) begin
    if (release_i) begin
      entries_q[write_set_q] <= entries_i;
    end
  end

  // Free a set after its last lookup, which a release in the same cycle may reuse
  assign set_free = wire_tag_q.valid && wire_tag_q.index == LAST_INDEX;

  always_comb begin
    set_busy_d = set_busy_q;
    if (set_free) begin
      set_busy_d[frame_set_q] = 1'b0;
    end
    if (release_i) begin
      set_busy_d[write_set_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_busy_q  <= '0;
      write_set_q <= '0;
      read_set_q  <= '0;
      frame_set_q <= '0;
      frame_q     <= '0;
    end else begin
      set_busy_q <= set_busy_d;
      if (release_i) begin
        write_set_q <= write_set_q == LAST_SET ? '0 : write_set_q + SET_W'(1);
      end
      if (list_done_i) begin
        read_set_q  <= read_set_q == LAST_SET ? '0 : read_set_q + SET_W'(1);
        frame_set_q <= read_set_q;
        frame_q     <= list_ctl_i;
      end
    end
  end

  // Issue one region segment of each region a cycle, the first in the done cycle
  assign issue = list_done_i || issue_busy_q;
  assign index = list_done_i ? '0 : issue_index_q;
  assign bank  = list_done_i ? list_ctl_i.mask_bank : frame_q.mask_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_busy_q    <= 1'b0;
      issue_index_q   <= '0;
      select_tag_q    <= '0;
      wire_tag_q      <= '0;
      match_tag_q     <= '0;
      reference_tag_q <= '0;
    end else begin
      issue_busy_q    <= issue && index != LAST_INDEX;
      issue_index_q   <= index + INDEX_W'(1);
      select_tag_q    <= '{valid: issue, index: index};
      wire_tag_q      <= select_tag_q;
      match_tag_q     <= wire_tag_q;
      reference_tag_q <= match_tag_q;
    end
  end

  // Select the segment, its cell and its pattern
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      segment[r] = list_i[r][index];
      select_d[r][AXIAL].base_wire = CELL_W'(segment[r].axial_wire);
      select_d[r][STEREO].base_wire = CELL_W'(segment[r].axial_wire) + CELL_W'(segment[r].phi) -
          CELL_W'(PHI_CENTER);
      select_d[r][AXIAL].slope = segment[r].lo_axial[SLOPE_INDEX_W-1:0];
      select_d[r][STEREO].slope = segment[r].lo_stereo[SLOPE_INDEX_W-1:0];
      select_d[r][AXIAL].hits = segment[r].valid ? segment[r].hits_axial : '0;
      select_d[r][STEREO].hits = segment[r].valid ? segment[r].hits_stereo : '0;
      for (int kind = 0; kind < KINDS; kind++) begin
        select_d[r][kind].pattern = shift_i[bank][select_d[r][kind].slope];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      select_q <= select_d;
    end
  end

  // Form the hit wire of every layer
  always_comb begin
    logic [CELL_W-1:0] hit_wire;
    for (int r = 0; r < REGIONS; r++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        wire_d[r][kind].slope = select_q[r][kind].slope;
        for (int layer = 0; layer < LAYERS; layer++) begin
          hit_wire = select_q[r][kind].base_wire +
              CELL_W'($signed(select_q[r][kind].pattern[layer]));
          wire_d[r][kind].hit_wire[layer] = hit_wire[WIRE_W-1:0];
          wire_d[r][kind].eligible[layer] = select_q[r][kind].hits[layer] &&
              !hit_wire[CELL_W-1] && 32'(hit_wire) < WIRES;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_tag_q.valid) begin
      wire_q <= wire_d;
    end
  end

  // Find the lowest entry place naming each hit. Every set is searched and the frame's set is
  // chosen after the search, since its index reaches every entry place through a wide tree.
  always_comb begin
    time_entry_t                             entry;
    logic                                    hit;
    logic        [SETS-1:0]                  lower;
    logic        [SETS-1:0][DRIFT_BIN_W-1:0] bin;
    for (int r = 0; r < REGIONS; r++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        match_d[r][kind].slope = wire_q[r][kind].slope;
        for (int layer = 0; layer < LAYERS; layer++) begin
          for (int set = 0; set < SETS; set++) begin
            lower[set] = 1'b0;
            bin[set]   = '0;
            for (int place = 0; place < ENTRY_PLACES; place++) begin
              entry = entries_q[set][2*r+kind][place];
              hit = entry.valid && entry.layer == 3'(layer) &&
                  entry.wire_number == wire_q[r][kind].hit_wire[layer];
              if (hit && !lower[set]) begin
                bin[set] = entry.bin;
              end
              lower[set] = lower[set] || hit;
            end
          end
          match_d[r][kind].bin[layer]   = bin[frame_set_q];
          match_d[r][kind].timed[layer] = lower[frame_set_q] && wire_q[r][kind].eligible[layer];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wire_tag_q.valid) begin
      match_q <= match_d;
    end
  end

  // Pick the reference layer and look up its crossing and distance
  always_comb begin
    logic                   found;
    logic [DRIFT_BIN_W-1:0] bin;
    logic [  NOMINAL_W-1:0] nominal;
    for (int r = 0; r < REGIONS; r++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        found   = 1'b0;
        bin     = '0;
        nominal = '0;
        for (int choice = LAYERS - 1; choice >= 0; choice--) begin
          if (match_q[r][kind].timed[REFERENCE_ORDER[choice]]) begin
            found = 1'b1;
            bin = match_q[r][kind].bin[REFERENCE_ORDER[choice]];
            nominal = nominal_i[frame_q.mask_bank][match_q[r][kind].slope][REFERENCE_ORDER[choice]];
          end
        end
        reference_d[r][kind].refined = found && frame_q.cfg.refine_on;
        reference_d[r][kind].zero_nominal = nominal_i[frame_q.mask_bank][match_q[r][kind].slope][0];
        reference_d[r][kind].nominal = nominal;
        reference_d[r][kind].distance = distance_i[frame_q.mask_bank][bin];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (match_tag_q.valid) begin
      reference_q <= reference_d;
    end
  end

  // Move the signed distance from the reference crossing to the layer-0 crossing
  always_comb begin
    logic [CORR_W:0] distance;
    logic [CORR_W:0] zero_nominal;
    logic [CORR_W:0] nominal;
    for (int r = 0; r < REGIONS; r++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        distance = (CORR_W + 1)'(reference_q[r][kind].distance);
        zero_nominal = (CORR_W + 1)'($signed(reference_q[r][kind].zero_nominal));
        nominal = (CORR_W + 1)'($signed(reference_q[r][kind].nominal));
        corr_sum[r][kind] = nominal[CORR_W] ? zero_nominal - distance - nominal :
            zero_nominal + distance - nominal;
        corr_d[r][kind].refined = reference_q[r][kind].refined;
        corr_d[r][kind].value = reference_q[r][kind].refined ? corr_sum[r][kind][CORR_W-1:0] : '0;
      end
    end
  end

  // Write every index of the frame's slot, so indexes past the list read as unrefined
  always_ff @(posedge clk_i) begin
    if (reference_tag_q.valid) begin
      for (int r = 0; r < REGIONS; r++) begin
        table_q[frame_q.slot][r][reference_tag_q.index] <= corr_d[r];
      end
    end
  end

  // Read the corrections of one match
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q <= '0;
    end else if (corr_read_i) begin
      for (int r = 0; r < REGIONS; r++) begin
        corr_q[r] <= table_q[corr_slot_i][r][corr_index_i[r]];
      end
    end
  end

  // Signal the frame once its last corrections can be read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      ctl_q  <= '0;
    end else begin
      done_q <= reference_tag_q.valid && reference_tag_q.index == LAST_INDEX;
      if (reference_tag_q.valid && reference_tag_q.index == LAST_INDEX) begin
        ctl_q <= frame_q;
      end
    end
  end

  assign done_o = done_q;
  assign ctl_o  = ctl_q;
  assign corr_o = corr_q;

  // Leave the region sums and the pattern bits above the build's slopes unread
  logic unused_segment;

  always_comb begin
    unused_segment = 1'b0;
    for (int r = 0; r < REGIONS; r++) begin
      unused_segment ^= ^{segment[r].sum, segment[r].lo_axial, segment[r].lo_stereo};
    end
  end

  // Track the slot of each set and the corrections written for each slot's frame
  logic [   SETS-1:0][ SLOT_W-1:0]              set_slot_q;
  logic [  SLOTS-1:0][REGIONS-1:0][SEG_CAP-1:0] written_d;
  logic [  SLOTS-1:0][REGIONS-1:0][SEG_CAP-1:0] written_q;
  logic                                         outstanding_q;
  logic                                         pipeline_busy;
  logic [REGIONS-1:0]                           read_unwritten;
  logic [REGIONS-1:0][  KINDS-1:0]              corr_out_of_range;

  always_comb begin
    written_d = written_q;
    if (release_i) begin
      written_d[release_ctl_i.slot] = '0;
    end
    if (reference_tag_q.valid) begin
      for (int r = 0; r < REGIONS; r++) begin
        written_d[frame_q.slot][r][reference_tag_q.index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_slot_q    <= '0;
      written_q     <= '0;
      outstanding_q <= 1'b0;
    end else begin
      written_q <= written_d;
      if (list_done_i) begin
        outstanding_q <= 1'b1;
      end else if (done_q) begin
        outstanding_q <= 1'b0;
      end
      if (release_i) begin
        set_slot_q[write_set_q] <= release_ctl_i.slot;
      end
    end
  end

  assign pipeline_busy = issue_busy_q || select_tag_q.valid || wire_tag_q.valid ||
      match_tag_q.valid || reference_tag_q.valid;

  // Delay each release by the list delay that sizes the sets
  logic [LIST_DELAY-1:0] release_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pipe_q <= '0;
    end else begin
      release_pipe_q <= {release_pipe_q[LIST_DELAY-2:0], release_i};
    end
  end

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      read_unwritten[r] = !written_q[corr_slot_i][r][corr_index_i[r]];
      // Compare the range by hand, since Verilator takes a negated inside range as false
      for (int kind = 0; kind < KINDS; kind++) begin
        corr_out_of_range[r][kind] = corr_d[r][kind].refined &&
            (int'($signed(corr_sum[r][kind])) < CORR_MIN ||
             int'($signed(corr_sum[r][kind])) > CORR_MAX);
      end
    end
  end

  `FSY_ASSERT_KNOWN(ControlKnown, {release_i, list_done_i, corr_read_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(EntriesKnown, release_i ? {release_ctl_i, entries_i} : '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ListKnown, list_done_i ? {list_ctl_i, list_i} : '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ReadKnown, corr_read_i ? {corr_slot_i, corr_index_i} : '0, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(
      SetOverwritten,
      release_i && set_busy_q[write_set_q] && !(set_free && frame_set_q == write_set_q), clk_i,
      rst_ni)
  `FSY_ASSERT_NEVER(ListWithoutSet, list_done_i && !set_busy_q[read_set_q], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListOtherFrame, list_done_i && set_slot_q[read_set_q] != list_ctl_i.slot,
                    clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ListWhileBusy, list_done_i && pipeline_busy, clk_i, rst_ni)
  `FSY_ASSERT(ListOnSchedule, list_done_i == release_pipe_q[LIST_DELAY-1], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReadBeforeWrite, corr_read_i && |read_unwritten, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(CorrectionOutOfRange, reference_tag_q.valid && |corr_out_of_range, clk_i,
                    rst_ni)
  `FSY_ASSERT(DoneAfterList, list_done_i |-> ##DONE_DELAY done_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(DoneWithoutList, done_q && !outstanding_q, clk_i, rst_ni)
  `FSY_COVER(SetsOverlap, release_i && |set_busy_q, clk_i, rst_ni)
  `FSY_COVER(SegmentRefined, reference_tag_q.valid && corr_d[0][AXIAL].refined, clk_i, rst_ni)

endmodule
