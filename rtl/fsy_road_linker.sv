// Road linker

`include "fsy_assert.svh"

module fsy_road_linker
  import fsy_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  frame_ctl_t                          ctl_i,
    input  rseg_list_t  [          REGIONS-1:0] list_i,
    input  logic                                refine_done_i,
    input  frame_ctl_t                          refine_ctl_i,
    input  logic                                halo_valid_i,
    input  frame_ctl_t                          halo_ctl_i,
    input  halo_pair_t                          halo_i,
    output logic                                match_valid_o,
    output match_t                              match_o,
    output logic        [$clog2(TRACK_CAP)-1:0] match_index_o,
    output logic                                done_o,
    output frame_ctl_t                          ctl_o,
    output link_flags_t                         flags_o,
    output logic        [                  3:0] repeat_count_o,
    input  cfg_req_t                            cfg_req_i,
    output cfg_rsp_t                            cfg_rsp_o,
    input  scrub_req_t                          scrub_req_i,
    output logic                                scrub_ready_o,
    output scrub_rsp_t                          scrub_rsp_o,
    output logic                                init_done_o,
    output logic        [                  3:0] sec_count_o,
    output logic        [                  3:0] ded_count_o
);

  // Every frame sends eight row tokens, one a cycle, whether or not a road row is read for it. A
  // token reaches the slot stage a fixed time later, so the frame's end is known without counting
  // reads. The tokens leave ISSUE_DELAY cycles after start_i, so that the first window test falls
  // in the cycle of the frame's halo_valid_i and the compactor's lists are still held in the last
  // select cycle. The frame's seen bits are formed in that same cycle, beside the first window test,
  // and the selects use them from the next cycle on. Matches go into one of two 16-slot buffers (by
  // frame parity), because a frame's last matches may still leave when the next frame's first rows
  // arrive. A frame's matches leave only after its refinement done, since the fitter reads the
  // frame's corrections with its first track.

  localparam int unsigned INDEX_W = $clog2(SEG_CAP);
  localparam int unsigned TRACK_W = $clog2(TRACK_CAP);
  localparam int unsigned TOTAL_W = TRACK_W + 1;
  localparam int unsigned POS_BITS = $clog2(POSITIONS);
  localparam int unsigned BIN_BITS = $clog2(SLOPE_BINS);
  localparam int unsigned ROW_W = 1 + POS_BITS + BIN_BITS;
  localparam int unsigned STORE_DELAY = 3;
  localparam int unsigned ISSUE_DELAY = HALO_DELAY - STORE_DELAY - 1;
  localparam int unsigned DELAY_W = $clog2(ISSUE_DELAY);
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned RANK_W = $clog2(ROAD_ENTRIES) + 1;
  localparam int unsigned LEN_W = 3;
  localparam int unsigned INNER = 0;
  localparam int unsigned MIDDLE = 1;
  localparam int unsigned OUTER = 2;
  localparam int unsigned EXT_WIRE_W = EXT_POS_W + 1;

  // Candidates of a window: lower halo band, kept list, upper halo band, in rising position
  localparam int unsigned CANDIDATES = BAND + SEG_CAP + BAND;
  localparam int unsigned KEPT_FIRST = BAND;
  localparam int unsigned UPPER_FIRST = BAND + SEG_CAP;
  localparam int unsigned NUMBER_W = $clog2(CANDIDATES);
  localparam int unsigned REPEAT_W = $clog2(ROAD_ENTRIES) + 1;

  typedef logic signed [EXT_POS_W-1:0] ext_pos_t;
  typedef logic signed [EXT_WIRE_W-1:0] ext_wire_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic read;
    logic relative;
    logic [ROW_W-1:0] row;
    logic [INDEX_W-1:0] index;
    logic [WIRE_W-1:0] axial_wire;
    logic [PHI_W-1:0] phi;
    logic [POS_W-1:0] pos;
    logic [BIN_W-1:0] bin;
  } token_t;

  // Offsets and class that differ by entry
  typedef struct packed {
    logic [OFFSET_W-1:0] middle_wire;
    logic [OFFSET_W-1:0] middle_phi;
    logic [OFFSET_W-1:0] outer_wire;
    logic [OFFSET_W-1:0] outer_phi;
    logic                middle_halo;
    logic                outer_halo;
    logic [INDEX_W-1:0]  middle_index;
    logic [INDEX_W-1:0]  outer_index;
    logic [NUMBER_W-1:0] middle_number;
    logic [NUMBER_W-1:0] outer_number;
    logic [CLASS_W-1:0]  class_id;
  } entry_fit_t;

  // Window mode of each road bank
  logic [        1:0] window_mode;

  // Wait for the frame's halo
  logic               wait_active_q;
  logic [DELAY_W-1:0] wait_count_q;
  logic               issue_go;

  assign issue_go = wait_active_q && wait_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_active_q <= 1'b0;
      wait_count_q  <= '0;
    end else if (start_i) begin
      wait_active_q <= 1'b1;
      wait_count_q  <= DELAY_W'(ISSUE_DELAY - 1);
    end else if (issue_go) begin
      wait_active_q <= 1'b0;
    end else if (wait_active_q) begin
      wait_count_q <= wait_count_q - 1'b1;
    end
  end

  // Issue the row tokens
  logic                     issue_active_q;
  logic       [INDEX_W-1:0] issue_index_q;
  frame_ctl_t               issue_ctl_q;
  logic                     issuing;
  logic       [INDEX_W-1:0] issue_index;
  rseg_t                    issue_segment;
  token_t                   issue_token;

  assign issuing = issue_go || issue_active_q;
  assign issue_index = issue_go ? '0 : issue_index_q;
  assign issue_segment = list_i[INNER][issue_index];

  always_comb begin
    issue_token = '0;
    issue_token.valid = issuing;
    issue_token.first = issue_go;
    issue_token.last = issue_index == INDEX_W'(SEG_CAP - 1);
    issue_token.read = issuing && issue_ctl_q.cfg.track_on && issue_segment.valid;
    issue_token.relative = window_mode[issue_ctl_q.table_bank];
    issue_token.index = issue_index;
    issue_token.axial_wire = issue_segment.axial_wire;
    issue_token.phi = issue_segment.phi;
    issue_token.pos = issue_segment.axial_wire[WIRE_W-1:1];
    issue_token.bin = issue_segment.lo_axial[SLOPE_W-1:1];
    issue_token.row = {
      issue_ctl_q.table_bank, issue_token.pos[POS_BITS-1:0], issue_token.bin[BIN_BITS-1:0]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_index_q  <= '0;
      issue_ctl_q    <= '0;
    end else begin
      if (start_i) begin
        issue_ctl_q <= ctl_i;
      end
      if (issuing) begin
        issue_index_q  <= issue_index + 1'b1;
        issue_active_q <= issue_index != INDEX_W'(SEG_CAP - 1);
      end
    end
  end

  // Delay the tokens over the store read
  token_t [STORE_DELAY:0] token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[STORE_DELAY-1:0], issue_token};
    end
  end

  // Road store
  road_t [ROAD_ENTRIES-1:0] road;
  logic                     road_valid;
  logic  [ROAD_ENTRIES-1:0] road_single;
  logic  [ROAD_ENTRIES-1:0] road_double;

  fsy_road_store u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (token_q[0].read),
      .read_row_i   (token_q[0].row),
      .read_valid_o (road_valid),
      .read_road_o  (road),
      .read_single_o(road_single),
      .read_double_o(road_double),
      .window_mode_o(window_mode),
      .sec_count_o  (sec_count_o),
      .ded_count_o  (ded_count_o),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .scrub_req_i  (scrub_req_i),
      .scrub_ready_o(scrub_ready_o),
      .scrub_rsp_o  (scrub_rsp_o),
      .init_done_o  (init_done_o)
  );

  // Window test stage
  token_t token_window;

  assign token_window = token_q[STORE_DELAY];

  // Start a window at L, or near the inner position in relative mode
  function automatic ext_pos_t window_start(input logic relative, input logic [POS_W-1:0] inner,
                                            input logic [POS_W-1:0] low);
    logic [POS_W-1:0] step;
    step = low - inner;
    if (relative) begin
      return ext_pos_t'({1'b0, inner}) + ext_pos_t'($signed(step));
    end
    return ext_pos_t'({1'b0, low});
  endfunction

  function automatic logic in_window(input ext_pos_t position, input ext_pos_t start,
                                     input logic [LEN_W-1:0] length);
    ext_wire_t distance;
    distance = ext_wire_t'(position) - ext_wire_t'(start);
    return !distance[EXT_WIRE_W-1] && distance[EXT_WIRE_W-2:0] <= (EXT_WIRE_W - 1)'(length);
  endfunction

  // Place every candidate in the extended positions
  ext_pos_t  [REGIONS-1:1][CANDIDATES-1:0]            candidate_pos;
  logic      [REGIONS-1:1][CANDIDATES-1:0]            candidate_valid;
  ext_wire_t [REGIONS-1:1][CANDIDATES-1:0]            candidate_wire;
  logic      [REGIONS-1:1][CANDIDATES-1:0][PHI_W-1:0] candidate_phi;

  always_comb begin
    for (int unsigned r = MIDDLE; r <= OUTER; r++) begin
      for (int unsigned j = 0; j < BAND; j++) begin
        band_field_t lower;
        band_field_t upper;
        lower = halo_i[EDGE_LOWER].band[r-1][j];
        upper = halo_i[EDGE_UPPER].band[r-1][j];
        candidate_pos[r][j] = ext_pos_t'(int'(j) - int'(BAND));
        candidate_valid[r][j] = halo_i[EDGE_LOWER].present && lower.valid;
        candidate_wire[r][j] = ext_wire_t'(2 * (int'(j) - int'(BAND))) | ext_wire_t'(lower.wire_bit);
        candidate_phi[r][j] = lower.phi;
        candidate_pos[r][UPPER_FIRST+j] = ext_pos_t'(POSITIONS + j);
        candidate_valid[r][UPPER_FIRST+j] = halo_i[EDGE_UPPER].present && upper.valid;
        candidate_wire[r][UPPER_FIRST+j] = ext_wire_t'(2 * (POSITIONS + j)) |
            ext_wire_t'(upper.wire_bit);
        candidate_phi[r][UPPER_FIRST+j] = upper.phi;
      end
      for (int unsigned j = 0; j < SEG_CAP; j++) begin
        candidate_pos[r][KEPT_FIRST+j]   = ext_pos_t'({1'b0, list_i[r][j].axial_wire[WIRE_W-1:1]});
        candidate_valid[r][KEPT_FIRST+j] = list_i[r][j].valid;
        candidate_wire[r][KEPT_FIRST+j]  = ext_wire_t'({1'b0, list_i[r][j].axial_wire});
        candidate_phi[r][KEPT_FIRST+j]   = list_i[r][j].phi;
      end
    end
  end

  logic [ROAD_ENTRIES-1:0]                 usable;
  logic [ROAD_ENTRIES-1:0][CANDIDATES-1:0] middle_hit;
  logic [ROAD_ENTRIES-1:0][CANDIDATES-1:0] outer_hit;

  always_comb begin
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      ext_pos_t middle_start;
      ext_pos_t outer_start;
      usable[e] = token_window.read && road[e].valid && !road_double[e];
      middle_start = window_start(token_window.relative, token_window.pos, road[e].middle_low);
      outer_start = window_start(token_window.relative, token_window.pos, road[e].outer_low);
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        middle_hit[e][c] = candidate_valid[MIDDLE][c] &&
            in_window(candidate_pos[MIDDLE][c], middle_start, road[e].middle_len);
        outer_hit[e][c] = candidate_valid[OUTER][c] &&
            in_window(candidate_pos[OUTER][c], outer_start, road[e].outer_len);
      end
    end
  end

  token_t                                    select_token_q;
  logic   [ROAD_ENTRIES-1:0]                 usable_q;
  logic   [ROAD_ENTRIES-1:0][CANDIDATES-1:0] middle_hit_q;
  logic   [ROAD_ENTRIES-1:0][CANDIDATES-1:0] outer_hit_q;
  logic   [ROAD_ENTRIES-1:0][   CLASS_W-1:0] class_q;
  logic                                      select_sec_q;
  logic                                      select_ded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_token_q <= '0;
      usable_q       <= '0;
      select_sec_q   <= 1'b0;
      select_ded_q   <= 1'b0;
    end else begin
      select_token_q <= token_window;
      usable_q       <= usable;
      select_sec_q   <= token_window.read && |road_single;
      select_ded_q   <= token_window.read && |road_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_window.read) begin
      middle_hit_q <= middle_hit;
      outer_hit_q  <= outer_hit;
      for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
        class_q[e] <= road[e].class_id;
      end
    end
  end

  // Candidates for the seen stage
  logic [     SEG_CAP-1:0][       POS_W-1:0]               inner_pos;
  logic [     SEG_CAP-1:0][       PHI_W-1:0]               inner_phi;
  logic [BAND_REGIONS-1:0][     SEG_CAP-1:0][   POS_W-1:0] kept_pos;
  logic [BAND_REGIONS-1:0][  CANDIDATES-1:0][   PHI_W-1:0] marks_phi;
  logic [ROAD_ENTRIES-1:0]                                 entry_marks;
  logic [ROAD_ENTRIES-1:0][BAND_REGIONS-1:0][NUMBER_W-1:0] entry_numbers;
  logic [     SEG_CAP-1:0]                                 inner_seen_q;
  logic [BAND_REGIONS-1:0][  CANDIDATES-1:0]               seen_q;

  always_comb begin
    for (int unsigned i = 0; i < SEG_CAP; i++) begin
      inner_pos[i] = list_i[INNER][i].axial_wire[WIRE_W-1:1];
      inner_phi[i] = list_i[INNER][i].phi;
    end
    for (int unsigned r = MIDDLE; r <= OUTER; r++) begin
      for (int unsigned j = 0; j < SEG_CAP; j++) begin
        kept_pos[r-1][j] = list_i[r][j].axial_wire[WIRE_W-1:1];
      end
      marks_phi[r-1] = candidate_phi[r];
    end
  end

  // Select stage: pick of each window, offsets, repeats and rank
  function automatic logic [CANDIDATES-1:0] lowest_one(input logic [CANDIDATES-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [OFFSET_W-1:0] phi_offset(input logic [PHI_W-1:0] phi);
    return OFFSET_W'(phi) - OFFSET_W'(PHI_CENTER);
  endfunction

  logic       [ROAD_ENTRIES-1:0]                 entry_match;
  logic       [ROAD_ENTRIES-1:0]                 entry_repeat;
  logic       [ROAD_ENTRIES-1:0]                 entry_report;
  entry_fit_t [ROAD_ENTRIES-1:0]                 entry_fit;
  logic       [ROAD_ENTRIES-1:0][    RANK_W-1:0] entry_rank;
  logic       [    REPEAT_W-1:0]                 row_repeats;
  logic       [ROAD_ENTRIES-1:0][CANDIDATES-1:0] middle_pick;
  logic       [ROAD_ENTRIES-1:0][CANDIDATES-1:0] outer_pick;
  logic                                          row_seen;
  logic       [  CANDIDATES-1:0]                 middle_side;
  logic       [  CANDIDATES-1:0]                 outer_side;

  // Prefer the candidates on the inner segment's side, seen or not
  assign row_seen = inner_seen_q[select_token_q.index];
  assign middle_side = row_seen ? seen_q[MIDDLE-1] : ~seen_q[MIDDLE-1];
  assign outer_side = row_seen ? seen_q[OUTER-1] : ~seen_q[OUTER-1];

  // Form every candidate's offsets beside the picks, which come late
  logic [REGIONS-1:1][CANDIDATES-1:0][OFFSET_W-1:0] candidate_wire_offset;
  logic [REGIONS-1:1][CANDIDATES-1:0][OFFSET_W-1:0] candidate_phi_offset;

  always_comb begin
    ext_wire_t inner_wire;
    inner_wire = ext_wire_t'({1'b0, select_token_q.axial_wire});
    for (int unsigned r = MIDDLE; r <= OUTER; r++) begin
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        candidate_wire_offset[r][c] = OFFSET_W'(candidate_wire[r][c] - inner_wire);
        candidate_phi_offset[r][c]  = phi_offset(candidate_phi[r][c]);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      logic [CANDIDATES-1:0] middle_prefer;
      logic [CANDIDATES-1:0] outer_prefer;
      logic [  NUMBER_W-1:0] middle_number;
      logic [  NUMBER_W-1:0] outer_number;
      logic [  OFFSET_W-1:0] middle_wire;
      logic [  OFFSET_W-1:0] middle_phi;
      logic [  OFFSET_W-1:0] outer_wire;
      logic [  OFFSET_W-1:0] outer_phi;
      logic [   INDEX_W-1:0] middle_index;
      logic [   INDEX_W-1:0] outer_index;

      entry_match[e] = usable_q[e] && |middle_hit_q[e] && |outer_hit_q[e];

      // Pick the matched segments
      middle_prefer = middle_hit_q[e] & middle_side;
      outer_prefer = outer_hit_q[e] & outer_side;
      middle_pick[e] = |middle_prefer ? lowest_one(middle_prefer) : lowest_one(middle_hit_q[e]);
      outer_pick[e] = |outer_prefer ? lowest_one(outer_prefer) : lowest_one(outer_hit_q[e]);

      // Find the repeats, whose picks are all seen
      entry_repeat[e] = entry_match[e] && row_seen && |(middle_hit_q[e] & seen_q[MIDDLE-1]) &&
          |(outer_hit_q[e] & seen_q[OUTER-1]);
      entry_report[e] = entry_match[e] && !entry_repeat[e];

      middle_wire = '0;
      middle_phi = '0;
      outer_wire = '0;
      outer_phi = '0;
      middle_index = '0;
      outer_index = '0;
      middle_number = '0;
      outer_number = '0;
      for (int unsigned c = 0; c < CANDIDATES; c++) begin
        middle_wire |= candidate_wire_offset[MIDDLE][c] & {OFFSET_W{middle_pick[e][c]}};
        middle_phi |= candidate_phi_offset[MIDDLE][c] & {OFFSET_W{middle_pick[e][c]}};
        outer_wire |= candidate_wire_offset[OUTER][c] & {OFFSET_W{outer_pick[e][c]}};
        outer_phi |= candidate_phi_offset[OUTER][c] & {OFFSET_W{outer_pick[e][c]}};
        middle_number |= NUMBER_W'(c) & {NUMBER_W{middle_pick[e][c]}};
        outer_number |= NUMBER_W'(c) & {NUMBER_W{outer_pick[e][c]}};
      end
      for (int unsigned j = 0; j < SEG_CAP; j++) begin
        middle_index |= INDEX_W'(j) & {INDEX_W{middle_pick[e][KEPT_FIRST+j]}};
        outer_index |= INDEX_W'(j) & {INDEX_W{outer_pick[e][KEPT_FIRST+j]}};
      end

      entry_fit[e].middle_wire = middle_wire;
      entry_fit[e].middle_phi = middle_phi;
      entry_fit[e].outer_wire = outer_wire;
      entry_fit[e].outer_phi = outer_phi;
      entry_fit[e].middle_halo = |middle_pick[e][KEPT_FIRST-1:0] ||
          |middle_pick[e][CANDIDATES-1:UPPER_FIRST];
      entry_fit[e].outer_halo = |outer_pick[e][KEPT_FIRST-1:0] ||
          |outer_pick[e][CANDIDATES-1:UPPER_FIRST];
      entry_fit[e].middle_index = middle_index;
      entry_fit[e].outer_index = outer_index;
      entry_fit[e].middle_number = middle_number;
      entry_fit[e].outer_number = outer_number;
      entry_fit[e].class_id = class_q[e];
    end
  end

  // Rank each entry among the row's reported matches, and count the repeats
  always_comb begin
    logic [RANK_W-1:0] rank;
    rank = '0;
    row_repeats = '0;
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      entry_rank[e] = rank;
      rank += RANK_W'(entry_report[e]);
      row_repeats += REPEAT_W'(entry_repeat[e]);
    end
  end

  token_t                                    slot_token_q;
  logic       [ROAD_ENTRIES-1:0]             slot_match_q;
  logic       [ROAD_ENTRIES-1:0]             slot_repeat_q;
  logic       [    REPEAT_W-1:0]             slot_repeats_q;
  entry_fit_t [ROAD_ENTRIES-1:0]             slot_fit_q;
  logic       [ROAD_ENTRIES-1:0][RANK_W-1:0] slot_rank_q;
  logic                                      slot_sec_q;
  logic                                      slot_ded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_token_q <= '0;
      slot_match_q <= '0;
      slot_repeat_q <= '0;
      slot_repeats_q <= '0;
      slot_rank_q <= '0;
      slot_sec_q <= 1'b0;
      slot_ded_q <= 1'b0;
    end else begin
      slot_token_q <= select_token_q;
      slot_match_q <= entry_report;
      slot_repeat_q <= entry_repeat;
      slot_repeats_q <= row_repeats;
      slot_rank_q <= entry_rank;
      slot_sec_q <= select_sec_q;
      slot_ded_q <= select_ded_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_token_q.read) begin
      slot_fit_q <= entry_fit;
    end
  end

  // Slot stage: place the row's matches after the frame's earlier ones
  logic                                   fill_buffer_q;
  logic   [     TOTAL_W-1:0]              total_q;
  logic   [ROAD_ENTRIES-1:0][TOTAL_W-1:0] target;
  logic   [ROAD_ENTRIES-1:0]              keep;
  logic   [     TOTAL_W-1:0]              row_total;
  logic                                   row_overflow;
  logic   [     TOTAL_W-1:0]              new_total;
  match_t [ROAD_ENTRIES-1:0]              entry_out;

  always_comb begin
    row_overflow = 1'b0;
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      target[e] = total_q + TOTAL_W'(slot_rank_q[e]);
      keep[e]   = slot_match_q[e] && target[e] < TOTAL_W'(TRACK_CAP);
      row_overflow |= slot_match_q[e] && !keep[e];
    end
    row_total = TOTAL_W'(slot_rank_q[ROAD_ENTRIES-1]) + TOTAL_W'(slot_match_q[ROAD_ENTRIES-1]);
    new_total = row_overflow ? TOTAL_W'(TRACK_CAP) : total_q + row_total;
  end

  // Mark the segments of the row's tracks and repeats
  always_comb begin
    entry_marks = keep | slot_repeat_q;
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      entry_numbers[e] = {slot_fit_q[e].outer_number, slot_fit_q[e].middle_number};
    end
  end

  assign repeat_count_o = slot_repeats_q;

  // Seen stage in the cycle of the halo, marks from the slot stage
  fsy_link_marks u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seen_i      (halo_valid_i),
      .union_i     (issue_ctl_q.union_formed),
      .pos_tol_i   (issue_ctl_q.cfg.window.pos_tol),
      .phi_tol_i   (issue_ctl_q.cfg.window.phi_tol),
      .inner_pos_i (inner_pos),
      .inner_phi_i (inner_phi),
      .kept_pos_i  (kept_pos),
      .phi_i       (marks_phi),
      .mark_i      (slot_token_q.valid),
      .mark_index_i(slot_token_q.index),
      .entries_i   (entry_marks),
      .numbers_i   (entry_numbers),
      .inner_seen_o(inner_seen_q),
      .seen_o      (seen_q)
  );

  // Assemble the match of each entry
  always_comb begin
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      entry_out[e].offset[0] = OFFSET_W'(slot_token_q.axial_wire) - OFFSET_W'(WIRES / 2);
      entry_out[e].offset[1] = phi_offset(slot_token_q.phi);
      entry_out[e].offset[2] = slot_fit_q[e].middle_wire;
      entry_out[e].offset[3] = slot_fit_q[e].middle_phi;
      entry_out[e].offset[4] = slot_fit_q[e].outer_wire;
      entry_out[e].offset[5] = slot_fit_q[e].outer_phi;
      entry_out[e].halo = {slot_fit_q[e].outer_halo, slot_fit_q[e].middle_halo, 1'b0};
      entry_out[e].rseg_index[INNER] = slot_token_q.index;
      entry_out[e].rseg_index[MIDDLE] = slot_fit_q[e].middle_index;
      entry_out[e].rseg_index[OUTER] = slot_fit_q[e].outer_index;
      entry_out[e].class_id = slot_fit_q[e].class_id;
      entry_out[e].road = '{pos: slot_token_q.pos, bin: slot_token_q.bin, entry: ENTRY_W'(e)};
    end
  end

  // Buffers and their frame state
  match_t      [BUFFERS-1:0][TRACK_CAP-1:0] slot_q;
  logic        [BUFFERS-1:0][  TOTAL_W-1:0] filled_q;
  logic        [BUFFERS-1:0]                closed_q;
  frame_ctl_t  [BUFFERS-1:0]                buffer_ctl_q;
  link_flags_t [BUFFERS-1:0]                buffer_flags_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < TRACK_CAP; s++) begin
      for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
        if (keep[e] && target[e] == TOTAL_W'(s)) begin
          slot_q[fill_buffer_q][s] <= entry_out[e];
        end
      end
    end
  end

  // Track the frames whose refinement is still running, by slot
  logic [SLOTS-1:0] pending_q;
  logic [SLOTS-1:0] pending_d;

  always_comb begin
    pending_d = pending_q;
    if (start_i) begin
      pending_d[ctl_i.slot] = 1'b1;
    end
    if (refine_done_i) begin
      pending_d[refine_ctl_i.slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // Emission state
  logic               emit_buffer_q;
  logic [TOTAL_W-1:0] emit_pointer_q;
  logic [ SLOT_W-1:0] emit_slot;
  logic               emit_refined;
  logic               emit_match;
  logic               emit_done;

  // Let a held frame go in the cycle of its refinement done, which saves a cycle on a full frame
  assign emit_slot = buffer_ctl_q[emit_buffer_q].slot;
  assign emit_refined = !pending_q[emit_slot] || refine_done_i && refine_ctl_i.slot == emit_slot;
  assign emit_match = emit_pointer_q < filled_q[emit_buffer_q] && emit_refined;

  // End the frame with its last match, which saves the fitter a cycle on a full frame
  assign emit_done = closed_q[emit_buffer_q] && (emit_pointer_q == filled_q[emit_buffer_q] ||
      emit_match && emit_pointer_q + 1'b1 == filled_q[emit_buffer_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_buffer_q  <= 1'b0;
      total_q        <= '0;
      filled_q       <= '0;
      closed_q       <= '0;
      buffer_ctl_q   <= '0;
      buffer_flags_q <= '0;
    end else begin
      // Fill side
      if (slot_token_q.valid) begin
        filled_q[fill_buffer_q] <= new_total;
        buffer_flags_q[fill_buffer_q].count <= new_total;
        if (slot_token_q.first) begin
          buffer_ctl_q[fill_buffer_q] <= issue_ctl_q;
          buffer_flags_q[fill_buffer_q].overflow <= row_overflow;
          buffer_flags_q[fill_buffer_q].road_sec <= slot_sec_q;
          buffer_flags_q[fill_buffer_q].road_ded <= slot_ded_q;
        end else begin
          buffer_flags_q[fill_buffer_q].overflow <=
              buffer_flags_q[fill_buffer_q].overflow || row_overflow;
          buffer_flags_q[fill_buffer_q].road_sec <=
              buffer_flags_q[fill_buffer_q].road_sec || slot_sec_q;
          buffer_flags_q[fill_buffer_q].road_ded <=
              buffer_flags_q[fill_buffer_q].road_ded || slot_ded_q;
        end
        if (slot_token_q.last) begin
          closed_q[fill_buffer_q] <= 1'b1;
          fill_buffer_q <= !fill_buffer_q;
          total_q <= '0;
        end else begin
          total_q <= new_total;
        end
      end

      // Emission side frees its buffer at the frame's end
      if (emit_done) begin
        closed_q[emit_buffer_q] <= 1'b0;
        filled_q[emit_buffer_q] <= '0;
      end
    end
  end

  // Emit one match a cycle
  match_t                    match_q;
  logic                      match_valid_q;
  logic        [TRACK_W-1:0] match_index_q;
  logic                      done_q;
  frame_ctl_t                ctl_q;
  link_flags_t               flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_buffer_q  <= 1'b0;
      emit_pointer_q <= '0;
      match_valid_q  <= 1'b0;
      match_index_q  <= '0;
      done_q         <= 1'b0;
      ctl_q          <= '0;
      flags_q        <= '0;
    end else begin
      match_valid_q <= emit_match;
      done_q <= emit_done;
      if (emit_match) begin
        match_index_q  <= emit_pointer_q[TRACK_W-1:0];
        emit_pointer_q <= emit_pointer_q + 1'b1;
        ctl_q          <= buffer_ctl_q[emit_buffer_q];
      end
      if (emit_done) begin
        emit_buffer_q  <= !emit_buffer_q;
        emit_pointer_q <= '0;
        ctl_q          <= buffer_ctl_q[emit_buffer_q];
        flags_q        <= buffer_flags_q[emit_buffer_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_match) begin
      match_q <= slot_q[emit_buffer_q][emit_pointer_q[TRACK_W-1:0]];
    end
  end

  assign match_valid_o = match_valid_q;
  assign match_o = match_q;

  assign match_index_o = match_index_q;
  assign done_o = done_q;
  assign ctl_o = ctl_q;
  assign flags_o = flags_q;

  // Unused fields
  logic unused_fields;

  always_comb begin
    unused_fields = ^{issue_segment, slot_token_q.read, slot_token_q.relative, slot_token_q.row,
                     refine_ctl_i.union_formed, refine_ctl_i.mask_bank, refine_ctl_i.table_bank,
                     refine_ctl_i.cfg, halo_ctl_i.union_formed, halo_ctl_i.mask_bank,
                     halo_ctl_i.table_bank, halo_ctl_i.cfg};
    for (int unsigned e = 0; e < EDGES; e++) begin
      unused_fields ^= ^{halo_i[e].complete, halo_i[e].cause};
    end
    for (int unsigned r = 0; r < REGIONS; r++) begin
      for (int unsigned j = 0; j < SEG_CAP; j++) begin
        unused_fields ^= ^{list_i[r][j].sum, list_i[r][j].lo_stereo, list_i[r][j].hits_axial,
                         list_i[r][j].hits_stereo};
        if (r != INNER) begin
          unused_fields ^= ^list_i[r][j].lo_axial;
        end
      end
    end
  end

  // Track the frame's halo from its halo_valid_i to its last select cycle
  logic halo_due_q;
  logic halo_held_q;
  logic halo_ready;
  logic lists_in_use;

  assign halo_ready = halo_valid_i || halo_held_q;

  always_comb begin
    lists_in_use = wait_active_q || issue_active_q || select_token_q.valid;
    for (int unsigned d = 0; d <= STORE_DELAY; d++) begin
      lists_in_use |= token_q[d].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halo_due_q  <= 1'b0;
      halo_held_q <= 1'b0;
    end else begin
      if (start_i) begin
        halo_due_q <= 1'b1;
      end else if (halo_valid_i) begin
        halo_due_q <= 1'b0;
      end
      if (halo_valid_i) begin
        halo_held_q <= 1'b1;
      end else if (select_token_q.valid && select_token_q.last) begin
        halo_held_q <= 1'b0;
      end
    end
  end

  // Matched halo segments come from a present edge
  logic [ROAD_ENTRIES-1:0] halo_pick_absent;

  always_comb begin
    for (int unsigned e = 0; e < ROAD_ENTRIES; e++) begin
      halo_pick_absent[e] = entry_match[e] &&
          ((|middle_pick[e][KEPT_FIRST-1:0] || |outer_pick[e][KEPT_FIRST-1:0]) &&
           !halo_i[EDGE_LOWER].present ||
           (|middle_pick[e][CANDIDATES-1:UPPER_FIRST] || |outer_pick[e][CANDIDATES-1:UPPER_FIRST]) &&
           !halo_i[EDGE_UPPER].present);
    end
  end

  // The previous frame's last mark write comes before this frame's seen stage
  `FSY_ASSERT_NEVER(MarksBeforeSeen, halo_valid_i && (select_token_q.valid || slot_token_q.valid),
                    clk_i, rst_ni)
  `FSY_ASSERT_NEVER(RepeatReported, |(slot_repeat_q & slot_match_q), clk_i, rst_ni)
  `FSY_ASSERT(NoRepeatWithoutUnion, !issue_ctl_q.union_formed |-> entry_repeat == '0, clk_i, rst_ni)

  // Frame and order checks
  `FSY_ASSERT_NEVER(StartWhileListsRead, start_i && lists_in_use, clk_i, rst_ni)
  `FSY_ASSERT(ReadAligned, token_window.read == road_valid, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FillIntoBusyBuffer,
                    slot_token_q.valid && slot_token_q.first && closed_q[fill_buffer_q], clk_i,
                    rst_ni)
  `FSY_ASSERT_NEVER(
      FillOverEmission,
      slot_token_q.valid && slot_token_q.first && fill_buffer_q == emit_buffer_q && emit_pointer_q != '0,
      clk_i, rst_ni)
  `FSY_ASSERT(MatchesInOrder, match_valid_q && $past(match_valid_q) |-> match_index_q == $past
                              (match_index_q) + 1'b1, clk_i, rst_ni)
  `FSY_ASSERT(MatchesAtMostCap, emit_match |-> emit_pointer_q < TOTAL_W'(TRACK_CAP), clk_i, rst_ni)
  `FSY_ASSERT(DoneWithLastMatch,
              match_valid_q && done_q |-> match_index_q == TRACK_W'(flags_q.count - 1'b1), clk_i,
              rst_ni)
  `FSY_ASSERT(FilledAtMostCap,
              filled_q[0] <= TOTAL_W'(TRACK_CAP) && filled_q[1] <= TOTAL_W'(TRACK_CAP), clk_i,
              rst_ni)
  `FSY_ASSERT(CountMatchesFlags, done_q |-> flags_q.count <= 5'(TRACK_CAP), clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {match_valid_o, done_o}, clk_i, rst_ni)

  // Refinement checks
  `FSY_ASSERT(MatchAfterRefine, match_valid_q |-> !pending_q[ctl_q.slot], clk_i, rst_ni)
  `FSY_ASSERT(
      RefineOfLinkedFrame,
      refine_done_i |-> pending_q[refine_ctl_i.slot] || start_i && ctl_i.slot == refine_ctl_i.slot,
      clk_i, rst_ni)
  `FSY_ASSERT(RefineBeforeNextFrame, start_i |-> pending_q == '0, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(RefineKnown, refine_done_i, clk_i, rst_ni)

  // Halo checks
  `FSY_ASSERT(WindowAfterHalo, token_window.valid |-> halo_ready, clk_i, rst_ni)
  `FSY_ASSERT(HaloOfWaitingFrame,
              halo_valid_i |-> halo_due_q && halo_ctl_i.slot == issue_ctl_q.slot, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(HaloOverwrittenInUse, halo_valid_i && halo_held_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(StartBeforeHalo, start_i && halo_due_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(HaloPickAbsent, |halo_pick_absent, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(HaloKnown, halo_valid_i, clk_i, rst_ni)

endmodule
