// Region segment compactor

`include "fsy_assert.svh"

module fsy_compactor
  import fsy_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  frame_ctl_t                             ctl_i,
    input  rseg_cell_t    [REGIONS-1:0][WIRES-1:0] rseg_i,
    output logic                                   done_o,
    output frame_ctl_t                             ctl_o,
    output rseg_list_t    [REGIONS-1:0]            list_o,
    output region_flags_t                          flags_o
);

  assign done_o  = 1'b0;
  assign ctl_o   = '0;
  assign list_o  = '0;
  assign flags_o = '0;

endmodule
