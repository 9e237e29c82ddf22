// Segment suppressor

`include "fsy_assert.svh"

module fsy_suppressor
  import fsy_pkg::*;
#(
    parameter int unsigned SUPERLAYER = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        pattern_valid_i,
    input  logic          [SLOPE_W-1:0] pattern_index_i,
    input  logic                        pattern_last_i,
    input  pattern_cell_t [  WIRES-1:0] pattern_i,
    input  frame_ctl_t                  ctl_i,
    output logic                        done_o,
    output frame_ctl_t                  ctl_o,
    output seg_cell_t     [  WIRES-1:0] seg_o,
    output logic          [        6:0] count_o
);

  assign done_o  = 1'b0;
  assign ctl_o   = '0;
  assign seg_o   = '0;
  assign count_o = '0;

endmodule
