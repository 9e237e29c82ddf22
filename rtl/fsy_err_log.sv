// Error log

`include "fsy_assert.svh"

module fsy_err_log
  import fsy_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // New entries, lowest source first
    input logic       [SOURCES-1:0] entry_valid_i,
    input log_entry_t [SOURCES-1:0] entry_i,

    // Software side
    input  logic              pop_i,
    output logic              head_valid_o,
    output log_entry_t        head_o,
    output logic       [ 5:0] count_o,
    output logic       [15:0] lost_o,
    output logic              lost_event_o
);

  localparam int unsigned ENTRIES = 32;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam int unsigned LOST_W = 16;
  localparam int unsigned OFFERS_W = $clog2(SOURCES + 1);

  log_entry_t [ SOURCES-1:0]               stage_q;
  logic       [ SOURCES-1:0]               stage_valid_q;
  log_entry_t [ ENTRIES-1:0]               entries_q;
  logic       [   PTR_W-1:0]               read_ptr_q;
  logic       [   PTR_W-1:0]               write_ptr_q;
  logic       [ LEVEL_W-1:0]               count_q;
  logic       [  LOST_W-1:0]               lost_q;
  logic                                    lost_event_q;

  logic       [ SOURCES-1:0][OFFERS_W-1:0] rank;
  logic       [ SOURCES-1:0][   PTR_W-1:0] slot;
  logic       [ SOURCES-1:0]               accept;
  logic       [OFFERS_W-1:0]               offers;
  logic       [OFFERS_W-1:0]               pushes;
  logic       [OFFERS_W-1:0]               losses;
  logic       [ LEVEL_W-1:0]               space;
  logic                                    pop;
  logic       [    LOST_W:0]               lost_sum;
  logic       [ SOURCES-1:0]               refused;
  logic       [ SOURCES-1:0]               refused_lowest;

  // Stage every new entry for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= entry_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q <= entry_i;
  end

  // Rank the staged entries in source order and find their slots
  always_comb begin
    offers = '0;
    for (int source = 0; source < SOURCES; source++) begin
      rank[source] = offers;
      slot[source] = write_ptr_q + PTR_W'(offers);
      offers += OFFERS_W'(stage_valid_q[source]);
    end
  end

  // Accept as many as the ring has room for, the earliest first
  assign pop   = pop_i && count_q != '0;
  assign space = LEVEL_W'(ENTRIES) - count_q + LEVEL_W'(pop);

  always_comb begin
    pushes = '0;
    for (int source = 0; source < SOURCES; source++) begin
      accept[source] = stage_valid_q[source] && LEVEL_W'(rank[source]) < space;
      pushes += OFFERS_W'(accept[source]);
    end
  end

  assign losses = offers - pushes;
  assign refused = stage_valid_q & ~accept;
  assign refused_lowest = refused & (~refused + 1'b1);
  assign lost_sum = {1'b0, lost_q} + (LOST_W + 1)'(losses);

  // Entry ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(pushes);
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + LEVEL_W'(pushes) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (accept[source]) begin
          entries_q[slot[source]] <= stage_q[source];
        end
      end
    end
  end

  // Lost entries, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
      lost_event_q <= 1'b0;
    end else begin
      lost_q <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
      lost_event_q <= losses != '0;
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_o = count_q != '0 ? entries_q[read_ptr_q] : '0;
  assign count_o = count_q;
  assign lost_o = lost_q;
  assign lost_event_o = lost_event_q;

  `FSY_ASSERT(CountInRange, count_q <= LEVEL_W'(ENTRIES), clk_i, rst_ni)
  `FSY_ASSERT(PointersAgree, write_ptr_q - read_ptr_q == count_q[PTR_W-1:0], clk_i, rst_ni)
  `FSY_ASSERT(CountFollows, 1'b1 |=> count_q == $past(count_q + LEVEL_W'(pushes) - LEVEL_W'(pop)),
              clk_i, rst_ni)
  `FSY_ASSERT(LostNeverWraps, lost_q == '1 |=> lost_q == '1, clk_i, rst_ni)
  `FSY_ASSERT(LossOnlyWhenFull, losses != '0 |-> LEVEL_W'(pushes) == space, clk_i, rst_ni)
  `FSY_ASSERT(AcceptStaged, (accept & ~stage_valid_q) == '0, clk_i, rst_ni)
  `FSY_ASSERT(EarliestAccepted, refused == '0 || (accept & ~(refused_lowest - 1'b1)) == '0, clk_i,
              rst_ni)
  `FSY_ASSERT(RoomTaken, offers != '0 && space != '0 |-> pushes != '0, clk_i, rst_ni)
  `FSY_ASSERT(LostCounted, losses != '0 |=> lost_event_q, clk_i, rst_ni)
  `FSY_COVER(SeveralInOneCycle, pushes > OFFERS_W'(1), clk_i, rst_ni)

  // Check that every accepted entry lands in its slot
  for (genvar source = 0; source < SOURCES; source++) begin : g_check
    `FSY_ASSERT(EntryStored,
                accept[source] |=> entries_q[$past(slot[source])] == $past(stage_q[source]), clk_i,
                rst_ni)
  end

  `FSY_ASSERT_KNOWN(OutputsKnown, {head_valid_o, count_o, lost_o}, clk_i, rst_ni)

endmodule
