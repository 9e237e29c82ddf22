// Cluster receiver buffer checks

`include "fsy_assert.svh"

module fsy_calo_rx_checks
  import fsy_pkg::*;
#(
    localparam int unsigned BUFFERS = CALO_BUFFERS,
    localparam int unsigned PAST = 2,
    localparam int unsigned AGE_W = 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     arrive_i,
    input logic          [FRAME_W-1:0]              arrive_frame_i,
    input cluster_list_t                            arrive_clusters_i,
    input logic                                     bad_i,
    input logic                                     deadline_i,
    input logic          [FRAME_W-1:0]              deadline_frame_i,
    input logic          [BUFFERS-1:0]              buffer_valid_i,
    input logic          [BUFFERS-1:0][FRAME_W-1:0] buffer_frame_i,
    input logic          [BUFFERS-1:0]              buffer_write_i,
    input logic                                     clusters_valid_i,
    input logic                                     clusters_present_i,
    input calo_cause_e                              clusters_cause_i,
    input cluster_list_t                            clusters_i,
    input logic                                     late_i,
    input logic                                     replaced_i
);

  // The checks keep their own model of the four buffers, filled and freed by the arrival rules and
  // the deadlines, and predict each copy, cause and counter event from it. Only the choice among
  // free buffers is taken from the receiver. An arrival and a deadline that the receiver sees in
  // one cycle are those of one cycle of the rules.

  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(BUFFERS - 1);

  typedef logic [BUFFERS-1:0][BUFFERS-1:0] order_t;

  // Past deadlines and bad decisions
  logic          [   PAST-1:0]              past_valid_q;
  logic          [FRAME_W-1:0]              past_frame_q    [PAST];
  logic                                     bad_since_q;

  // Buffers of the rules
  logic          [BUFFERS-1:0]              held_d;
  logic          [BUFFERS-1:0]              held_q;
  logic          [BUFFERS-1:0][FRAME_W-1:0] held_frame_q;
  logic          [BUFFERS-1:0][  AGE_W-1:0] age_d;
  logic          [BUFFERS-1:0][  AGE_W-1:0] age_q;
  cluster_list_t [BUFFERS-1:0]              held_clusters_q;
  order_t                                   earlier_d;
  order_t                                   earlier_q;

  // Arrival rules
  logic                                     late;
  logic                                     at_once;
  logic                                     store;
  logic          [BUFFERS-1:0]              same;
  logic          [BUFFERS-1:0]              used;
  logic          [BUFFERS-1:0]              earliest;
  logic                                     rule_same;
  logic                                     rule_free;
  logic                                     rule_full;
  logic          [BUFFERS-1:0]              target;
  logic          [BUFFERS-1:0]              write;
  logic                                     write_lawful;
  logic                                     replaced;

  // Expected events and copy
  logic                                     late_q;
  logic                                     replaced_q;
  logic          [        1:0]              copy_due_q;
  logic                                     present;
  calo_cause_e                              cause;
  cluster_list_t                            chosen;
  logic                                     present_q;
  calo_cause_e                              cause_q;
  cluster_list_t                            clusters_q;

  // Mark buffer i as filled before buffer j, for every i below j
  function automatic order_t first_order();
    order_t order;
    for (int i = 0; i < BUFFERS; i++) begin
      for (int j = 0; j < BUFFERS; j++) begin
        order[i][j] = i < j;
      end
    end
    return order;
  endfunction

  // Compare the arrival with the past deadlines and the held frames
  always_comb begin
    late = 1'b0;
    for (int d = 0; d < PAST; d++) begin
      late |= arrive_i && past_valid_q[d] && arrive_frame_i == past_frame_q[d];
    end
    at_once = arrive_i && !late && deadline_i && arrive_frame_i == deadline_frame_i;
    store   = arrive_i && !late && !at_once;
    for (int b = 0; b < BUFFERS; b++) begin
      same[b] = held_q[b] && held_frame_q[b] == arrive_frame_i;
      used[b] = deadline_i && held_q[b] && held_frame_q[b] == deadline_frame_i;
      earliest[b] = held_q[b];
      for (int other = 0; other < BUFFERS; other++) begin
        if (other != b) begin
          earliest[b] &= earlier_q[b][other];
        end
      end
    end
    rule_same = store && same != '0;
    rule_free = store && same == '0 && held_q != '1;
    rule_full = store && same == '0 && held_q == '1;
    replaced  = rule_same || rule_full && used == '0;
  end

  // Take the buffer of rules 3 and 5, or the free buffer that the receiver chose under rule 4
  always_comb begin
    target = '0;
    if (rule_same) begin
      target = same;
    end else if (rule_full) begin
      target = used != '0 ? used : earliest;
    end
    write = rule_free ? buffer_write_i & ~held_q : target;
    write_lawful = rule_free ? buffer_write_i != '0 && (buffer_write_i & (buffer_write_i - 1'b1)) == '0
        && (buffer_write_i & held_q) == '0 : buffer_write_i == target;
  end

  // Fill, age and free the buffers
  always_comb begin
    earlier_d = earlier_q;
    for (int b = 0; b < BUFFERS; b++) begin
      held_d[b] = held_q[b];
      age_d[b]  = age_q[b];
      if (write[b]) begin
        held_d[b] = 1'b1;
        age_d[b]  = AGE_W'(deadline_i);
        for (int other = 0; other < BUFFERS; other++) begin
          if (other != b) begin
            earlier_d[b][other] = 1'b0;
            earlier_d[other][b] = 1'b1;
          end
        end
      end else if (deadline_i && held_q[b]) begin
        held_d[b] = !used[b] && age_q[b] != AGE_LAST;
        age_d[b]  = age_q[b] + 1'b1;
      end
    end
  end

  // Predict the copy and its cause
  always_comb begin
    chosen = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      chosen |= held_clusters_q[b] & {$bits(cluster_list_t) {used[b]}};
    end
    if (at_once) begin
      chosen = arrive_clusters_i;
    end
    present = at_once || used != '0;
    if (present) begin
      cause = CALO_NONE;
    end else if (bad_since_q || bad_i) begin
      cause = CALO_BAD;
    end else begin
      cause = CALO_MISSING;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= '0;
      bad_since_q <= 1'b0;
      held_q <= '0;
      age_q <= '0;
      earlier_q <= first_order();
      late_q <= 1'b0;
      replaced_q <= 1'b0;
      copy_due_q <= '0;
      present_q <= 1'b0;
      cause_q <= CALO_NONE;
    end else begin
      held_q <= held_d;
      age_q <= age_d;
      earlier_q <= earlier_d;
      late_q <= late;
      replaced_q <= replaced;
      copy_due_q <= {copy_due_q[0], deadline_i};
      if (deadline_i) begin
        past_valid_q <= {past_valid_q[0], 1'b1};
        bad_since_q <= 1'b0;
        present_q <= present;
        cause_q <= cause;
      end else if (bad_i) begin
        bad_since_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (write[b]) begin
        held_frame_q[b] <= arrive_frame_i;
        held_clusters_q[b] <= arrive_clusters_i;
      end
    end
    if (deadline_i) begin
      past_frame_q[1] <= past_frame_q[0];
      past_frame_q[0] <= deadline_frame_i;
      clusters_q <= chosen;
    end
  end

`ifdef FSY_PROOF

  // One-expression forms for the proof
  LateExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_i == late_q);

  StoredByRule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_lawful);

  ReplacedExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replaced_i == replaced_q);

  CopyPerDeadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clusters_valid_i == copy_due_q[1]);

  // Compare two bits of the clusters, the first cluster's lowest and the last cluster's valid bit.
  // The buffers move the list as one word and treat every bit alike, so two bits stand for all of
  // them, and the simulation compares the whole list.
  CopyLatest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clusters_valid_i || clusters_present_i == present_q &&
      clusters_i[0].polar[0] == clusters_q[0].polar[0] &&
      clusters_i[CLUSTERS-1].valid == clusters_q[CLUSTERS-1].valid);

  CauseAtDeadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clusters_valid_i || clusters_cause_i == cause_q);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_proof_buffer
    FreedByRule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_valid_i[b] == held_q[b]);

    NumberKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held_q[b] || buffer_frame_i[b] == held_frame_q[b]);

    for (genvar other = b + 1; other < BUFFERS; other++) begin : g_pair
      OneBufferPerNumber :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(buffer_valid_i[b] && buffer_valid_i[other] &&
            buffer_frame_i[b] == buffer_frame_i[other]));
    end

    // Reach the fourth deadline of a stored frame and each arrival rule into every buffer
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover (deadline_i && held_q[b] && !write[b] && !used[b] && age_q[b] == AGE_LAST);
        cover (rule_same && write[b]);
        cover (rule_full && used[b]);
        cover (rule_full && used == '0 && write[b]);
      end
    end
  end

  // Reach a late arrival, an arrival used at once beside a stored frame, and both causes
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (late && deadline_i);
      cover (at_once && held_q != '0);
      cover (deadline_i && !present && bad_since_q);
      cover (deadline_i && !present && bad_i && !bad_since_q);
    end
  end

`else

  // Concurrent forms for simulation
  `FSY_ASSERT(LateExact, ##1 late_i == $past(late), clk_i, rst_ni)
  `FSY_ASSERT(StoredByRule, store |-> write_lawful, clk_i, rst_ni)
  `FSY_ASSERT(NothingStoredOtherwise, !store |-> buffer_write_i == '0, clk_i, rst_ni)
  `FSY_ASSERT(ReplacedExact, ##1 replaced_i == $past(replaced), clk_i, rst_ni)
  `FSY_ASSERT(CopyPerDeadline, deadline_i |-> ##2 clusters_valid_i, clk_i, rst_ni)
  `FSY_ASSERT(CopyOnlyAtDeadline, clusters_valid_i |-> $past(deadline_i, 2), clk_i, rst_ni)
  `FSY_ASSERT(CopyLatest, deadline_i |-> ##2 clusters_present_i == $past(present, 2)
                          && clusters_i == $past(chosen, 2), clk_i, rst_ni)
  `FSY_ASSERT(CauseAtDeadline, deadline_i |-> ##2 clusters_cause_i == $past(cause, 2), clk_i,
              rst_ni)

  for (genvar b = 0; b < BUFFERS; b++) begin : g_sim_buffer
    `FSY_ASSERT(FreedByRule, ##1 buffer_valid_i[b] == $past(held_d[b]), clk_i, rst_ni)
    `FSY_ASSERT(NumberKept, held_q[b] |-> buffer_frame_i[b] == held_frame_q[b], clk_i, rst_ni)
    for (genvar other = b + 1; other < BUFFERS; other++) begin : g_pair
      `FSY_ASSERT_NEVER(
          OneBufferPerNumber,
          buffer_valid_i[b] && buffer_valid_i[other] && buffer_frame_i[b] == buffer_frame_i[other],
          clk_i, rst_ni)
    end
    `FSY_COVER(FourthDeadlineReached,
               deadline_i && held_q[b] && !write[b] && !used[b] && age_q[b] == AGE_LAST, clk_i,
               rst_ni)
    `FSY_COVER(SameNumberReplaced, rule_same && write[b], clk_i, rst_ni)
    `FSY_COVER(UsedBufferTaken, rule_full && used[b], clk_i, rst_ni)
    `FSY_COVER(EarliestReplaced, rule_full && used == '0 && write[b], clk_i, rst_ni)
  end
  `FSY_COVER(LateBesideDeadline, late && deadline_i, clk_i, rst_ni)
  `FSY_COVER(UsedAtOnceBesideStored, at_once && held_q != '0, clk_i, rst_ni)
  `FSY_COVER(AbsentBad, deadline_i && !present && (bad_since_q || bad_i), clk_i, rst_ni)

`endif

endmodule

// Attach the checks to the cluster receiver
bind fsy_calo_rx fsy_calo_rx_checks u_checks (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .arrive_i          (arrive_q),
    .arrive_frame_i    (arrive_frame_q),
    .arrive_clusters_i (staging_q),
    .bad_i             (bad_q),
    .deadline_i        (deadline_q),
    .deadline_frame_i  (deadline_frame_q),
    .buffer_valid_i    (buffer_valid_q),
    .buffer_frame_i    (buffer_frame_q),
    .buffer_write_i    (write),
    .clusters_valid_i  (clusters_valid_o),
    .clusters_present_i(clusters_o.present),
    .clusters_cause_i  (clusters_o.cause),
    .clusters_i        (clusters_o.clusters),
    .late_i            (late_o),
    .replaced_i        (replaced_o)
);
