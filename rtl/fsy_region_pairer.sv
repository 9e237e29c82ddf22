// Region pairer

`include "fsy_assert.svh"

module fsy_region_pairer
  import fsy_pkg::*;
#(
    parameter int unsigned REGION = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  frame_ctl_t             ctl_i,
    input  seg_cell_t  [WIRES-1:0] axial_i,
    input  seg_cell_t  [WIRES-1:0] stereo_i,
    output logic                   done_o,
    output frame_ctl_t             ctl_o,
    output rseg_cell_t [WIRES-1:0] rseg_o
);

  assign done_o = 1'b0;
  assign ctl_o  = '0;
  assign rseg_o = '0;

endmodule
