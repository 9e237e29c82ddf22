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

  assign head_valid_o = 1'b0;
  assign head_o = '0;
  assign count_o = '0;
  assign lost_o = '0;
  assign lost_event_o = 1'b0;

endmodule
