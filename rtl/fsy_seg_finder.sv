// Segment finder

`include "fsy_assert.svh"

module fsy_seg_finder
  import fsy_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  frame_ctl_t                  ctl_i,
    input  sl_plane_t                   hits_i,
    input  sl_plane_t                   dead_i,
    input  shift_table_t  [        1:0] table_i,
    output logic                        pattern_valid_o,
    output logic          [SLOPE_W-1:0] pattern_index_o,
    output logic                        pattern_last_o,
    output pattern_cell_t [  WIRES-1:0] pattern_o,
    output frame_ctl_t                  ctl_o
);

  assign pattern_valid_o = 1'b0;
  assign pattern_index_o = '0;
  assign pattern_last_o  = 1'b0;
  assign pattern_o       = '0;
  assign ctl_o           = '0;

endmodule
