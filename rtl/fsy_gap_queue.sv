// Gap record queue

`include "fsy_assert.svh"

module fsy_gap_queue
  import fsy_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned PUSHES    = 3,
    localparam int unsigned BACKLOG_W = 2,
    localparam int unsigned LEVEL_W   = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Records formed this cycle, in order: two at the arrival, one at the departure
    input logic [PUSHES-1:0] push_i,
    input rec_type_e [PUSHES-1:0] push_kind_i,
    input gap_record_t [PUSHES-1:0] push_record_i,

    // Head after the arrival records, taken by the store at the departure
    input  logic  pop_i,
    output logic  empty_o,
    output beat_t head_o,

    // One pulse per merge
    output logic merge_o
);

  localparam int unsigned ARRIVALS = 2;

  typedef struct packed {
    rec_type_e   kind;
    logic        merged;
    gap_record_t record;
  } entry_t;

  entry_t [DEPTH-1:0] entry_d;
  entry_t [DEPTH-1:0] entry_q;
  entry_t arrived;
  logic [LEVEL_W-1:0] count_d;
  logic [LEVEL_W-1:0] count_q;
  logic [1:0] merges;
  logic [BACKLOG_W-1:0] backlog_d;
  logic [BACKLOG_W-1:0] backlog_q;
  logic [BACKLOG_W:0] owed;

  // Add the arrival records, pop the head, then add the departure record
  always_comb begin
    entry_d = entry_q;
    count_d = count_q;
    merges  = '0;
    arrived = entry_q[0];
    for (int unsigned push = 0; push < PUSHES; push++) begin
      if (push == ARRIVALS) begin
        arrived = entry_d[0];
        if (pop_i) begin
          for (int unsigned index = 0; index + 1 < DEPTH; index++) begin
            entry_d[index] = entry_d[index+1];
          end
          count_d = count_d - 1'b1;
        end
      end
      if (push_i[push]) begin
        if (count_d == LEVEL_W'(DEPTH)) begin
          entry_d[DEPTH-1].record.last = push_record_i[push].last;
          entry_d[DEPTH-1].merged = 1'b1;
          merges = merges + 2'd1;
        end else begin
          entry_d[count_d[LEVEL_W-2:0]] = '{
              kind: push_kind_i[push],
              merged: 1'b0,
              record: push_record_i[push]
          };
          count_d = count_d + 1'b1;
        end
      end
    end
  end

  // Pulse once per cycle and keep the merges still owed
  assign owed = (BACKLOG_W + 1)'(merges) + (BACKLOG_W + 1)'(backlog_q);
  assign merge_o = owed != '0;
  assign backlog_d = BACKLOG_W'(owed - (BACKLOG_W + 1)'(merge_o));

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      backlog_q <= '0;
    end else begin
      count_q   <= count_d;
      backlog_q <= backlog_d;
    end
  end

  // Queue entries
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // Head beat
  assign empty_o = count_q == '0;
  assign head_o = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: arrived.merged, kind: arrived.kind},
          data: arrived.record
      };

  `FSY_ASSERT_NEVER(PopEmpty, pop_i && empty_o && push_i[ARRIVALS-1:0] == '0, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(PopAndPush, pop_i && push_i[PUSHES-1], clk_i, rst_ni)
  `FSY_ASSERT(CountRange, count_q <= LEVEL_W'(DEPTH), clk_i, rst_ni)
  `FSY_ASSERT(BacklogRange, owed <= (BACKLOG_W + 1)'(2 ** BACKLOG_W), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(PushGap, push_i[1] && !push_i[0], clk_i, rst_ni)

endmodule
