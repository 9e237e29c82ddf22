// Lane receiver

`include "fsy_assert.svh"

module fsy_lane_rx
  import fsy_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic        [BEAT_BITS-1:0] data_i,
    input  logic        [   TIME_W-1:0] now_i,
    input  logic        [          5:0] timeout_i,
    input  logic        [          1:0] buffer_free_i,
    output lane_write_t                 write_o,
    output lane_event_t                 event_o,
    output lane_state_t                 state_o
);

  logic unused_inputs;
  assign unused_inputs = ^{valid_i, data_i, now_i, timeout_i, buffer_free_i};

  assign write_o = '0;
  assign event_o = '0;
  assign state_o = '0;

  if (LANE >= LANES) begin : g_lane_check
    $error("Lane %0d out of range", LANE);
  end

  `FSY_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

endmodule
