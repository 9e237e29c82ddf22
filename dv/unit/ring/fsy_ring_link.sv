// Die-to-die share link

`include "fsy_assert.svh"

module fsy_ring_link
  import fsy_pkg::*;
#(
    parameter int unsigned DELAY = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 valid_i,
    input logic [BEAT_BITS-1:0] data_i,

    output logic                 valid_o,
    output logic [BEAT_BITS-1:0] data_o
);

  if (DELAY == 0) begin : g_wire
    assign valid_o = valid_i;
    assign data_o  = data_i;
  end else begin : g_stages
    logic [DELAY-1:0]                valid_q;
    logic [DELAY-1:0][BEAT_BITS-1:0] data_q;

    // Shift the valid with reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        for (int stage = 1; stage < DELAY; stage++) begin
          valid_q[stage] <= valid_q[stage-1];
        end
      end
    end

    // Shift the data
    always_ff @(posedge clk_i) begin
      data_q[0] <= data_i;
      for (int stage = 1; stage < DELAY; stage++) begin
        data_q[stage] <= data_q[stage-1];
      end
    end

    assign valid_o = valid_q[DELAY-1];
    assign data_o  = data_q[DELAY-1];
  end

  `FSY_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(DataKnown, valid_o ? data_o : '0, clk_i, rst_ni)

endmodule
