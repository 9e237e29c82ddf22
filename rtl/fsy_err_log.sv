// Error log

`include "fsy_assert.svh"

module fsy_err_log
  import fsy_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // New entries, one holding register per source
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
  localparam int unsigned LOSSES_W = $clog2(SOURCES + 2);

  log_entry_t [ SOURCES-1:0] hold_q;
  logic       [ SOURCES-1:0] hold_valid_q;
  log_entry_t [ ENTRIES-1:0] entries_q;
  logic       [   PTR_W-1:0] read_ptr_q;
  logic       [   PTR_W-1:0] write_ptr_q;
  logic       [ LEVEL_W-1:0] count_q;
  logic       [  LOST_W-1:0] lost_q;
  logic                      lost_event_q;

  logic       [ SOURCES-1:0] take;
  logic                      offer;
  log_entry_t                offer_entry;
  logic                      pop;
  logic                      push;
  logic       [ SOURCES-1:0] overwrite;
  logic       [LOSSES_W-1:0] losses;
  logic       [    LOST_W:0] lost_sum;

  // Offer the lowest holding register to the log
  always_comb begin
    take = '0;
    offer_entry = hold_q[0];
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (hold_valid_q[source]) begin
        take = '0;
        take[source] = 1'b1;
        offer_entry = hold_q[source];
      end
    end
  end

  assign offer = |hold_valid_q;
  assign pop = pop_i && count_q != '0;
  assign push = offer && (count_q != LEVEL_W'(ENTRIES) || pop);

  // Count a new entry whose holding register is still occupied as lost
  assign overwrite = entry_valid_i & hold_valid_q & ~take;

  always_comb begin
    losses = '0;
    for (int source = 0; source < SOURCES; source++) begin
      losses += LOSSES_W'(overwrite[source]);
    end
    losses += LOSSES_W'(offer && !push);
  end

  assign lost_sum = {1'b0, lost_q} + (LOST_W + 1)'(losses);

  // Holding registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      hold_valid_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (entry_valid_i[source] && !overwrite[source]) begin
          hold_valid_q[source] <= 1'b1;
          hold_q[source] <= entry_i[source];
        end else if (take[source]) begin
          hold_valid_q[source] <= 1'b0;
        end
      end
    end
  end

  // Entry ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        entries_q[write_ptr_q] <= offer_entry;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + LEVEL_W'(push) - LEVEL_W'(pop);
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
  `FSY_ASSERT(LostNeverWraps, lost_q == '1 |=> lost_q == '1, clk_i, rst_ni)
  `FSY_ASSERT(FullOnlyDrops, offer && !push |-> count_q == LEVEL_W'(ENTRIES) && !pop_i, clk_i,
              rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {head_valid_o, count_o, lost_o}, clk_i, rst_ni)

endmodule
